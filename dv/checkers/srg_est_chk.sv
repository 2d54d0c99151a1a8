// Tap estimation checkers

`include "srg_defs.vh"
`include "srg_chk.svh"

// Pilot routing, the estimate hold and the frame-owned snapshot write
//
// A slot is in ingress from in_admit until in_fill or in_rej. Its estimate
// is pending from the cycle after pilot_last up to the est_valid cycle, or
// until an abort, and ingress must hold its hand-offs meanwhile. An estimate that replaces taps must
// reach the slot of the frame whose pilot_last came two cycles before,
// while that frame is still in ingress.
module srg_est_chk (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                ctrl_abort,

    input wire                                s_axis_sym_tvalid,
    input wire                                s_axis_sym_tready,
    input wire                                s_axis_sym_tlast,

    input wire                                in_admit_valid,
    input wire [        `SRG_SLOT_ID_W-1:0]   in_admit_slot,
    input wire                                in_fill_valid,
    input wire [        `SRG_SLOT_ID_W-1:0]   in_fill_slot,
    input wire                                in_rej_valid,
    input wire [        `SRG_SLOT_ID_W-1:0]   in_rej_slot,
    input wire [ `SRG_SLOTS*`SRG_TAPS_W-1:0]  slot_taps_flat,
    input wire [`SRG_SLOTS*`SRG_EXTRA_W-1:0]  slot_extra_flat,

    input wire                                pilot_valid,
    input wire                                pilot_first,
    input wire                                pilot_last,
    input wire [      `SRG_PILOT_SEQ_W-1:0]   pilot_seq,
    input wire [                       1:0]   pilot_periods,
    input wire [                       1:0]   pilot_mode,
    input wire [        `SRG_SLOT_ID_W-1:0]   pilot_slot,
    input wire [                      15:0]   pilot_tag,

    input wire                                est_valid,
    input wire [        `SRG_SLOT_ID_W-1:0]   est_slot,
    input wire [                       1:0]   est_mode,
    input wire [          `SRG_TAPS*16-1:0]   est_taps,
    input wire [          `SRG_EXTRA_W-1:0]   est_extra
);

    localparam int Slots = `SRG_SLOTS;
    localparam int SlotW = `SRG_SLOT_ID_W;
    localparam int TapsW = `SRG_TAPS * 16;
    localparam int ExtraW = `SRG_EXTRA_W;

    wire sym_fire  = s_axis_sym_tvalid && s_axis_sym_tready;
    wire pilot_end = pilot_valid && pilot_last;
    wire est_taps_wr  = est_valid && (est_mode == `SRG_EST_MAIN || est_mode == `SRG_EST_ALL);
    wire est_extra_wr = est_valid && est_mode == `SRG_EST_ALL;

    function automatic int pilot_length(logic [1:0] periods);
        return `SRG_PILOT_PREFIX + (`SRG_PILOT_PERIOD << periods);
    endfunction

    // Follow the slots held by ingress
    logic [Slots-1:0] in_ingress;

    always_ff @(posedge clk) begin
        if (!rst_n || ctrl_abort) begin
            in_ingress <= '0;
        end else begin
            if (in_fill_valid) in_ingress[in_fill_slot] <= 1'b0;
            if (in_rej_valid) in_ingress[in_rej_slot] <= 1'b0;
            if (in_admit_valid) in_ingress[in_admit_slot] <= 1'b1;
        end
    end

    // Follow the slots whose snapshot has been written once
    logic [Slots-1:0] slot_known;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            slot_known <= '0;
        end else if (in_admit_valid) begin
            slot_known[in_admit_slot] <= 1'b1;
        end
    end

    // Follow the pilot samples of the current preamble
    int                          pilot_count;
    logic [`SRG_PILOT_SEQ_W-1:0] first_seq;
    logic [                 1:0] first_periods;
    logic [                 1:0] first_mode;
    logic [           SlotW-1:0] first_slot;
    logic [                15:0] first_tag;

    always_ff @(posedge clk) begin
        if (!rst_n || ctrl_abort) begin
            pilot_count <= 0;
        end else if (pilot_end || (sym_fire && s_axis_sym_tlast)) begin
            pilot_count <= 0;
        end else if (pilot_valid) begin
            pilot_count <= pilot_count + 1;
        end
        if (pilot_valid && pilot_first) begin
            first_seq     <= pilot_seq;
            first_periods <= pilot_periods;
            first_mode    <= pilot_mode;
            first_slot    <= pilot_slot;
            first_tag     <= pilot_tag;
        end
    end

    // Follow the estimate owed since pilot_last
    logic             pend;
    logic [SlotW-1:0] pend_slot;
    logic [      1:0] last_valid;
    logic [SlotW-1:0] last_slot [2];
    logic [      1:0] last_mode [2];

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            pend       <= 1'b0;
            last_valid <= 2'b00;
        end else begin
            if (est_valid || ctrl_abort) pend <= 1'b0;
            if (pilot_end && !ctrl_abort) begin
                pend      <= 1'b1;
                pend_slot <= pilot_slot;
            end
            last_valid <= {last_valid[0] && !ctrl_abort, pilot_end && !ctrl_abort};
        end
        last_slot[0] <= pilot_slot;
        last_mode[0] <= pilot_mode;
        last_slot[1] <= last_slot[0];
        last_mode[1] <= last_mode[0];
    end

    // Check pilot samples are transfers of a frame with estimation on
    a_pilot_transfer :
    assert property (@(posedge clk) disable iff (!rst_n) pilot_valid |-> sym_fire && pilot_mode != `SRG_EST_OFF)
    else `SRG_CHK_FAIL("est: pilot sample without a transfer, or of a frame with estimation off")

    a_pilot_flags :
    assert property (@(posedge clk) disable iff (!rst_n) !pilot_valid |-> !pilot_first && !pilot_last)
    else `SRG_CHK_FAIL("est: pilot_first or pilot_last without a pilot sample")

    // Check the preamble starts with pilot_first and ends after P samples
    a_pilot_first :
    assert property (@(posedge clk) disable iff (!rst_n) pilot_valid |-> pilot_first == (pilot_count == 0))
    else `SRG_CHK_FAIL($sformatf("est: pilot_first on sample %0d of a preamble", pilot_count))

    a_pilot_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        pilot_valid |-> pilot_last == (pilot_count == pilot_length(pilot_periods) - 1))
    else `SRG_CHK_FAIL($sformatf("est: pilot_last on sample %0d of a preamble of %0d", pilot_count, pilot_length(pilot_periods)))

    a_pilot_snapshot :
    assert property (@(posedge clk) disable iff (!rst_n)
        pilot_valid && !pilot_first |-> pilot_seq == first_seq && pilot_periods == first_periods
                                        && pilot_mode == first_mode && pilot_slot == first_slot && pilot_tag == first_tag)
    else `SRG_CHK_FAIL("est: head frame snapshot changed during its preamble")

    // Check the estimate follows pilot_last by two cycles
    a_est_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        est_valid |-> !ctrl_abort && last_valid[1] && est_slot == last_slot[1] && est_mode == last_mode[1])
    else `SRG_CHK_FAIL($sformatf("est: estimate of slot %0d without a pilot_last two cycles before", est_slot))

    a_est_published :
    assert property (@(posedge clk) disable iff (!rst_n) last_valid[1] && !ctrl_abort |-> est_valid)
    else `SRG_CHK_FAIL($sformatf("est: estimate of slot %0d not published two cycles after pilot_last", last_slot[1]))

    // Check an estimate that replaces taps reaches a frame still in ingress
    a_est_in_ingress :
    assert property (@(posedge clk) disable iff (!rst_n) est_taps_wr |-> pend && est_slot == pend_slot && in_ingress[est_slot])
    else `SRG_CHK_FAIL($sformatf("est: estimate for slot %0d, whose frame has left ingress", est_slot))

    // Check no frame leaves ingress while its estimate is pending
    a_fill_held :
    assert property (@(posedge clk) disable iff (!rst_n) in_fill_valid |-> !(pend && in_fill_slot == pend_slot))
    else `SRG_CHK_FAIL($sformatf("est: fill of slot %0d with its estimate pending", in_fill_slot))

    a_rej_held :
    assert property (@(posedge clk) disable iff (!rst_n) in_rej_valid |-> !(pend && in_rej_slot == pend_slot))
    else `SRG_CHK_FAIL($sformatf("est: rejection of slot %0d with its estimate pending", in_rej_slot))

    // Check the snapshot takes the estimate and changes at no other time
    //
    // The previous cycle is kept in registers rather than read with $past,
    // so the checks read the same values in every simulator. The compares
    // are exact because a slot admitted from a profile whose taps were never
    // written holds x.
    genvar s;
    generate
        for (s = 0; s < Slots; s++) begin : g_slot
            wire [ TapsW-1:0] taps = slot_taps_flat[s*`SRG_TAPS_W+:TapsW];
            wire [ExtraW-1:0] extra = slot_extra_flat[s*ExtraW+:ExtraW];
            wire              admit = in_admit_valid && in_admit_slot == s;
            wire              taps_wr = est_taps_wr && est_slot == s;
            wire              extra_wr = est_extra_wr && est_slot == s;

            logic              taps_wr_prev;
            logic              extra_wr_prev;
            logic              taps_kept_prev;
            logic              extra_kept_prev;
            logic [ TapsW-1:0] taps_prev;
            logic [ExtraW-1:0] extra_prev;
            logic [ TapsW-1:0] est_taps_prev;
            logic [ExtraW-1:0] est_extra_prev;

            always_ff @(posedge clk) begin
                taps_wr_prev    <= taps_wr;
                extra_wr_prev   <= extra_wr;
                taps_kept_prev  <= slot_known[s] && !admit && !taps_wr;
                extra_kept_prev <= slot_known[s] && !admit && !extra_wr;
                taps_prev       <= taps;
                extra_prev      <= extra;
                est_taps_prev   <= est_taps;
                est_extra_prev  <= est_extra;
            end

            a_taps_written :
            assert property (@(posedge clk) disable iff (!rst_n) taps_wr_prev |-> taps === est_taps_prev)
            else `SRG_CHK_FAIL($sformatf("est: estimated taps not in the snapshot of slot %0d", s))

            a_extra_written :
            assert property (@(posedge clk) disable iff (!rst_n) extra_wr_prev |-> extra === est_extra_prev)
            else `SRG_CHK_FAIL($sformatf("est: estimated extra taps not in the snapshot of slot %0d", s))

            a_taps_owned :
            assert property (@(posedge clk) disable iff (!rst_n) taps_kept_prev |-> taps === taps_prev)
            else `SRG_CHK_FAIL($sformatf("est: taps of slot %0d changed with no admission or estimate", s))

            a_extra_owned :
            assert property (@(posedge clk) disable iff (!rst_n) extra_kept_prev |-> extra === extra_prev)
            else `SRG_CHK_FAIL($sformatf("est: extra taps of slot %0d changed with no admission or estimate", s))
        end
    endgenerate

endmodule
