// Mutant m027, original line of srg_llr

module m027_line (
    input  wire signed [13:0] min_u1,
    input  wire signed [13:0] min_u0,
    output wire signed [13:0] min_q0
);

    assign min_q0 = (min_u1 < min_u0) ? min_u1 : min_u0;

endmodule
