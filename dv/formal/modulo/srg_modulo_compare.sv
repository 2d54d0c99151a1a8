// Modulo compare proof harness

`include "srg_defs.vh"

module srg_modulo_compare (
    input wire                    clk,
    input wire [`SRG_SM_W+3:0]    true_a,
    input wire [`SRG_SM_W+3:0]    true_b
);

  localparam int SmW = `SRG_SM_W;
  localparam int TrueW = SmW + 4;
  localparam int Half = 1 << (SmW - 1);

  // Wrap both metrics and compare by the sign of the difference
  wire [SmW-1:0] wrapped_difference;
  wire           wrapped_less;
  wire           true_less;
  wire           close;

  assign wrapped_difference = true_a[SmW-1:0] - true_b[SmW-1:0];
  assign wrapped_less       = wrapped_difference[SmW-1];
  assign true_less          = true_a < true_b;
  assign close              = (true_a < true_b) ? (true_b - true_a < Half) : (true_a - true_b < Half);

  always @(posedge clk) begin
    if (close) begin
      assert (wrapped_less == true_less);
    end
  end

endmodule
