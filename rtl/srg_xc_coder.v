// Exchange LLR coder

`include "srg_defs.vh"

module srg_xc_coder #(
    parameter [`SRG_XCODE_TABLE_W-1:0] LEVELS = `SRG_LAMBDA_E
) (
    input  wire [  `SRG_LLR_W-1:0] value,
    output wire [`SRG_XCODE_W-1:0] code
);

    localparam LLR_W = `SRG_LLR_W;
    localparam MAG_W = `SRG_XCODE_MAG_W;
    localparam IDX_W = `SRG_XCODE_IDX_W;
    localparam STEPS = `SRG_XCODE_LEVELS - 1;

    wire                negative;
    wire    [MAG_W-1:0] magnitude;
    wire    [STEPS-1:0] above;
    reg     [IDX_W-1:0] index;

    integer             step;

    // Take the magnitude
    //
    // The value must lie in -31 to 31. Both producers saturate there, and a
    // bound checker asserts it, because -32 would lose its carry and code as 0.
    assign negative  = value[LLR_W-1];
    assign magnitude = negative ? (~value[MAG_W-1:0] + 1'b1) : value[MAG_W-1:0];

    // Compare twice the magnitude with the sum of each pair of neighbours,
    // so a tie stays at the lower index
    genvar k;
    generate
        for (k = 0; k < STEPS; k = k + 1) begin : g_step
            assign above[k] = {magnitude, 1'b0} > (LEVELS[k*MAG_W+:MAG_W] + LEVELS[(k+1)*MAG_W+:MAG_W]);
        end
    endgenerate

    // Count the thresholds passed
    //
    // The table rises, which makes above[] a thermometer code.
    always @(*) begin
        index = {IDX_W{1'b0}};
        for (step = 0; step < STEPS; step = step + 1) begin
            if (above[step]) index = step[IDX_W-1:0] + 1'b1;
        end
    end

    // Keep the sign only off zero
    assign code = {negative && (index != {IDX_W{1'b0}}), index};

endmodule
