// Recursion state of the 8PSK trellis

`include "srg_defs.vh"

module srg_acs_psk8_state (
    input wire clk,

    input wire select_qpsk,
    input wire select_first,
    input wire select_last,
    input wire fold_first,

    input wire [4*`SRG_SM_W-1:0] source_qpsk,
    input wire [4*`SRG_SM_W-1:0] source_first,
    input wire [4*`SRG_SM_W-1:0] source_last,
    input wire [4*`SRG_BM_W-1:0] gamma_first,
    input wire [4*`SRG_BM_W-1:0] gamma_last,
    input wire [  `SRG_SM_W-1:0] metric,

    output wire [`SRG_SM_W-1:0] metric_step
);

    localparam SM_W = `SRG_SM_W;
    localparam BM_W = `SRG_BM_W;

    genvar j;

    wire [4*SM_W-1:0] candidate;
    wire [       3:0] order;
    wire [  SM_W-1:0] best;
    reg  [  SM_W-1:0] partial_reg;
    wire [  SM_W-1:0] folded;

    generate
        for (j = 0; j < 4; j = j + 1) begin : g_candidate
            wire [SM_W-1:0] source;
            wire [BM_W-1:0] gamma;

            // Select the source by mode and cycle
            assign source = ({SM_W{select_qpsk}} & source_qpsk[j*SM_W+:SM_W])
                          | ({SM_W{select_first}} & source_first[j*SM_W+:SM_W])
                          | ({SM_W{select_last}} & source_last[j*SM_W+:SM_W]);

            assign gamma = select_last ? gamma_last[j*BM_W+:BM_W] : gamma_first[j*BM_W+:BM_W];

            assign candidate[j*SM_W+:SM_W] = source + {{(SM_W - BM_W) {1'b0}}, gamma};
        end
    endgenerate

    srg_acs_pick u_pick (
        .candidate(candidate),
        .pick     (order),
        .best     (best)
    );

    srg_acs_fold u_fold (
        .partial  (partial_reg),
        .candidate(candidate),
        .order    (order),
        .best     (folded)
    );

    // Keep the best of the first cycle
    always @(posedge clk) begin
        if (fold_first) begin
            partial_reg <= best;
        end
    end

    // Update the metric after the second cycle only
    assign metric_step = select_qpsk ? best : (select_last ? folded : metric);

endmodule
