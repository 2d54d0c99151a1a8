// Delay line

module srg_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input wire clk,
    input wire clear,

    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data
);

    reg [DEPTH*WIDTH-1:0] stage_reg;

    // Shift one stage a cycle, the oldest leaves
    generate
        if (DEPTH == 1) begin : g_one
            always @(posedge clk) begin
                if (clear) begin
                    stage_reg <= {WIDTH{1'b0}};
                end else begin
                    stage_reg <= s_data;
                end
            end
        end else begin : g_more
            always @(posedge clk) begin
                if (clear) begin
                    stage_reg <= {(DEPTH * WIDTH) {1'b0}};
                end else begin
                    stage_reg <= {stage_reg[(DEPTH-1)*WIDTH-1:0], s_data};
                end
            end
        end
    endgenerate

    assign m_data = stage_reg[(DEPTH-1)*WIDTH+:WIDTH];

endmodule
