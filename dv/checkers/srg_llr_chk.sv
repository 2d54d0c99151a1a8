// LLR unit checkers

`include "srg_defs.vh"
`include "srg_eq_tags.vh"
`include "srg_chk.svh"

// Order of the two cycles of an 8PSK step
//
// Idle cycles may fall between the two cycles of a step, but another step
// must not. The modulation may change only while no step is in the unit.
module srg_llr_step_chk #(
    parameter int StepW  = 1,
    parameter int Stages = 1
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    psk8,
    input wire                    s_valid,
    input wire                    s_half,
    input wire [Stages*StepW-1:0] step
);

  logic open_reg;
  logic busy;

  // Find a step still in the pipeline, by its valid or hold bit
  always_comb begin
    busy = 1'b0;
    for (int stage = 0; stage < Stages; stage++) begin
      busy |= step[stage*StepW] || step[stage*StepW+StepW-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) open_reg <= 1'b0;
    else if (s_valid && psk8) open_reg <= !s_half;
    else if (!psk8) open_reg <= 1'b0;
  end

  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && psk8 && s_half |-> open_reg)
  else `SRG_CHK_FAIL("second cycle of an 8PSK step without its first")

  a_first_after_second :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && psk8 && !s_half |-> !open_reg)
  else `SRG_CHK_FAIL("first cycle of an 8PSK step while the step before it lacks its second")

  a_mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) psk8 != $past(psk8) |-> !busy && !open_reg)
  else `SRG_CHK_FAIL("modulation changed with a step in the LLR unit")

endmodule

bind srg_llr srg_llr_step_chk #(
    .StepW (STEP_W),
    .Stages(DELAY + 1)
) u_step_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psk8   (psk8),
    .s_valid(s_valid),
    .s_half (s_half),
    .step   (step_reg)
);
