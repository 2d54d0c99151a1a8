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
            reg     [DEPTH*WIDTH-1:0] mem;
            reg     [      WIDTH-1:0] rd_data_reg;
            integer                   entry;

            // Write port
            always @(posedge clk) begin
                for (entry = 0; entry < DEPTH; entry = entry + 1) begin
                    if (wr_en && wr_addr == entry) begin
                        mem[entry*WIDTH+:WIDTH] <= wr_data;
                    end
                end
            end

            // Read port, old data on a collision
            always @(posedge clk) begin
                for (entry = 0; entry < DEPTH; entry = entry + 1) begin
                    if (rd_en && rd_addr == entry) begin
                        rd_data_reg <= mem[entry*WIDTH+:WIDTH];
                    end
                end
            end

            assign rd_data = rd_data_reg;
        end
    endgenerate

endmodule
