// Exchange LLR expander

`include "srg_defs.vh"

module srg_xc_expander #(
    parameter [`SRG_XCODE_TABLE_W-1:0] LEVELS = `SRG_LAMBDA_E
) (
    input  wire [`SRG_XCODE_W-1:0] code,
    output wire [  `SRG_LLR_W-1:0] value
);

    localparam MAG_W = `SRG_XCODE_MAG_W;
    localparam IDX_W = `SRG_XCODE_IDX_W;

    wire [MAG_W-1:0] magnitude;

    // Look up the magnitude and apply the sign
    assign magnitude = LEVELS[code[IDX_W-1:0]*MAG_W+:MAG_W];
    assign value = code[`SRG_XCODE_SIGN] ? -{1'b0, magnitude} : {1'b0, magnitude};

endmodule
