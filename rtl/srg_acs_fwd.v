// Forward recursion and alpha window RAM

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_acs_fwd (
    input wire clk,
    input wire rst_n,

    input wire clear,
    input wire psk8,

    input wire                       s_valid,
    input wire                       s_half,
    input wire                       s_window,
    input wire                       s_bank,
    input wire [ `SRG_EQ_ADDR_W-1:0] s_addr,
    input wire [`SRG_EQ_GAMMA_W-1:0] s_gamma,

    input  wire                       rd_en,
    input  wire                       rd_bank,
    input  wire [ `SRG_EQ_ADDR_W-1:0] rd_addr,
    output wire [`SRG_EQ_ALPHA_W-1:0] rd_alpha
);

    localparam STATES = `SRG_STATES;
    localparam QUARTER = STATES / 4;
    localparam SM_W = `SRG_SM_W;
    localparam BM_W = `SRG_BM_W;
    localparam ALPHA_W = `SRG_EQ_ALPHA_W;
    localparam ADDR_W = `SRG_EQ_ADDR_W;
    localparam DEPTH = `SRG_WIN;
    localparam PSK8_STATES = `SRG_PSK8_STATES;
    localparam PSK8_ROW = PSK8_STATES / 8;
    localparam HALF_TURN = `SRG_PSK8_HALF_TURN;

    genvar s;
    genvar j;

    // Align the step fields with the branch metrics
    reg              step_reg;
    reg              half_reg;
    reg              window_reg;
    reg              bank_reg;
    reg [ADDR_W-1:0] addr_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            step_reg   <= 1'b0;
            half_reg   <= 1'b0;
            window_reg <= 1'b0;
            bank_reg   <= 1'b0;
            addr_reg   <= {ADDR_W{1'b0}};
        end else begin
            step_reg   <= s_valid;
            half_reg   <= s_half;
            window_reg <= s_window;
            bank_reg   <= s_bank;
            addr_reg   <= s_addr;
        end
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
            select_first_reg <= psk8 && !s_half;
            select_last_reg  <= psk8 && s_half;
        end
    end

    wire              step;
    wire              fold_first;
    wire              store;
    wire              store_bank;
    wire [ADDR_W-1:0] store_addr;

    assign step       = step_reg;
    assign fold_first = step_reg && select_first_reg;

    // Store once an 8PSK step, in its first cycle
    //
    // The registers still hold the metrics of the step before, as in the
    // one-cycle QPSK step, so the stored word and its address are the same.
    assign store      = step_reg && window_reg && !(psk8 && half_reg);
    assign store_bank = bank_reg;
    assign store_addr = addr_reg;

    // Add, compare and select
    //
    // Metrics wrap modulo 2^SM_W. Each state compares its four candidates
    // pairwise by the sign of the wrapped difference and selects one-hot.
    //
    // An 8PSK step folds over the oldest symbol in two cycles. The first
    // cycle keeps the best of the oldest symbols 0 to 3 in the partial
    // register, and the second selects among the partial and the half-turned
    // candidates. Its branch metrics sit at the positions of the half-turned
    // state, so both the metric and the source wiring take a multiplexer.
    reg  [ALPHA_W-1:0] alpha_reg;
    wire [ALPHA_W-1:0] alpha_step;
    wire [ALPHA_W-1:0] alpha_next;

    generate
        for (s = 0; s < STATES; s = s + 1) begin : g_state
            if (s < PSK8_STATES) begin : g_psk8
                wire [4*SM_W-1:0] source_qpsk;
                wire [4*SM_W-1:0] source_first;
                wire [4*SM_W-1:0] source_last;
                wire [4*BM_W-1:0] gamma_first;
                wire [4*BM_W-1:0] gamma_last;

                // Wire the predecessors and branch positions of both cycles
                for (j = 0; j < 4; j = j + 1) begin : g_candidate
                    assign source_qpsk[j*SM_W+:SM_W] = alpha_reg[((s>>2)+QUARTER*j)*SM_W+:SM_W];
                    assign source_first[j*SM_W+:SM_W] = alpha_reg[((s>>3)+PSK8_ROW*j)*SM_W+:SM_W];
                    assign source_last[j*SM_W+:SM_W] = alpha_reg[((s>>3)+PSK8_ROW*(j+4))*SM_W+:SM_W];
                    assign gamma_first[j*BM_W+:BM_W] = s_gamma[(s+STATES*j)*BM_W+:BM_W];
                    assign gamma_last[j*BM_W+:BM_W] = s_gamma[((s^HALF_TURN)+STATES*j)*BM_W+:BM_W];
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
                    .metric      (alpha_reg[s*SM_W+:SM_W]),
                    .metric_step (alpha_step[s*SM_W+:SM_W])
                );
            end else begin : g_qpsk
                wire [4*SM_W-1:0] candidate;
                wire [       3:0] order;
                wire [  SM_W-1:0] best;

                for (j = 0; j < 4; j = j + 1) begin : g_candidate
                    wire [SM_W-1:0] prev;
                    wire [BM_W-1:0] gamma;

                    assign prev = alpha_reg[((s>>2)+QUARTER*j)*SM_W+:SM_W];
                    assign gamma = s_gamma[(s+STATES*j)*BM_W+:BM_W];

                    assign candidate[j*SM_W+:SM_W] = prev + {{(SM_W - BM_W) {1'b0}}, gamma};
                end

                srg_acs_pick u_pick (
                    .candidate(candidate),
                    .pick     (order),
                    .best     (best)
                );

                // Hold the states that 8PSK leaves unused
                assign alpha_step[s*SM_W+:SM_W] = select_qpsk_reg ? best : alpha_reg[s*SM_W+:SM_W];
            end
        end
    endgenerate

    assign alpha_next = clear ? {ALPHA_W{1'b0}} : (step ? alpha_step : alpha_reg);

    always @(posedge clk) begin
        alpha_reg <= alpha_next;
    end

    // Ping-pong alpha banks
    //
    // The forward recursion writes one bank while the backward recursion
    // reads the other. Each bank is used by one side at a time.
    reg                  rd_bank_reg;
    wire [2*ALPHA_W-1:0] bank_rdata;

    always @(posedge clk) begin
        if (rd_en) begin
            rd_bank_reg <= rd_bank;
        end
    end

    generate
        for (j = 0; j < 2; j = j + 1) begin : g_bank
            wire              write;
            wire              read;
            wire [ADDR_W-1:0] addr;

            assign write = store && (store_bank == j);
            assign read  = rd_en && (rd_bank == j);
            assign addr  = write ? store_addr : rd_addr;

            srg_ram_1p #(
                .DEPTH(DEPTH),
                .WIDTH(ALPHA_W)
            ) u_ram (
                .clk  (clk),
                .en   (write || read),
                .we   (write),
                .addr (addr),
                .wdata(alpha_reg),
                .rdata(bank_rdata[j*ALPHA_W+:ALPHA_W])
            );
        end
    endgenerate

    assign rd_alpha = rd_bank_reg ? bank_rdata[ALPHA_W+:ALPHA_W] : bank_rdata[0+:ALPHA_W];

endmodule
