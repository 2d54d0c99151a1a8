// RAM stand-ins for the hazard proof

`include "srg_defs.vh"

// Only the Q buffer, the one RAM of its depth, keeps its contents, because
// it carries the posterior write addresses. Every other RAM leaves its read
// data undriven, and the proof script makes it a free input, so the proof
// cannot depend on what the posterior, message, or decision memories hold.
// The Q buffer is one flat vector, so the harness can name its entries.
module srg_ram_1r1w #(
    parameter DEPTH = 512,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

    localparam QBUF_DEPTH = 2 * `SRG_ROW_BLOCKS_MAX;

    generate
        if (DEPTH == QBUF_DEPTH) begin : g_keep
            reg [DEPTH*WIDTH-1:0] mem;
            reg [      WIDTH-1:0] rd_data_reg;

            // Write port
            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr*WIDTH+:WIDTH] <= wr_data;
                end
            end

            // Read port, old data on a collision
            always @(posedge clk) begin
                if (rd_en) begin
                    rd_data_reg <= mem[rd_addr*WIDTH+:WIDTH];
                end
            end

            assign rd_data = rd_data_reg;
        end
    endgenerate

endmodule
