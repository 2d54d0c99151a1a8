// Modulation snapshot and 8PSK symbol count checker

`include "srg_defs.vh"
`include "srg_chk.svh"

// Bound to srg_ingress by the bind at the end of this file, so every
// testbench that compiles this file and srg_ingress runs it.
//
// A slot's MODULATION snapshot equals the field of the descriptor's ISI
// profile at acceptance, is QPSK after reset, and changes only at the
// acceptance of a descriptor into the slot, so it is steady from admission
// until release and after. An 8PSK frame's data sample 3 and later meet the
// count register of its slot already written with S - 1, S = ceil(N/3) of
// the header snapshot, computed here by a division.
module srg_mod_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              desc_fire,
    input wire [        `SRG_SLOT_ID_W-1:0] alloc_reg,
    input wire [                       1:0] desc_isi,
    input wire [ 4*`SRG_EST_CTRL_W-1:0]     isi_est_flat,
    input wire [            `SRG_SLOTS-1:0] slot_psk8_flat,
    input wire [`SRG_SLOTS*`SRG_HDR_W-1:0]  slot_hdr_flat,
    input wire                              sym_store,
    input wire                              head_psk8,
    input wire [        `SRG_SLOT_ID_W-1:0] head_slot,
    input wire [   `SRG_SLOT_ADDR_W-1:0]    head_word_reg,
    input wire [                       3:0] head_lane_reg,
    input wire [ `SRG_SLOT_ADDR_W+4-1:0]    head_last,
    input wire [                       2:0] pipe_valid,
    input wire [    3*`SRG_SLOT_ID_W-1:0]   pipe_slot
);

    localparam int Slots = `SRG_SLOTS;
    localparam int SlotW = `SRG_SLOT_ID_W;
    localparam int CtrlW = `SRG_EST_CTRL_W;
    localparam int IdxW = `SRG_SLOT_ADDR_W + 4;

    // Values of the previous cycle
    logic                  prev_rst_n;
    logic                  prev_fire;
    logic [     SlotW-1:0] prev_alloc;
    logic                  prev_field;
    logic [     Slots-1:0] prev_psk8;
    logic                  reset_seen = 1'b0;

    always @(posedge clk) begin
        prev_rst_n <= rst_n;
        prev_fire  <= rst_n && desc_fire;
        prev_alloc <= alloc_reg;
        prev_field <= isi_est_flat[desc_isi*CtrlW+`SRG_EST_MOD];
        prev_psk8  <= slot_psk8_flat;
        if (!rst_n) begin
            reset_seen <= 1'b1;
        end
    end

    wire armed = reset_seen && prev_rst_n && rst_n;

    // QPSK after reset
    a_mod_reset :
    assert property (@(posedge clk) (reset_seen && !prev_rst_n && rst_n) |-> (slot_psk8_flat == '0))
    else `SRG_CHK_FAIL("ingress: modulation snapshot not QPSK after reset")

    // The field of the profile at acceptance
    a_mod_admit :
    assert property (@(posedge clk) (armed && prev_fire) |-> (slot_psk8_flat[prev_alloc] == prev_field))
    else `SRG_CHK_FAIL($sformatf("ingress: modulation snapshot of slot %0d is %0d, the profile held %0d at acceptance",
                                 $sampled(prev_alloc), $sampled(slot_psk8_flat[prev_alloc]), $sampled(prev_field)))

    // Steady except at an acceptance into the slot
    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
        a_mod_steady :
        assert property (@(posedge clk) (armed && !(prev_fire && prev_alloc == slot)) |-> (slot_psk8_flat[slot] == prev_psk8[slot]))
        else `SRG_CHK_FAIL($sformatf("ingress: modulation snapshot of slot %0d changed without an acceptance", slot))
    end

    // The count register of an 8PSK frame is written before data sample 3
    // and holds S - 1 of the header snapshot
    function automatic int psk8_last(logic [`SRG_HDR_W-1:0] hdr);
        int n;
        n = hdr[`SRG_HDR_NB] * hdr[`SRG_HDR_ZDIV] * 32;
        return (n + 2) / 3 - 1;
    endfunction

    wire [IdxW-1:0] head_index = {head_word_reg, head_lane_reg};
    wire            count_due = rst_n && sym_store && head_psk8 && head_index >= 3;
    wire [`SRG_HDR_W-1:0] head_hdr = slot_hdr_flat[head_slot*`SRG_HDR_W+:`SRG_HDR_W];
    logic           pipe_busy;

    always @(*) begin
        pipe_busy = 1'b0;
        for (int stage = 0; stage < 3; stage++) begin
            if (pipe_valid[stage] && pipe_slot[stage*SlotW+:SlotW] == head_slot) begin
                pipe_busy = 1'b1;
            end
        end
    end

    a_psk8_count_ready :
    assert property (@(posedge clk) count_due |-> !pipe_busy)
    else `SRG_CHK_FAIL($sformatf("ingress: 8PSK data sample %0d of slot %0d before its count", $sampled(head_index), $sampled(head_slot)))

    a_psk8_count :
    assert property (@(posedge clk) count_due |-> (int'(head_last) == psk8_last(head_hdr)))
    else `SRG_CHK_FAIL($sformatf("ingress: 8PSK last sample %0d of slot %0d, S - 1 of its header is %0d",
                                 $sampled(head_last), $sampled(head_slot), psk8_last($sampled(head_hdr))))

endmodule

bind srg_ingress srg_mod_chk u_mod_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .desc_fire     (desc_fire),
    .alloc_reg     (alloc_reg),
    .desc_isi      (desc_isi),
    .isi_est_flat  (isi_est_flat),
    .slot_psk8_flat(slot_psk8_flat),
    .slot_hdr_flat (slot_hdr_flat),
    .sym_store     (sym_store),
    .head_psk8     (head_psk8),
    .head_slot     (head_slot),
    .head_word_reg (head_word_reg),
    .head_lane_reg (head_lane_reg),
    .head_last     (psk8_last_reg[head_slot]),
    .pipe_valid    (psk8_pipe_valid_reg),
    .pipe_slot     ({psk8_pipe_slot_reg[2], psk8_pipe_slot_reg[1], psk8_pipe_slot_reg[0]})
);
