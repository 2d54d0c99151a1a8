// Four-way modulo minimum

`include "srg_defs.vh"

module srg_acs_pick (
    input  wire [4*`SRG_SM_W-1:0] candidate,
    output wire [            3:0] pick,
    output wire [  `SRG_SM_W-1:0] best
);

    localparam SM_W = `SRG_SM_W;

    wire [SM_W-1:0] c0;
    wire [SM_W-1:0] c1;
    wire [SM_W-1:0] c2;
    wire [SM_W-1:0] c3;

    assign c0 = candidate[0*SM_W+:SM_W];
    assign c1 = candidate[1*SM_W+:SM_W];
    assign c2 = candidate[2*SM_W+:SM_W];
    assign c3 = candidate[3*SM_W+:SM_W];

    // Compare every pair by the sign of the wrapped difference
    wire [SM_W-1:0] d10;
    wire [SM_W-1:0] d20;
    wire [SM_W-1:0] d30;
    wire [SM_W-1:0] d21;
    wire [SM_W-1:0] d31;
    wire [SM_W-1:0] d32;

    assign d10 = c1 - c0;
    assign d20 = c2 - c0;
    assign d30 = c3 - c0;
    assign d21 = c2 - c1;
    assign d31 = c3 - c1;
    assign d32 = c3 - c2;

    wire less10;
    wire less20;
    wire less30;
    wire less21;
    wire less31;
    wire less32;

    assign less10 = d10[SM_W-1];
    assign less20 = d20[SM_W-1];
    assign less30 = d30[SM_W-1];
    assign less21 = d21[SM_W-1];
    assign less31 = d31[SM_W-1];
    assign less32 = d32[SM_W-1];

    // Select the lowest index among equal minima
    assign pick[0] = !less10 && !less20 && !less30;
    assign pick[1] = less10 && !less21 && !less31;
    assign pick[2] = less20 && less21 && !less32;
    assign pick[3] = less30 && less31 && less32;

    assign best = ({SM_W{pick[0]}} & c0)
                | ({SM_W{pick[1]}} & c1)
                | ({SM_W{pick[2]}} & c2)
                | ({SM_W{pick[3]}} & c3);

endmodule
