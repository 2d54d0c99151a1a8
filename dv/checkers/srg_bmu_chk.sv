// Branch metric step checker

`include "srg_defs.vh"
`include "srg_eq_tags.vh"
`include "srg_chk.svh"

// Cycle order of a step
//
// A QPSK step is one cycle with the half bit clear. An 8PSK step is two
// valid cycles back to back, the half bit clear and then set. The unit reset
// of an abort drops a step whose cycle 0 arrives in the reset cycle, so such
// a cycle 0 needs no cycle 1. The reset is read in that cycle, because
// disable iff reads it after the edge.
module srg_bmu_step_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     psk8,
    input wire [`SRG_EQ_TAG_W-1:0] s_tag
);

  wire valid = s_tag[`SRG_EQ_TAG_VALID];
  wire half = s_tag[`SRG_EQ_TAG_HALF];

  qpsk_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (valid && !psk8) |-> !half)
  else `SRG_CHK_FAIL("QPSK step with the half bit set")

  psk8_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && valid && psk8 && !half) |=> (valid && half))
  else `SRG_CHK_FAIL("8PSK step without its second cycle")

  psk8_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (valid && psk8 && half) |-> $past(
      valid && !half
  ))
  else `SRG_CHK_FAIL("8PSK second cycle without its first")

endmodule

bind srg_bmu_pipe srg_bmu_step_chk u_step_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .psk8 (psk8),
    .s_tag(s_tag)
);
