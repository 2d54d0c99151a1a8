// Modulation checkers

`include "srg_defs.vh"
`include "srg_chk.svh"

// Mode of an equalizer pass
//
// A pass takes its mode from eq_psk8 in its start cycle. From the first busy
// cycle through the cycle of eq_done or eq_abort, the mode register and the
// mode input of every unit must hold that value, whatever eq_psk8 does.
module srg_psk8_pass_chk #(
    parameter int Units = 1
) (
    input wire             clk,
    input wire             rst_n,
    input wire             eq_start,
    input wire             eq_abort,
    input wire             eq_done,
    input wire             eq_busy,
    input wire             eq_psk8,
    input wire [Units-1:0] unit_psk8
);

  logic open_reg;
  logic mode_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (eq_start && !eq_busy && !eq_abort) begin
      open_reg <= 1'b1;
      mode_reg <= eq_psk8;
    end else if (eq_done || eq_abort) begin
      open_reg <= 1'b0;
    end
  end

  a_pass_mode :
  assert property (@(posedge clk) disable iff (!rst_n) open_reg |-> unit_psk8 == {Units{mode_reg}})
  else `SRG_CHK_FAIL($sformatf("srg_psk8_pass_chk: unit modes %b in a pass started with eq_psk8 %0d",
                               $sampled(unit_psk8), $sampled(mode_reg)))

endmodule

// Mode of the passes of a slot
//
// A slot takes the MODULATION bit of its descriptor's ISI profile in the cycle
// of the descriptor handshake. Every equalizer pass of the slot's frame must
// run in that mode. srg_mod_chk holds the snapshot itself.
module srg_psk8_slot_chk (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            in_admit_valid,
    input wire [      `SRG_SLOT_ID_W-1:0] in_admit_slot,
    input wire [         `SRG_DESC_W-1:0] s_axis_desc_tdata,
    input wire [ 4*`SRG_EST_CTRL_W-1:0] isi_est_flat,
    input wire                            eg_release_valid,
    input wire [      `SRG_SLOT_ID_W-1:0] eg_release_slot,
    input wire                            eq_busy,
    input wire [      `SRG_SLOT_ID_W-1:0] eq_slot,
    input wire                            pass_psk8
);

  localparam int Slots = `SRG_SLOTS;
  localparam int CtrlW = `SRG_EST_CTRL_W;

  wire [1:0] profile = s_axis_desc_tdata[`SRG_DESC_ISI];
  wire       admitted_mode = isi_est_flat[int'(profile)*CtrlW+`SRG_EST_MOD];

  logic [Slots-1:0] used_reg;
  logic [Slots-1:0] mode_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= '0;
      mode_reg <= '0;
    end else begin
      if (eg_release_valid && int'(eg_release_slot) < Slots) used_reg[eg_release_slot] <= 1'b0;
      if (in_admit_valid && int'(in_admit_slot) < Slots) begin
        used_reg[in_admit_slot] <= 1'b1;
        mode_reg[in_admit_slot] <= admitted_mode;
      end
    end
  end

  a_mode_of_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_busy && int'(eq_slot) < Slots |-> used_reg[eq_slot] && pass_psk8 == mode_reg[eq_slot])
  else `SRG_CHK_FAIL($sformatf("srg_psk8_slot_chk: equalizer pass of slot %0d in mode %0d, the slot's is %0d",
                               $sampled(eq_slot), $sampled(pass_psk8), $sampled(mode_reg[eq_slot])))

  // Check that the mode is known out of reset
  //
  // The mode register loads from the mode of eq_slot in every idle cycle, so
  // it goes unknown if the slot register does, and on gates that reaches
  // eq_busy through the schedule select.
  a_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pass_psk8))
  else `SRG_CHK_FAIL($sformatf("srg_psk8_slot_chk: equalizer mode unknown, eq_slot %b", $sampled(eq_slot)))

endmodule
