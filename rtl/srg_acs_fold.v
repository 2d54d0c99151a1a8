// Five-way modulo minimum of an 8PSK step

`include "srg_defs.vh"

module srg_acs_fold (
    input  wire [  `SRG_SM_W-1:0] partial,
    input  wire [4*`SRG_SM_W-1:0] candidate,
    input  wire [            3:0] order,
    output wire [  `SRG_SM_W-1:0] best
);

    localparam SM_W = `SRG_SM_W;

    genvar j;

    // Compare each candidate with the partial by the wrapped sign
    //
    // The four-way pick of the candidates (order) already holds the six
    // compares among them, so the partial adds four and the select stays one
    // level of compares.
    wire [     3:0] below;
    wire [     4:0] pick;
    wire [SM_W-1:0] chosen[0:3];

    generate
        for (j = 0; j < 4; j = j + 1) begin : g_candidate
            wire [SM_W-1:0] value;
            wire [SM_W-1:0] difference;

            assign value      = candidate[j*SM_W+:SM_W];
            assign difference = value - partial;
            assign below[j]   = difference[SM_W-1];
            assign pick[j+1]  = order[j] && below[j];
            assign chosen[j]  = {SM_W{pick[j+1]}} & value;
        end
    endgenerate

    // Keep the partial on ties, as the lowest index
    assign pick[0] = !(|below);

    assign best = ({SM_W{pick[0]}} & partial) | chosen[0] | chosen[1] | chosen[2] | chosen[3];

endmodule
