// Cancellation front end step checker

`include "srg_defs.vh"
`include "srg_eq_tags.vh"
`include "srg_chk.svh"

// 8PSK step order at the front end
//
// The cancelled sample of an 8PSK step is formed from its first half and held
// for its second, so each valid first half must be followed at once by the
// valid second half of the same step, and the modulation must not change
// while a step is in the unit. The unit reset of an abort drops a step whose
// first half comes in the reset cycle, and the reset is read in that cycle,
// because disable iff reads it after the edge.
module srg_cancel_step_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     psk8,
    input wire [`SRG_EQ_TAG_W-1:0] s_tag,
    input wire                     valid1_reg,
    input wire                     valid2_reg
);

  wire valid = s_tag[`SRG_EQ_TAG_VALID];
  wire half = s_tag[`SRG_EQ_TAG_HALF];

  a_second_follows :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && psk8 && valid && !half |=> valid && half)
  else `SRG_CHK_FAIL("8PSK first half not followed by its second half")

  a_first_precedes :
  assert property (@(posedge clk) disable iff (!rst_n)
      psk8 && valid && half |-> $past(psk8 && valid && !half))
  else `SRG_CHK_FAIL("8PSK second half without its first half")

  a_mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) valid1_reg || valid2_reg |-> $stable(psk8))
  else `SRG_CHK_FAIL("modulation changed with a step in the cancellation front end")

endmodule

bind srg_cancel srg_cancel_step_chk u_step_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psk8      (psk8),
    .s_tag     (s_tag),
    .valid1_reg(valid1_reg),
    .valid2_reg(valid2_reg)
);
