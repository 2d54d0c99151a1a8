// Mutant m020, faulted line of srg_llr

module m020_line (
    input  wire signed [13:0] min_u2,
    input  wire signed [13:0] min_u0,
    output wire signed [13:0] min_i0
);

    assign min_i0 = (min_u2 <= min_u0) ? min_u2 : min_u0;

endmodule
