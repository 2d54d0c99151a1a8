// Frame flow checkers

`include "srg_defs.vh"
`include "srg_chk.svh"

// Hand-offs, ownership and output order between ingress, loop and egress
module srg_flow_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              ctrl_abort,

    input wire                              s_axis_sym_tready,
    input wire                              s_axis_desc_tvalid,
    input wire                              s_axis_desc_tready,
    input wire                              m_axis_bits_tvalid,
    input wire                              m_axis_bits_tready,
    input wire [31:0]                       m_axis_bits_tdata,
    input wire                              m_axis_bits_tlast,
    input wire                              m_axis_stat_tvalid,
    input wire                              m_axis_stat_tready,
    input wire [`SRG_STAT_W-1:0]            m_axis_stat_tdata,

    input wire [`SRG_SLOTS-1:0]             slots_busy,
    input wire [`SRG_SLOTS*`SRG_DESC_W-1:0] slot_desc_flat,
    input wire                              in_admit_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         in_admit_slot,
    input wire                              in_fill_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         in_fill_slot,
    input wire                              in_rej_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         in_rej_slot,
    input wire [`SRG_RES_W-1:0]             in_rej_result,
    input wire                              lp_done_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         lp_done_slot,
    input wire                              lp_done_ctx,
    input wire [3:0]                        lp_done_outer,
    input wire [2:0]                        lp_done_inner,
    input wire                              eg_ctx_release_valid,
    input wire                              eg_ctx_release_ctx,
    input wire                              eg_release_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         eg_release_slot,

    input wire                              eq_start,
    input wire [`SRG_SLOT_ID_W-1:0]         eq_slot,
    input wire                              eq_ctx,
    input wire                              eq_first_pass,
    input wire                              eq_done,
    input wire                              eq_busy,
    input wire                              eq_sym_rd_en,
    input wire                              dec_start,
    input wire [`SRG_SLOT_ID_W-1:0]         dec_slot,
    input wire                              dec_ctx,
    input wire                              dec_done,
    input wire                              dec_busy,

    input wire [`SRG_SLOT_ID_W-1:0]         eg_wr_slot,
    input wire [`SRG_SLOT_ID_W-1:0]         eg_rd_slot,
    input wire                              eg_slot_wr_en,
    input wire                              eg_slot_rd_en,
    input wire                              eg_dm_rd_en,
    input wire                              eg_dm_rd_ctx
);

    localparam SLOTS  = `SRG_SLOTS;
    localparam SLOT_W = `SRG_SLOT_ID_W;

    // Owners of a slot and of a context
    localparam [1:0] OWN_NONE    = 2'd0;
    localparam [1:0] OWN_INGRESS = 2'd1;
    localparam [1:0] OWN_LOOP    = 2'd2;
    localparam [1:0] OWN_EGRESS  = 2'd3;

    reg  [1:0]        slot_owner[0:SLOTS-1];
    reg  [SLOTS-1:0]  slot_sent;
    reg  [1:0]        ctx_owner [0:1];
    reg  [SLOT_W-1:0] admit_ptr;
    reg  [SLOT_W-1:0] release_ptr;
    reg               eq_running;
    reg               dec_running;
    reg  [SLOT_W-1:0] eq_hold_slot;
    reg               eq_hold_ctx;
    reg               eq_hold_first;
    reg  [SLOT_W-1:0] dec_hold_slot;
    reg               dec_hold_ctx;
    reg  [SLOT_W-1:0] head_slot;
    integer           i;

    wire              stat_fire;
    wire [15:0]       head_tag;

    assign stat_fire = m_axis_stat_tvalid & m_axis_stat_tready;
    assign head_tag  = slot_desc_flat[release_ptr*`SRG_DESC_W+:16];

    // Follow the hand-offs
    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < SLOTS; i = i + 1) begin
                slot_owner[i] <= OWN_NONE;
            end
            ctx_owner[0] <= OWN_NONE;
            ctx_owner[1] <= OWN_NONE;
            slot_sent    <= {SLOTS{1'b0}};
            admit_ptr    <= {SLOT_W{1'b0}};
            release_ptr  <= {SLOT_W{1'b0}};
            eq_running   <= 1'b0;
            dec_running  <= 1'b0;
        end else begin
            if (in_fill_valid && !ctrl_abort) begin
                slot_owner[in_fill_slot] <= OWN_LOOP;
            end
            if (in_rej_valid && !ctrl_abort) begin
                slot_owner[in_rej_slot] <= OWN_EGRESS;
            end
            if (lp_done_valid && !ctrl_abort) begin
                slot_owner[lp_done_slot] <= OWN_EGRESS;
                ctx_owner[lp_done_ctx]   <= OWN_EGRESS;
            end
            if (eg_ctx_release_valid && !ctrl_abort) begin
                ctx_owner[eg_ctx_release_ctx] <= OWN_NONE;
            end
            if (ctrl_abort) begin
                for (i = 0; i < SLOTS; i = i + 1) begin
                    if (slot_owner[i] != OWN_NONE) begin
                        slot_owner[i] <= OWN_EGRESS;
                    end
                end
                ctx_owner[0] <= OWN_NONE;
                ctx_owner[1] <= OWN_NONE;
            end
            if (eg_release_valid) begin
                slot_owner[eg_release_slot] <= OWN_NONE;
                release_ptr                 <= (release_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : release_ptr + 1'b1;
            end
            if (stat_fire) begin
                slot_sent[release_ptr] <= 1'b1;
            end
            if (in_admit_valid) begin
                slot_owner[in_admit_slot] <= OWN_INGRESS;
                slot_sent[in_admit_slot]  <= 1'b0;
                admit_ptr                 <= (admit_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : admit_ptr + 1'b1;
            end

            // Passes in flight
            if (eq_done || ctrl_abort) begin
                eq_running <= 1'b0;
            end
            if (eq_start && !ctrl_abort) begin
                eq_running    <= 1'b1;
                eq_hold_slot  <= eq_slot;
                eq_hold_ctx   <= eq_ctx;
                eq_hold_first <= eq_first_pass;
            end
            if (dec_done || ctrl_abort) begin
                dec_running <= 1'b0;
            end
            if (dec_start && !ctrl_abort) begin
                dec_running   <= 1'b1;
                dec_hold_slot <= dec_slot;
                dec_hold_ctx  <= dec_ctx;
            end
        end
    end

    // Check the outputs hold under backpressure
    a_bits_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_bits_tvalid && !m_axis_bits_tready |=> m_axis_bits_tvalid && $stable(m_axis_bits_tdata) && $stable(m_axis_bits_tlast))
    else `SRG_CHK_FAIL("flow: bits word changed before tready")

    a_stat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_stat_tvalid && !m_axis_stat_tready |=> m_axis_stat_tvalid && $stable(m_axis_stat_tdata))
    else `SRG_CHK_FAIL("flow: status word changed before tready")

    // Check one output stream at a time, bits before status
    a_one_stream :
    assert property (@(posedge clk) disable iff (!rst_n) !(m_axis_bits_tvalid && m_axis_stat_tvalid))
    else `SRG_CHK_FAIL("flow: bits and status presented together")

    // Check nothing is taken in an abort cycle
    a_abort_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) ctrl_abort |-> !s_axis_desc_tready && !s_axis_sym_tready)
    else `SRG_CHK_FAIL("flow: input ready during an abort")

    // Check slots are taken and freed round robin
    a_admit_order :
    assert property (@(posedge clk) disable iff (!rst_n) in_admit_valid |-> in_admit_slot == admit_ptr && slot_owner[in_admit_slot] == OWN_NONE)
    else `SRG_CHK_FAIL("flow: admission out of order or into a slot in use")

    a_release_order :
    assert property (@(posedge clk) disable iff (!rst_n) eg_release_valid |-> eg_release_slot == release_ptr && slot_owner[eg_release_slot] == OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: release out of admission order or of a slot egress does not own")

    // Check each hand-off comes from the owner
    a_fill_owner :
    assert property (@(posedge clk) disable iff (!rst_n) in_fill_valid && !ctrl_abort |-> slot_owner[in_fill_slot] == OWN_INGRESS)
    else `SRG_CHK_FAIL("flow: fill of a slot ingress does not own")

    a_rej_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_rej_valid && !ctrl_abort |-> slot_owner[in_rej_slot] == OWN_INGRESS && in_rej_result >= 1 && in_rej_result <= 4)
    else `SRG_CHK_FAIL("flow: rejection of a slot ingress does not own, or a bad result")

    a_done_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid && !ctrl_abort |-> slot_owner[lp_done_slot] == OWN_LOOP && ctx_owner[lp_done_ctx] != OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: frame end of a slot or context the loop does not own")

    a_done_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid |-> lp_done_outer >= 1 && lp_done_outer <= 8 && lp_done_inner >= 1 && lp_done_inner <= 4)
    else `SRG_CHK_FAIL("flow: frame end fields out of range")

    a_ctx_release_owner :
    assert property (@(posedge clk) disable iff (!rst_n) eg_ctx_release_valid && !ctrl_abort |-> ctx_owner[eg_ctx_release_ctx] == OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: release of a context egress does not own")

    // Check the busy slots match the owners
    a_busy_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        slots_busy == {slot_owner[2] != OWN_NONE, slot_owner[1] != OWN_NONE, slot_owner[0] != OWN_NONE})
    else `SRG_CHK_FAIL("flow: busy slots differ from the owned slots")

    // Check the memory ports are used by the owner only
    a_eq_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (eq_start || (eq_sym_rd_en && eq_running)) && !ctrl_abort |-> slot_owner[eq_slot] == OWN_LOOP && ctx_owner[eq_ctx] != OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: equalizer on a slot or context the loop does not own")

    a_dec_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_start && !ctrl_abort |-> slot_owner[dec_slot] == OWN_LOOP && ctx_owner[dec_ctx] != OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: decoder on a slot or context the loop does not own")

    a_eg_wr_owner :
    assert property (@(posedge clk) disable iff (!rst_n) eg_slot_wr_en && !ctrl_abort |-> slot_owner[eg_wr_slot] == OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: egress writes a slot it does not own")

    a_eg_rd_owner :
    assert property (@(posedge clk) disable iff (!rst_n) eg_slot_rd_en |-> slot_owner[eg_rd_slot] == OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: egress reads a slot it does not own")

    a_eg_ports_apart :
    assert property (@(posedge clk) disable iff (!rst_n) eg_slot_wr_en && eg_slot_rd_en |-> eg_wr_slot != eg_rd_slot)
    else `SRG_CHK_FAIL("flow: egress reads and writes one slot")

    a_dm_owner :
    assert property (@(posedge clk) disable iff (!rst_n) eg_dm_rd_en && !ctrl_abort |-> ctx_owner[eg_dm_rd_ctx] == OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: decision read of a context egress does not own")

    // Check a pass starts on an idle unit and its inputs hold
    a_eq_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) eq_start |-> !eq_running && !eq_busy)
    else `SRG_CHK_FAIL("flow: equalizer started while busy")

    a_eq_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        eq_running && !ctrl_abort |-> eq_slot == eq_hold_slot && eq_ctx == eq_hold_ctx && eq_first_pass == eq_hold_first)
    else `SRG_CHK_FAIL("flow: equalizer inputs changed during a pass")

    a_dec_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) dec_start |-> !dec_running && !dec_busy)
    else `SRG_CHK_FAIL("flow: decoder started while busy")

    a_dec_hold :
    assert property (@(posedge clk) disable iff (!rst_n) dec_running && !ctrl_abort |-> dec_slot == dec_hold_slot && dec_ctx == dec_hold_ctx)
    else `SRG_CHK_FAIL("flow: decoder inputs changed during a pass")

    // Check each tag leaves once, from the oldest slot
    a_stat_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_stat_tvalid |-> slot_owner[release_ptr] == OWN_EGRESS && !slot_sent[release_ptr] && m_axis_stat_tdata[`SRG_STAT_TAG] == head_tag)
    else `SRG_CHK_FAIL("flow: status word not of the oldest slot, or sent twice")

    a_bits_owner :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_bits_tvalid |-> slot_owner[release_ptr] == OWN_EGRESS)
    else `SRG_CHK_FAIL("flow: bits word of a slot egress does not own")

endmodule

// Ingress queue bounds and known slot ends
module srg_ingress_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ctrl_abort,
    input wire [1:0] queue_count_reg,
    input wire [3:0] drop_count_reg,
    input wire [3:0] drop_count_next,
    input wire [2:0] busy_reg,
    input wire [2:0] rej_pend_reg,
    input wire       fill_pend_reg,
    input wire       desc_fire,
    input wire       copy_active,
    input wire       psk8_last_parity
);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= 3)
    else `SRG_CHK_FAIL("ingress: owed frame queue above three")

    a_drop_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) ctrl_abort |-> drop_count_next >= drop_count_reg)
    else `SRG_CHK_FAIL("ingress: drop count wrapped")

    a_rej_busy :
    assert property (@(posedge clk) disable iff (!rst_n) (rej_pend_reg & ~busy_reg) == 3'b000)
    else `SRG_CHK_FAIL("ingress: rejection pending for a free slot")

    a_accept_no_copy :
    assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> !copy_active)
    else `SRG_CHK_FAIL("ingress: descriptor taken during a profile copy")

    // Check the 8PSK last-sample registers as a parity, because the slots
    // form an unpacked array that the binding cannot pass whole
    a_psk8_last_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(psk8_last_parity))
    else `SRG_CHK_FAIL("ingress: 8PSK last sample of a slot unknown after reset")

endmodule

// Loop queue bound
module srg_loop_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       in_fill_valid,
    input wire [1:0] queue_count_reg
);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) in_fill_valid |-> queue_count_reg < 3)
    else `SRG_CHK_FAIL("loop: filled frame with a full queue")

endmodule

// Egress copy queue bound
module srg_egress_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ctrl_abort,
    input wire       lp_done_valid,
    input wire       copy_pend_reg,
    input wire [2:0] copy_phase_reg
);

    a_copy_bound :
    assert property (@(posedge clk) disable iff (!rst_n) lp_done_valid && !ctrl_abort |-> !(copy_pend_reg && copy_phase_reg != 3'd0))
    else `SRG_CHK_FAIL("egress: decoded frame with the copy queue full")

endmodule

// Egress copy range
//
// A copy moves the information bits of the frame, K = (NB - MB) Z, so its
// decision reads stay below (NB - MB) Z / LANES words and its slot writes
// below ceil(K / 256) words. Z is ZDIV times 32 bits.
module srg_egress_copy_chk (
    input wire                                clk,
    input wire                                rst_n,
    input wire [ `SRG_SLOTS*`SRG_HDR_W-1:0]   slot_hdr_flat,
    input wire [    `SRG_SLOT_ID_W-1:0]       copy_slot,
    input wire                                dm_rd_en,
    input wire [     `SRG_DM_ADDR_W-1:0]      dm_rd_addr,
    input wire                                slot_wr_en,
    input wire [   `SRG_SLOT_ADDR_W-1:0]      slot_wr_addr
);

    localparam int WordsPerZdiv = 32 >> `SRG_LANES_LOG2;

    // Size the information part of the frame being copied
    wire [`SRG_HDR_W-1:0] hdr = slot_hdr_flat[copy_slot*`SRG_HDR_W+:`SRG_HDR_W];
    int info_blocks;
    int info_chunks;

    assign info_blocks = int'(hdr[`SRG_HDR_NB]) - int'(hdr[`SRG_HDR_MB]);
    assign info_chunks = info_blocks * int'(hdr[`SRG_HDR_ZDIV]);

    a_copy_read_info :
    assert property (@(posedge clk) disable iff (!rst_n)
        dm_rd_en |-> int'(dm_rd_addr) < info_chunks * WordsPerZdiv)
    else `SRG_CHK_FAIL($sformatf("egress: decision read %0d past the information words", dm_rd_addr))

    a_copy_write_info :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_wr_en |-> int'(slot_wr_addr) < (info_chunks + 7) / 8)
    else `SRG_CHK_FAIL($sformatf("egress: slot write %0d past the information bits", slot_wr_addr))

endmodule

bind srg_egress srg_egress_copy_chk u_egress_copy_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_hdr_flat(slot_hdr_flat),
    .copy_slot    (copy_slot_reg),
    .dm_rd_en     (eg_dm_rd_en),
    .dm_rd_addr   (eg_dm_rd_addr),
    .slot_wr_en   (eg_slot_wr_en),
    .slot_wr_addr (eg_slot_wr_addr)
);

// Order, ownership and wait of the joint flow proof
//
// The same properties as the joint proof in dv/formal/flow, written for the
// whole block. The wait bound takes the longest pass seen so far in place
// of the proof's pass bound, and sizes the copy and the output from the
// header of each frame.
module srg_flow_order_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              ctrl_abort,

    input wire                              s_axis_desc_tvalid,
    input wire                              s_axis_desc_tready,
    input wire [`SRG_DESC_W-1:0]            s_axis_desc_tdata,
    input wire                              m_axis_bits_tvalid,
    input wire                              m_axis_bits_tready,
    input wire                              m_axis_stat_tvalid,
    input wire                              m_axis_stat_tready,
    input wire [`SRG_STAT_W-1:0]            m_axis_stat_tdata,

    input wire [`SRG_SLOTS*`SRG_HDR_W-1:0]  slot_hdr_flat,
    input wire                              in_admit_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         in_admit_slot,
    input wire                              in_fill_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         in_fill_slot,
    input wire                              in_rej_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         in_rej_slot,
    input wire                              lp_done_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         lp_done_slot,
    input wire                              eg_release_valid,
    input wire [`SRG_SLOT_ID_W-1:0]         eg_release_slot,

    input wire                              eq_start,
    input wire                              eq_done,
    input wire                              dec_start,
    input wire                              dec_done,
    input wire                              dec_abort,
    input wire [`SRG_SLOT_ID_W-1:0]         dec_slot,
    input wire                              snap_rd_en
);

    localparam SLOTS = `SRG_SLOTS;

    localparam [1:0] OWN_NONE    = 2'd0;
    localparam [1:0] OWN_INGRESS = 2'd1;
    localparam [1:0] OWN_LOOP    = 2'd2;
    localparam [1:0] OWN_EGRESS  = 2'd3;

    wire desc_fire;
    wire stat_fire;

    assign desc_fire = s_axis_desc_tvalid & s_axis_desc_tready;
    assign stat_fire = m_axis_stat_tvalid & m_axis_stat_tready;

    // Keep the tags and outer limits of the admitted frames, oldest first
    logic [15:0] tag_queue  [$];
    logic [2:0]  outer_queue[$];
    logic [1:0]  slot_owner [SLOTS];
    int          out_slot;

    always @(posedge clk) begin
        if (!rst_n) begin
            tag_queue.delete();
            outer_queue.delete();
            out_slot <= 0;
            for (int s = 0; s < SLOTS; s++) begin
                slot_owner[s] <= OWN_NONE;
            end
        end else begin
            if (desc_fire) begin
                tag_queue.push_back(s_axis_desc_tdata[`SRG_DESC_TAG]);
                outer_queue.push_back(s_axis_desc_tdata[`SRG_DESC_OUTER]);
            end
            if (stat_fire && tag_queue.size() != 0) begin
                void'(tag_queue.pop_front());
                void'(outer_queue.pop_front());
                out_slot <= (out_slot + 1) % SLOTS;
            end
            if (in_fill_valid && !ctrl_abort) begin
                slot_owner[in_fill_slot] <= OWN_LOOP;
            end
            if (in_rej_valid && !ctrl_abort) begin
                slot_owner[in_rej_slot] <= OWN_EGRESS;
            end
            if (lp_done_valid && !ctrl_abort) begin
                slot_owner[lp_done_slot] <= OWN_EGRESS;
            end
            if (ctrl_abort) begin
                for (int s = 0; s < SLOTS; s++) begin
                    if (slot_owner[s] != OWN_NONE) begin
                        slot_owner[s] <= OWN_EGRESS;
                    end
                end
            end
            if (eg_release_valid) begin
                slot_owner[eg_release_slot] <= OWN_NONE;
            end
            if (in_admit_valid) begin
                slot_owner[in_admit_slot] <= OWN_INGRESS;
            end
        end
    end

    // Check each tag leaves once, in admission order
    a_admit_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) in_admit_valid == desc_fire)
    else `SRG_CHK_FAIL("flow: admission pulse differs from the descriptor handshake")

    a_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) tag_queue.size() <= SLOTS)
    else `SRG_CHK_FAIL("flow: more frames in flight than slots")

    a_stat_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_stat_tvalid |-> tag_queue.size() != 0 && m_axis_stat_tdata[`SRG_STAT_TAG] == tag_queue[0])
    else `SRG_CHK_FAIL($sformatf("flow: status word tag %h is not the oldest admitted tag", $sampled(m_axis_stat_tdata[`SRG_STAT_TAG])))

    a_bits_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) m_axis_bits_tvalid |-> tag_queue.size() != 0)
    else `SRG_CHK_FAIL("flow: bits word with no frame in flight")

    // Check the hand-offs and snapshot reads keep slots apart
    a_fill_rej_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(in_fill_valid && in_rej_valid && in_fill_slot == in_rej_slot))
    else `SRG_CHK_FAIL("flow: fill and rejection of one slot together")

    a_snap_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        snap_rd_en && !ctrl_abort && !dec_abort && !$past(ctrl_abort) |-> slot_owner[dec_slot] == OWN_LOOP)
    else `SRG_CHK_FAIL("flow: decoder reads the snapshot of a slot the loop does not own")

    // Measure the longest pass so far, start to done
    longint cycle;
    longint eq_start_at;
    longint dec_start_at;
    int     pass_max;

    always @(posedge clk) begin
        if (!rst_n) begin
            cycle    <= 0;
            pass_max <= 0;
        end else begin
            cycle <= cycle + 1;
            if (eq_start) begin
                eq_start_at <= cycle;
            end
            if (dec_start) begin
                dec_start_at <= cycle;
            end
            if (eq_done && int'(cycle - eq_start_at) > pass_max) begin
                pass_max <= int'(cycle - eq_start_at);
            end
            if (dec_done && int'(cycle - dec_start_at) > pass_max) begin
                pass_max <= int'(cycle - dec_start_at);
            end
        end
    end

    // Size the copy and the output of a frame from its header
    function automatic int copy_cycles(input logic [`SRG_HDR_W-1:0] hdr);
        int blocks = int'(hdr[`SRG_HDR_NB]) - int'(hdr[`SRG_HDR_MB]);
        int zdiv = int'(hdr[`SRG_HDR_ZDIV]);
        return 3 + blocks * (zdiv * 32 / `SRG_LANES + 2 + zdiv);
    endfunction

    function automatic int out_cycles(input logic [`SRG_HDR_W-1:0] hdr);
        int words = (int'(hdr[`SRG_HDR_NB]) - int'(hdr[`SRG_HDR_MB])) * int'(hdr[`SRG_HDR_ZDIV]);
        return 7 + (words - 1) + 3 * ((words - 1) / 8);
    endfunction

    int copy_max;
    int wait_bound;

    always_comb begin
        copy_max = 0;
        for (int s = 0; s < SLOTS; s++) begin
            if (copy_cycles(slot_hdr_flat[s*`SRG_HDR_W+:`SRG_HDR_W]) > copy_max) begin
                copy_max = copy_cycles(slot_hdr_flat[s*`SRG_HDR_W+:`SRG_HDR_W]);
            end
        end
        wait_bound = 2 * (2 * pass_max + 3) * (outer_queue.size() != 0 ? int'(outer_queue[0]) + 1 : 1) + 2 + copy_max
                     + copy_cycles(slot_hdr_flat[out_slot*`SRG_HDR_W+:`SRG_HDR_W])
                     + out_cycles(slot_hdr_flat[out_slot*`SRG_HDR_W+:`SRG_HDR_W]);
    end

    // Time the oldest frame from its hand-off by ingress, over stretches
    // with both outputs ready and no abort
    logic running;
    logic wait_clean;
    int   wait_age;

    assign running = (tag_queue.size() != 0) && (slot_owner[out_slot] == OWN_LOOP || slot_owner[out_slot] == OWN_EGRESS);

    always @(posedge clk) begin
        if (!rst_n || stat_fire || !running) begin
            wait_age   <= 0;
            wait_clean <= 1'b1;
        end else begin
            wait_age <= wait_age + 1;
            if (ctrl_abort || !m_axis_bits_tready || !m_axis_stat_tready) begin
                wait_clean <= 1'b0;
            end
        end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        stat_fire && running && wait_clean && !ctrl_abort && m_axis_bits_tready |-> wait_age < wait_bound)
    else `SRG_CHK_FAIL($sformatf("flow: oldest frame waited %0d cycles, bound %0d", $sampled(wait_age), $sampled(wait_bound)))

endmodule
