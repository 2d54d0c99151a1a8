// Backward recursion

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_acs_bwd (
    input wire clk,
    input wire rst_n,

    input wire [  `SRG_EQ_TAG_W-1:0] s_tag,
    input wire [`SRG_EQ_GAMMA_W-1:0] s_gamma,

    output wire                      rd_en,
    output wire                      rd_bank,
    output wire [`SRG_EQ_ADDR_W-1:0] rd_addr,

    output wire                          m_valid,
    output wire                          m_window,
    output wire [`SRG_EQ_TAG_WORD_W-1:0] m_word,
    output wire [                   3:0] m_offset,
    output wire [   `SRG_EQ_PRIOR_W-1:0] m_prior,
    output wire [   `SRG_EQ_ALPHA_W-1:0] m_beta
);

    localparam STATES = `SRG_STATES;
    localparam SM_W = `SRG_SM_W;
    localparam BM_W = `SRG_BM_W;
    localparam WORD_W = `SRG_EQ_TAG_WORD_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam ALPHA_W = `SRG_EQ_ALPHA_W;

    genvar s;
    genvar j;

    // Read alpha for the step that follows
    assign rd_en   = s_tag[`SRG_EQ_TAG_VALID] && s_tag[`SRG_EQ_TAG_WINDOW];
    assign rd_bank = s_tag[`SRG_EQ_TAG_BANK];
    assign rd_addr = s_tag[`SRG_EQ_TAG_ADDR];

    // Align the step fields with the branch metrics
    reg               step_reg;
    reg               window_reg;
    reg [ WORD_W-1:0] word_reg;
    reg [        3:0] offset_reg;
    reg [PRIOR_W-1:0] prior_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            step_reg   <= 1'b0;
            window_reg <= 1'b0;
        end else begin
            step_reg   <= s_tag[`SRG_EQ_TAG_VALID];
            window_reg <= s_tag[`SRG_EQ_TAG_WINDOW];
        end
    end

    always @(posedge clk) begin
        word_reg   <= s_tag[`SRG_EQ_TAG_WORD_LSB+:WORD_W];
        offset_reg <= s_tag[`SRG_EQ_TAG_OFFSET];
        prior_reg  <= s_tag[`SRG_EQ_TAG_PRIOR_LSB+:PRIOR_W];
    end

    wire step;

    assign step = step_reg;

    // Add, compare and select
    reg  [ALPHA_W-1:0] beta_reg;
    wire [ALPHA_W-1:0] beta_step;
    wire [ALPHA_W-1:0] beta_next;

    generate
        for (s = 0; s < STATES; s = s + 1) begin : g_state
            wire [4*SM_W-1:0] candidate;
            wire [  SM_W-1:0] best;

            for (j = 0; j < 4; j = j + 1) begin : g_candidate
                wire [SM_W-1:0] next;
                wire [BM_W-1:0] gamma;

                assign next = beta_reg[((4*s+j)%STATES)*SM_W+:SM_W];
                assign gamma = s_gamma[(4*s+j)*BM_W+:BM_W];

                assign candidate[j*SM_W+:SM_W] = next + {{(SM_W - BM_W) {1'b0}}, gamma};
            end

            srg_acs_pick u_pick (
                .candidate(candidate),
                .best     (best)
            );

            assign beta_step[s*SM_W+:SM_W] = best;
        end
    endgenerate

    // Start each window from equal metrics
    //
    // The clear is taken from the early tag, so it replaces the step of the
    // window's first symbol a, whose result is never used.
    assign beta_next = s_tag[`SRG_EQ_TAG_FIRST] ? {ALPHA_W{1'b0}} : (step ? beta_step : beta_reg);

    always @(posedge clk) begin
        beta_reg <= beta_next;
    end

    assign m_valid  = step_reg;
    assign m_window = window_reg;
    assign m_word   = word_reg;
    assign m_offset = offset_reg;
    assign m_prior  = prior_reg;
    assign m_beta   = beta_reg;

endmodule
