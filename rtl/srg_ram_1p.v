// One-port RAM wrapper

module srg_ram_1p #(
    parameter DEPTH = 512,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

    // Share the two-port tiling
    //
    // The register file macros are smaller per bit than every one-port macro
    // of the kit, so the one-port RAM reads and writes one address through
    // both ports. A write reads the old word, as a read-first SRAM would.
    srg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (en),
        .rd_addr(addr),
        .rd_data(rdata),
        .wr_en  (en & we),
        .wr_addr(addr),
        .wr_data(wdata)
    );

endmodule
