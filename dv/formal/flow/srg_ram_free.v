// Free-running RAM stand-ins for proofs

// Read data is left undriven and made an unconstrained input by the proof
// script, so no property can depend on memory contents.
module srg_ram_1p #(
    parameter DEPTH = 512,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [WIDTH-1:0]         wdata,
    output wire [WIDTH-1:0]         rdata
);
endmodule

module srg_ram_1r1w #(
    parameter DEPTH = 512,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0]         rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data
);
endmodule
