// Estimator stand-in for proofs

// It keeps the timing of srg_pilot: est_valid two cycles after pilot_last,
// with its slot and mode, dropped by an abort in either cycle or by reset.
// The taps are left to the harness.
module srg_pilot_standin #(
    parameter SLOT_W = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire              abort,
    input wire              pilot_valid,
    input wire              pilot_last,
    input wire [SLOT_W-1:0] pilot_slot,
    input wire [       1:0] pilot_mode,

    output wire [       1:0] pipe_valid,
    output wire [SLOT_W-1:0] pipe_slot0,
    output wire [SLOT_W-1:0] pipe_slot1,
    output wire [       1:0] pipe_mode0,
    output wire [       1:0] pipe_mode1,
    output wire              est_valid
);

    reg [       1:0] valid_reg;
    reg [SLOT_W-1:0] slot0_reg;
    reg [SLOT_W-1:0] slot1_reg;
    reg [       1:0] mode0_reg;
    reg [       1:0] mode1_reg;

    // Delay the last pilot sample by two cycles
    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= 2'b00;
        end else begin
            valid_reg <= {valid_reg[0] & ~abort, pilot_valid & pilot_last & ~abort};
        end
        slot0_reg <= pilot_slot;
        mode0_reg <= pilot_mode;
        slot1_reg <= slot0_reg;
        mode1_reg <= mode0_reg;
    end

    assign pipe_valid = valid_reg;
    assign pipe_slot0 = slot0_reg;
    assign pipe_slot1 = slot1_reg;
    assign pipe_mode0 = mode0_reg;
    assign pipe_mode1 = mode1_reg;
    assign est_valid  = valid_reg[1] & ~abort;

endmodule
