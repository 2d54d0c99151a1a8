// Backward recursion

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_acs_bwd (
    input wire clk,
    input wire rst_n,

    input wire psk8,

    input wire [  `SRG_EQ_TAG_W-1:0] s_tag,
    input wire [`SRG_EQ_GAMMA_W-1:0] s_gamma,

    output wire                      rd_en,
    output wire                      rd_bank,
    output wire [`SRG_EQ_ADDR_W-1:0] rd_addr,

    output wire                          m_valid,
    output wire                          m_half,
    output wire                          m_window,
    output wire [`SRG_EQ_TAG_WORD_W-1:0] m_word,
    output wire [                   3:0] m_offset,
    output wire [     `SRG_EQ_EXT_W-1:0] m_prior,
    output wire [   `SRG_EQ_ALPHA_W-1:0] m_beta
);

    localparam STATES = `SRG_STATES;
    localparam SM_W = `SRG_SM_W;
    localparam BM_W = `SRG_BM_W;
    localparam WORD_W = `SRG_EQ_TAG_WORD_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam ALPHA_W = `SRG_EQ_ALPHA_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam PSK8_STATES = `SRG_PSK8_STATES;
    localparam HALF_TURN = `SRG_PSK8_HALF_TURN;

    genvar s;
    genvar j;

    // Read alpha for the step that follows
    assign rd_en   = s_tag[`SRG_EQ_TAG_VALID] && s_tag[`SRG_EQ_TAG_WINDOW];
    assign rd_bank = s_tag[`SRG_EQ_TAG_BANK];
    assign rd_addr = s_tag[`SRG_EQ_TAG_ADDR];

    // Align the step fields with the branch metrics
    reg               step_reg;
    reg               half_reg;
    reg               window_reg;
    reg [ WORD_W-1:0] word_reg;
    reg [        3:0] offset_reg;
    reg [PRIOR_W-1:0] prior_reg;
    reg [ CODE_W-1:0] prior2_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            step_reg   <= 1'b0;
            half_reg   <= 1'b0;
            window_reg <= 1'b0;
        end else begin
            step_reg   <= s_tag[`SRG_EQ_TAG_VALID];
            half_reg   <= s_tag[`SRG_EQ_TAG_HALF];
            window_reg <= s_tag[`SRG_EQ_TAG_WINDOW];
        end
    end

    always @(posedge clk) begin
        word_reg   <= s_tag[`SRG_EQ_TAG_WORD_LSB+:WORD_W];
        offset_reg <= s_tag[`SRG_EQ_TAG_OFFSET];
        prior_reg  <= s_tag[`SRG_EQ_TAG_PRIOR_LSB+:PRIOR_W];
        prior2_reg <= s_tag[`SRG_EQ_TAG_PRIOR2_LSB+:CODE_W];
    end

    // Decode the mode with the cycle of each step
    //
    // The selects are registered beside the half flag, so the mode input
    // stays out of the recursion loop. The mode must therefore be steady
    // from the cycle that brings a step's valid.
    reg select_qpsk_reg;
    reg select_first_reg;
    reg select_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            select_qpsk_reg  <= 1'b1;
            select_first_reg <= 1'b0;
            select_last_reg  <= 1'b0;
        end else begin
            select_qpsk_reg  <= !psk8;
            select_first_reg <= psk8 && !s_tag[`SRG_EQ_TAG_HALF];
            select_last_reg  <= psk8 && s_tag[`SRG_EQ_TAG_HALF];
        end
    end

    wire step;
    wire fold_first;

    assign step       = step_reg;
    assign fold_first = step_reg && select_first_reg;

    // Add, compare and select
    //
    // An 8PSK step folds over the newest symbol in two cycles, the symbols 0
    // to 3 into the partial register and then their half-turns with the
    // partial. The second cycle takes its branch metrics from the positions
    // of the half-turned state and the successors with the newest symbol
    // turned by half.
    reg  [ALPHA_W-1:0] beta_reg;
    wire [ALPHA_W-1:0] beta_step;
    wire [ALPHA_W-1:0] beta_next;

    generate
        for (s = 0; s < STATES; s = s + 1) begin : g_state
            if (s < PSK8_STATES) begin : g_psk8
                wire [4*SM_W-1:0] source_qpsk;
                wire [4*SM_W-1:0] source_first;
                wire [4*SM_W-1:0] source_last;
                wire [4*BM_W-1:0] gamma_first;
                wire [4*BM_W-1:0] gamma_last;

                // Wire the successors and branch positions of both cycles
                for (j = 0; j < 4; j = j + 1) begin : g_candidate
                    assign source_qpsk[j*SM_W+:SM_W] = beta_reg[((4*s+j)%STATES)*SM_W+:SM_W];
                    assign source_first[j*SM_W+:SM_W] = beta_reg[((8*s+j)%PSK8_STATES)*SM_W+:SM_W];
                    assign source_last[j*SM_W+:SM_W] = beta_reg[((8*s+j+4)%PSK8_STATES)*SM_W+:SM_W];
                    assign gamma_first[j*BM_W+:BM_W] = s_gamma[(4*s+j)*BM_W+:BM_W];
                    assign gamma_last[j*BM_W+:BM_W] = s_gamma[(4*(s^HALF_TURN)+j)*BM_W+:BM_W];
                end

                srg_acs_psk8_state u_state (
                    .clk         (clk),
                    .select_qpsk (select_qpsk_reg),
                    .select_first(select_first_reg),
                    .select_last (select_last_reg),
                    .fold_first  (fold_first),
                    .source_qpsk (source_qpsk),
                    .source_first(source_first),
                    .source_last (source_last),
                    .gamma_first (gamma_first),
                    .gamma_last  (gamma_last),
                    .metric      (beta_reg[s*SM_W+:SM_W]),
                    .metric_step (beta_step[s*SM_W+:SM_W])
                );
            end else begin : g_qpsk
                wire [4*SM_W-1:0] candidate;
                wire [       3:0] order;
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
                    .pick     (order),
                    .best     (best)
                );

                // Hold the states that 8PSK leaves unused
                assign beta_step[s*SM_W+:SM_W] = select_qpsk_reg ? best : beta_reg[s*SM_W+:SM_W];
            end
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
    assign m_half   = half_reg;
    assign m_window = window_reg;
    assign m_word   = word_reg;
    assign m_offset = offset_reg;
    assign m_prior  = {prior2_reg, prior_reg};
    assign m_beta   = beta_reg;

endmodule
