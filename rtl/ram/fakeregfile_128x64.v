// Simulation model of the fakeregfile_128x64 macro

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

    localparam DEPTH = 128;
    localparam WIDTH = 64;

    reg [WIDTH-1:0] mem[0:DEPTH-1];

    integer index;

    // Read before write
    //
    // Both ports sample on their own edge with nonblocking updates, so a read
    // of the word written on the same edge returns the old contents. Data
    // is left unknown after a cycle without a read, because the macro's
    // Liberty model promises nothing there.
    always @(posedge rclk) begin
        if (ren_in === 1'b1) begin
            rdata_out <= mem[raddr_in];
        end else begin
            rdata_out <= {WIDTH{1'bx}};
        end
    end

    // Write the masked bits
    //
    // An unknown enable or address spoils the whole array, as a real macro
    // would, so that a testbench sees the fault instead of a lucky value.
    always @(posedge wclk) begin
        if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
            mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
        end else if (wen_in !== 1'b0) begin
            for (index = 0; index < DEPTH; index = index + 1) begin
                mem[index] <= {WIDTH{1'bx}};
            end
        end
    end

endmodule
