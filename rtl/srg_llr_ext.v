// Extrinsic LLR of one bit

`include "srg_defs.vh"

module srg_llr_ext (
    input  wire [ `SRG_SM_W+2:0] llr,
    input  wire [`SRG_LLR_W-1:0] prior,
    output wire [`SRG_LLR_W-1:0] ext
);

    localparam LLR_W = `SRG_LLR_W;
    localparam BIT_W = `SRG_SM_W + 3;
    localparam DIFF_W = BIT_W + 1;

    wire signed [DIFF_W-1:0] llr_wide;
    wire signed [DIFF_W-1:0] prior_twice;
    wire signed [DIFF_W-1:0] difference;
    wire signed [DIFF_W-1:0] half;

    assign llr_wide = {llr[BIT_W-1], llr};
    assign prior_twice = {{(DIFF_W - LLR_W - 1) {prior[LLR_W-1]}}, prior, 1'b0};

    // Subtract twice the a-priori LLR and halve
    assign difference = llr_wide - prior_twice;
    assign half = difference >>> 1;

    // Limit to the exchange range
    assign ext = (half > `SRG_LLR_MAX) ?
        `SRG_LLR_MAX
        : (half < -`SRG_LLR_MAX) ? -
        `SRG_LLR_MAX
        : half[LLR_W-1:0];

endmodule
