// Extrinsic LLR of one bit

`include "srg_defs.vh"

module srg_llr_ext (
    input  wire [`SRG_SM_W+2:0]        llr,
    input  wire [`SRG_LLR_W-1:0]       prior,
    output wire [`SRG_LLR_W-1:0]       ext
);

    localparam LLR_W  = `SRG_LLR_W;
    localparam BIT_W  = `SRG_SM_W + 3;
    localparam DIFF_W = BIT_W + 1;

    wire signed [BIT_W-1:0]   llr_signed;
    wire signed [LLR_W-1:0]   prior_signed;
    wire signed [DIFF_W-1:0]  difference;
    wire signed [DIFF_W-1:0]  half;

    assign llr_signed   = llr;
    assign prior_signed = prior;

    // Subtract twice the a-priori LLR and halve
    assign difference = llr_signed - (prior_signed <<< 1);
    assign half       = difference >>> 1;

    // Limit to the exchange range
    assign ext = (half > `SRG_LLR_MAX) ? `SRG_LLR_MAX
               : (half < -`SRG_LLR_MAX) ? -`SRG_LLR_MAX
               : half[LLR_W-1:0];

endmodule
