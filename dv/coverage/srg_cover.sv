// Srirangam-FTN cover points

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_cover (
    input wire                       clk,
    input wire                       rst_n,

    input wire                       s_axis_desc_tvalid,
    input wire                       s_axis_desc_tready,
    input wire [              1:0]   desc_code,
    input wire                       m_axis_bits_tvalid,
    input wire                       m_axis_bits_tready,
    input wire                       m_axis_stat_tvalid,
    input wire                       m_axis_stat_tready,
    input wire                       s_apb_psel,
    input wire                       s_apb_penable,
    input wire                       s_apb_pready,

    input wire                       ctrl_flush,
    input wire                       ctrl_abort,
    input wire                       idle,
    input wire [   `SRG_SLOTS-1:0]   slots_busy,
    input wire                       validating,
    input wire [              2:0]   ctx0_state,
    input wire [              2:0]   ctx1_state,

    input wire                       in_admit_valid,
    input wire [`SRG_SLOT_ID_W-1:0]  in_admit_slot,
    input wire                       in_fill_valid,
    input wire [`SRG_SLOT_ID_W-1:0]  in_fill_slot,
    input wire                       in_rej_valid,
    input wire [   `SRG_RES_W-1:0]   in_rej_result,
    input wire                       lp_done_valid,
    input wire [`SRG_SLOT_ID_W-1:0]  lp_done_slot,
    input wire                       lp_done_converged,
    input wire [              3:0]   lp_done_outer,
    input wire [              2:0]   lp_done_inner,

    input wire                       dec_done,
    input wire                       dec_stop,
    input wire                       dec_stop_prev,
    input wire [              2:0]   dec_stop_iter
);

    localparam SLOTS   = `SRG_SLOTS;
    localparam SEQ_W   = 8;
    localparam [2:0] CTX_FREE = 3'd0;

    // Record the admission order of each slot
    //
    // Slots are taken round robin, but the sequence number is kept here so
    // the age test does not depend on that rule.
    reg  [SEQ_W-1:0] admit_count_reg;
    reg  [SEQ_W-1:0] slot_seq_reg [0:SLOTS-1];
    reg  [SLOTS-1:0] in_loop_reg;
    reg              idle_prev_reg;
    reg              desc_fire_prev_reg;
    reg  [      1:0] desc_code_prev_reg;

    wire             desc_fire;

    assign desc_fire = s_axis_desc_tvalid & s_axis_desc_tready;

    integer slot;

    always @(posedge clk) begin
        if (!rst_n) begin
            admit_count_reg    <= {SEQ_W{1'b0}};
            in_loop_reg        <= {SLOTS{1'b0}};
            idle_prev_reg      <= 1'b0;
            desc_fire_prev_reg <= 1'b0;
            desc_code_prev_reg <= 2'd0;
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                slot_seq_reg[slot] <= {SEQ_W{1'b0}};
            end
        end else begin
            idle_prev_reg      <= idle;
            desc_fire_prev_reg <= desc_fire;
            if (desc_fire) begin
                desc_code_prev_reg <= desc_code;
            end

            if (in_admit_valid) begin
                slot_seq_reg[in_admit_slot] <= admit_count_reg;
                admit_count_reg             <= admit_count_reg + 1'b1;
            end

            // Track frames owned by the loop
            if (ctrl_abort) begin
                in_loop_reg <= {SLOTS{1'b0}};
            end else begin
                for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                    if (in_fill_valid && in_fill_slot == slot[`SRG_SLOT_ID_W-1:0]) begin
                        in_loop_reg[slot] <= 1'b1;
                    end else if (lp_done_valid && lp_done_slot == slot[`SRG_SLOT_ID_W-1:0]) begin
                        in_loop_reg[slot] <= 1'b0;
                    end
                end
            end
        end
    end

    // Find an older frame still in the loop when a frame ends
    reg             older_in_loop;
    reg [SEQ_W-1:0] age;
    integer         other;

    always @(*) begin
        older_in_loop = 1'b0;
        age           = {SEQ_W{1'b0}};
        for (other = 0; other < SLOTS; other = other + 1) begin
            age = slot_seq_reg[lp_done_slot] - slot_seq_reg[other];
            if (other[`SRG_SLOT_ID_W-1:0] != lp_done_slot && in_loop_reg[other] && age != 0 && !age[SEQ_W-1]) begin
                older_in_loop = 1'b1;
            end
        end
    end

    // Count the frames in the loop
    wire [1:0] loop_frames;

    assign loop_frames = {1'b0, in_loop_reg[0]} + {1'b0, in_loop_reg[1]} + {1'b0, in_loop_reg[2]};

    // Rejections
    cov_reject_bad_code: cover property (@(posedge clk) disable iff (!rst_n)
        in_rej_valid && in_rej_result == `SRG_RES_BAD_CODE);
    cov_reject_bad_isi: cover property (@(posedge clk) disable iff (!rst_n)
        in_rej_valid && in_rej_result == `SRG_RES_BAD_ISI);
    cov_reject_short: cover property (@(posedge clk) disable iff (!rst_n)
        in_rej_valid && in_rej_result == `SRG_RES_SHORT);
    cov_reject_long: cover property (@(posedge clk) disable iff (!rst_n)
        in_rej_valid && in_rej_result == `SRG_RES_LONG);

    // Convergence and stops
    cov_converged_first_iteration: cover property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid && lp_done_converged && lp_done_outer == 4'd1 && lp_done_inner == 3'd1);
    cov_stop_iteration_1: cover property (@(posedge clk) disable iff (!rst_n)
        dec_done && dec_stop && !dec_stop_prev && dec_stop_iter == 3'd1);
    cov_stop_iteration_2: cover property (@(posedge clk) disable iff (!rst_n)
        dec_done && dec_stop && !dec_stop_prev && dec_stop_iter == 3'd2);
    cov_stop_iteration_3: cover property (@(posedge clk) disable iff (!rst_n)
        dec_done && dec_stop && !dec_stop_prev && dec_stop_iter == 3'd3);
    cov_stop_iteration_4: cover property (@(posedge clk) disable iff (!rst_n)
        dec_done && dec_stop && !dec_stop_prev && dec_stop_iter == 3'd4);
    cov_stop_previous_pass: cover property (@(posedge clk) disable iff (!rst_n)
        dec_done && dec_stop && dec_stop_prev);
    cov_not_converged: cover property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid && !lp_done_converged);

    // Abort and flush
    cov_abort_two_in_loop: cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_abort && loop_frames >= 2'd2);
    cov_abort_bits_held: cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_abort && m_axis_bits_tvalid && !m_axis_bits_tready);
    cov_flush_idle: cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_flush && idle && !idle_prev_reg);

    // Occupancy and ordering
    cov_both_contexts: cover property (@(posedge clk) disable iff (!rst_n)
        ctx0_state != CTX_FREE && ctx1_state != CTX_FREE);
    cov_three_slots: cover property (@(posedge clk) disable iff (!rst_n)
        &slots_busy);
    cov_younger_ends_first: cover property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid && older_in_loop);
    cov_back_to_back_codes: cover property (@(posedge clk) disable iff (!rst_n)
        desc_fire && desc_fire_prev_reg && desc_code != desc_code_prev_reg);

    // Backpressure and waits
    cov_bits_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_axis_bits_tvalid && !m_axis_bits_tready);
    cov_stat_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_axis_stat_tvalid && !m_axis_stat_tready);
    cov_apb_wait_validation: cover property (@(posedge clk) disable iff (!rst_n)
        s_apb_psel && s_apb_penable && !s_apb_pready && validating);

endmodule

bind srg_top srg_cover u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_desc_tvalid(s_axis_desc_tvalid),
    .s_axis_desc_tready(s_axis_desc_tready),
    .desc_code         (s_axis_desc_tdata[`SRG_DESC_CODE]),
    .m_axis_bits_tvalid(m_axis_bits_tvalid),
    .m_axis_bits_tready(m_axis_bits_tready),
    .m_axis_stat_tvalid(m_axis_stat_tvalid),
    .m_axis_stat_tready(m_axis_stat_tready),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pready      (s_apb_pready),
    .ctrl_flush        (ctrl_flush),
    .ctrl_abort        (ctrl_abort),
    .idle              (idle),
    .slots_busy        (slots_busy),
    .validating        (u_regs.val_active_reg),
    .ctx0_state        (u_loop.ctx_state_reg[0]),
    .ctx1_state        (u_loop.ctx_state_reg[1]),
    .in_admit_valid    (in_admit_valid),
    .in_admit_slot     (in_admit_slot),
    .in_fill_valid     (in_fill_valid),
    .in_fill_slot      (in_fill_slot),
    .in_rej_valid      (in_rej_valid),
    .in_rej_result     (in_rej_result),
    .lp_done_valid     (lp_done_valid),
    .lp_done_slot      (lp_done_slot),
    .lp_done_converged (lp_done_converged),
    .lp_done_outer     (lp_done_outer),
    .lp_done_inner     (lp_done_inner),
    .dec_done          (dec_done),
    .dec_stop          (dec_stop),
    .dec_stop_prev     (dec_stop_prev),
    .dec_stop_iter     (dec_stop_iter)
);

// Cover points of 8PSK in mixed traffic
//
// The modulation of each frame is followed from the ports. ISI_EST writes
// that complete without PSLVERR give each profile its MODULATION, and the
// descriptor's ISI field gives the frame the value of its profile at
// acceptance. The modulation of an equalizer pass is known when every frame
// in the loop has the same one, and also at a start one or two cycles after the
// previous pass's done, which must belong to the other frame because a frame
// runs a decoder pass between two equalizer passes. The loop makes that start
// two cycles after eq_done at the earliest.
module srg_cover_psk8_mix (
    input wire                          clk,
    input wire                          rst_n,

    input wire                          s_axis_desc_tvalid,
    input wire [                   1:0] desc_isi,
    input wire                          s_axis_sym_tvalid,
    input wire                          s_apb_psel,
    input wire                          s_apb_penable,
    input wire                          s_apb_pwrite,
    input wire [   `SRG_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [                  31:0] s_apb_pwdata,
    input wire                          s_apb_pready,
    input wire                          s_apb_pslverr,

    input wire                          ctrl_abort,
    input wire [        `SRG_SLOTS-1:0] slots_busy,
    input wire                          in_admit_valid,
    input wire [    `SRG_SLOT_ID_W-1:0] in_admit_slot,
    input wire                          in_fill_valid,
    input wire [    `SRG_SLOT_ID_W-1:0] in_fill_slot,
    input wire                          lp_done_valid,
    input wire [    `SRG_SLOT_ID_W-1:0] lp_done_slot,
    input wire                          lp_done_converged,
    input wire [                   3:0] lp_done_outer,
    input wire                          eq_start,
    input wire                          eq_done
);

    localparam SLOTS = `SRG_SLOTS;
    localparam SEQ_W = 8;
    localparam [`SRG_APB_ADDR_W-1:0] EST_ADDR = `SRG_REG_ISI_EST;

    // Decode ISI_EST writes at the APB port
    wire       apb_done;
    wire       est_write;
    wire [1:0] est_profile;

    assign apb_done    = s_apb_psel & s_apb_penable & s_apb_pready;
    assign est_write   = apb_done && s_apb_pwrite && s_apb_paddr[`SRG_APB_ADDR_W-1:4] == EST_ADDR[`SRG_APB_ADDR_W-1:4];
    assign est_profile = s_apb_paddr[3:2];

    // Follow the profiles, the slots and the loop
    reg [      3:0] mod_reg;
    reg [      3:0] mode_nonzero_reg;
    reg [SLOTS-1:0] slot_mod_reg;
    reg [SLOTS-1:0] slot_est_reg;
    reg [      1:0] slot_isi_reg     [0:SLOTS-1];
    reg [SEQ_W-1:0] slot_seq_reg     [0:SLOTS-1];
    reg [SEQ_W-1:0] admit_count_reg;
    reg             admit_mod_reg;
    reg             admitted_reg;
    reg [SLOTS-1:0] in_loop_reg;

    integer slot;

    always @(posedge clk) begin
        if (!rst_n) begin
            mod_reg          <= 4'd0;
            mode_nonzero_reg <= 4'd0;
            slot_mod_reg     <= {SLOTS{1'b0}};
            slot_est_reg     <= {SLOTS{1'b0}};
            admit_count_reg  <= {SEQ_W{1'b0}};
            admit_mod_reg    <= 1'b0;
            admitted_reg     <= 1'b0;
            in_loop_reg      <= {SLOTS{1'b0}};
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                slot_isi_reg[slot] <= 2'd0;
                slot_seq_reg[slot] <= {SEQ_W{1'b0}};
            end
        end else begin
            if (est_write && !s_apb_pslverr) begin
                mod_reg[est_profile]          <= s_apb_pwdata[`SRG_ISI_EST_MOD];
                mode_nonzero_reg[est_profile] <= |s_apb_pwdata[`SRG_ISI_EST_MODE];
            end

            if (in_admit_valid) begin
                slot_mod_reg[in_admit_slot] <= mod_reg[desc_isi];
                slot_est_reg[in_admit_slot] <= mode_nonzero_reg[desc_isi];
                slot_isi_reg[in_admit_slot] <= desc_isi;
                slot_seq_reg[in_admit_slot] <= admit_count_reg;
                admit_count_reg             <= admit_count_reg + 1'b1;
                admit_mod_reg               <= mod_reg[desc_isi];
                admitted_reg                <= 1'b1;
            end

            if (ctrl_abort) begin
                in_loop_reg <= {SLOTS{1'b0}};
            end else begin
                for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                    if (in_fill_valid && in_fill_slot == slot[`SRG_SLOT_ID_W-1:0]) begin
                        in_loop_reg[slot] <= 1'b1;
                    end else if (lp_done_valid && lp_done_slot == slot[`SRG_SLOT_ID_W-1:0]) begin
                        in_loop_reg[slot] <= 1'b0;
                    end
                end
            end
        end
    end

    // Modulations of the frames in the loop
    wire [SLOTS-1:0] loop_psk8;
    wire [SLOTS-1:0] loop_qpsk;
    wire [      1:0] loop_frames;
    wire             loop_mixed;

    assign loop_psk8   = in_loop_reg & slot_mod_reg;
    assign loop_qpsk   = in_loop_reg & ~slot_mod_reg;
    assign loop_frames = {1'b0, in_loop_reg[0]} + {1'b0, in_loop_reg[1]} + {1'b0, in_loop_reg[2]};
    assign loop_mixed  = |loop_psk8 && |loop_qpsk;

    // Follow the modulation of the equalizer pass
    reg pass_busy_reg;
    reg pass_known_reg;
    reg pass_psk8_reg;
    reg [1:0] done_prev_reg;

    wire start_known;
    wire start_psk8;
    wire start_switch;

    assign start_switch = eq_start && |done_prev_reg && pass_known_reg && loop_mixed && loop_frames == 2'd2;
    assign start_known  = start_switch || (in_loop_reg != {SLOTS{1'b0}} && !loop_mixed);
    assign start_psk8   = start_switch ? !pass_psk8_reg : |loop_psk8;

    always @(posedge clk) begin
        if (!rst_n) begin
            pass_busy_reg  <= 1'b0;
            pass_known_reg <= 1'b0;
            pass_psk8_reg  <= 1'b0;
            done_prev_reg  <= 2'd0;
        end else begin
            done_prev_reg <= {done_prev_reg[0], eq_done};
            if (ctrl_abort) begin
                pass_busy_reg  <= 1'b0;
                pass_known_reg <= 1'b0;
            end else if (eq_start) begin
                pass_busy_reg  <= 1'b1;
                pass_known_reg <= start_known;
                pass_psk8_reg  <= start_psk8;
            end else if (eq_done) begin
                pass_busy_reg <= 1'b0;
            end
        end
    end

    wire psk8_pass;

    assign psk8_pass = pass_busy_reg && pass_known_reg && pass_psk8_reg;

    // Note an abort of an 8PSK pass until the next pass starts
    reg abort_psk8_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            abort_psk8_reg <= 1'b0;
        end else if (ctrl_abort && psk8_pass) begin
            abort_psk8_reg <= 1'b1;
        end else if (eq_start) begin
            abort_psk8_reg <= 1'b0;
        end
    end

    // Note a reset that came in an 8PSK pass until the cycle after its end
    //
    // This register is not reset, because it must carry the state before the
    // reset across it. Its value is unknown only until the first reset ends.
    reg rst_prev_reg;
    reg reset_psk8_reg;

    always @(posedge clk) begin
        rst_prev_reg <= rst_n;
        if (!rst_n && rst_prev_reg) begin
            reset_psk8_reg <= psk8_pass;
        end else if (rst_n && rst_prev_reg) begin
            reset_psk8_reg <= 1'b0;
        end
    end

    // Find an older 8PSK frame in the loop when a frame ends
    reg             older_psk8;
    reg [SEQ_W-1:0] age;
    integer         other;

    always @(*) begin
        older_psk8 = 1'b0;
        age        = {SEQ_W{1'b0}};
        for (other = 0; other < SLOTS; other = other + 1) begin
            age = slot_seq_reg[lp_done_slot] - slot_seq_reg[other];
            if (other[`SRG_SLOT_ID_W-1:0] != lp_done_slot && loop_psk8[other] && age != 0 && !age[SEQ_W-1]) begin
                older_psk8 = 1'b1;
            end
        end
    end

    // Find a frame in flight on the profile of an ISI_EST write
    reg profile_in_use;

    always @(*) begin
        profile_in_use = 1'b0;
        for (other = 0; other < SLOTS; other = other + 1) begin
            if (slots_busy[other] && slot_isi_reg[other] == est_profile) begin
                profile_in_use = 1'b1;
            end
        end
    end

    // Mixed admissions and the APB lock
    cov_psk8_mix_admit_to_psk8: cover property (@(posedge clk) disable iff (!rst_n)
        in_admit_valid && admitted_reg && !admit_mod_reg && mod_reg[desc_isi]);
    cov_psk8_mix_admit_to_qpsk: cover property (@(posedge clk) disable iff (!rst_n)
        in_admit_valid && admitted_reg && admit_mod_reg && !mod_reg[desc_isi]);
    cov_psk8_mix_mod_write_refused: cover property (@(posedge clk) disable iff (!rst_n)
        est_write && s_apb_pslverr && profile_in_use &&
        s_apb_pwdata[`SRG_ISI_EST_MOD] != mod_reg[est_profile]);
    cov_psk8_mix_old_mod_kept: cover property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid && slot_mod_reg[lp_done_slot] != mod_reg[slot_isi_reg[lp_done_slot]]);

    // Mode changes at the equalizer
    cov_psk8_mix_switch_to_psk8: cover property (@(posedge clk) disable iff (!rst_n)
        start_switch && !pass_psk8_reg);
    cov_psk8_mix_switch_to_qpsk: cover property (@(posedge clk) disable iff (!rst_n)
        start_switch && pass_psk8_reg);
    cov_psk8_mix_abort_psk8_pass: cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_abort && psk8_pass);
    cov_psk8_mix_qpsk_after_abort: cover property (@(posedge clk) disable iff (!rst_n)
        eq_start && abort_psk8_reg && start_known && !start_psk8);

    // Early stop behind an 8PSK frame, and an abort with both frames in flight
    cov_psk8_mix_early_behind_psk8: cover property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid && lp_done_converged && lp_done_outer == 4'd1 && older_psk8);
    cov_psk8_mix_abort_two_frames: cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_abort && psk8_pass && (slots_busy[0] + slots_busy[1] + slots_busy[2]) >= 2);
    cov_psk8_mix_abort_mixed_loop: cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_abort && psk8_pass && |loop_qpsk);

    // Reset in an 8PSK pass, with an access and a descriptor in the first cycle after it
    cov_psk8_mix_reset_psk8_pass: cover property (@(posedge clk)
        !rst_n && rst_prev_reg && psk8_pass);
    cov_psk8_mix_offer_after_reset: cover property (@(posedge clk)
        rst_n && !rst_prev_reg && reset_psk8_reg && s_apb_psel && s_axis_desc_tvalid);

    // 8PSK frames of the random traffic
    cov_psk8_mix_decoded_preamble: cover property (@(posedge clk) disable iff (!rst_n)
        lp_done_valid && slot_mod_reg[lp_done_slot] && slot_est_reg[lp_done_slot]);
    cov_psk8_mix_three_slots: cover property (@(posedge clk) disable iff (!rst_n)
        &slots_busy && |(slots_busy & slot_mod_reg) && |(slots_busy & ~slot_mod_reg) && s_axis_sym_tvalid);

endmodule

bind srg_top srg_cover_psk8_mix u_cover_psk8_mix (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_desc_tvalid(s_axis_desc_tvalid),
    .desc_isi          (s_axis_desc_tdata[`SRG_DESC_ISI]),
    .s_axis_sym_tvalid (s_axis_sym_tvalid),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .ctrl_abort        (ctrl_abort),
    .slots_busy        (slots_busy),
    .in_admit_valid    (in_admit_valid),
    .in_admit_slot     (in_admit_slot),
    .in_fill_valid     (in_fill_valid),
    .in_fill_slot      (in_fill_slot),
    .lp_done_valid     (lp_done_valid),
    .lp_done_slot      (lp_done_slot),
    .lp_done_converged (lp_done_converged),
    .lp_done_outer     (lp_done_outer),
    .eq_start          (eq_start),
    .eq_done           (eq_done)
);

// Cancellation cover points of the equalizer streams
//
// Streams 0 to 3 are engine 0 forward and backward, then engine 1 forward
// and backward. The engine boundary word is the one above engine 1's forward
// warm-up word, which comes at the start of every pass with two engines.
//
// The steps are taken at the front end outputs, where each tag leaves with
// its cancelled sample. The input sample and the context flag are delayed by
// SRG_CANCEL_LAT to meet them.
module srg_cover_cancel (
    input wire                                          clk,
    input wire                                          rst_n,
    input wire                                          eq_start,
    input wire                                          eq_first_pass,
    input wire                                          eq_busy,
    input wire [ `SRG_EQ_STREAMS*`SRG_EQ_SAMPLE_W-1:0]  stream_sample,
    input wire [`SRG_EQ_STREAMS*`SRG_EQ_CONTEXT_W-1:0]  stream_context,
    input wire [    `SRG_EQ_STREAMS*`SRG_EXTRA_W-1:0]   extra,
    input wire [ `SRG_EQ_STREAMS*`SRG_EQ_SAMPLE_W-1:0]  cancel_sample,
    input wire [    `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0]  cancel_tag
);

    localparam TAG_W        = `SRG_EQ_TAG_W;
    localparam CONTEXT_W    = `SRG_EQ_CONTEXT_W;
    localparam SAMPLE_W     = `SRG_EQ_SAMPLE_W;
    localparam EXTRA_W      = `SRG_EXTRA_W;
    localparam LATENCY      = `SRG_CANCEL_LAT;
    localparam WORD_W       = `SRG_EQ_TAG_WORD_W;
    localparam WINDOW_SHIFT = `SRG_WIN_LOG2 - 4;
    localparam OFFSET_W     = 4;

    // Split the streams
    wire [            3:0] step_valid;
    wire [            3:0] step_window;
    wire [            3:0] step_cancelled;
    wire [   WORD_W-1:0]   step_word   [0:3];
    wire [ OFFSET_W-1:0]   step_offset [0:3];
    wire [            3:0] window_bottom;

    genvar k;

    generate
        for (k = 0; k < 4; k = k + 1) begin : g_stream
            wire [   TAG_W-1:0] tag = cancel_tag[k*TAG_W +: TAG_W];
            wire [SAMPLE_W-1:0] sample_in;
            wire [SAMPLE_W-1:0] sample_out;
            wire                taps_nonzero;
            reg  [SAMPLE_W-1:0] sample_reg  [0:LATENCY-1];
            reg  [ LATENCY-1:0] context_reg;
            integer             stage;

            // Delay the input sample and the context flag
            always @(posedge clk) begin
                sample_reg[0]  <= stream_sample[k*SAMPLE_W +: SAMPLE_W];
                context_reg[0] <= |stream_context[k*CONTEXT_W +: CONTEXT_W];
                for (stage = 1; stage < LATENCY; stage = stage + 1) begin
                    sample_reg[stage]  <= sample_reg[stage-1];
                    context_reg[stage] <= context_reg[stage-1];
                end
            end

            assign sample_in    = sample_reg[LATENCY-1];
            assign sample_out   = cancel_sample[k*SAMPLE_W +: SAMPLE_W];
            assign taps_nonzero = |extra[k*EXTRA_W +: EXTRA_W];

            assign step_valid[k]     = tag[`SRG_EQ_TAG_VALID];
            assign step_window[k]    = tag[`SRG_EQ_TAG_WINDOW];
            assign step_cancelled[k] = context_reg[LATENCY-1] && taps_nonzero && sample_out != sample_in;
            assign step_word[k]      = tag[`SRG_EQ_TAG_WORD_LSB +: WORD_W];
            assign step_offset[k]    = tag[`SRG_EQ_TAG_OFFSET];
            assign window_bottom[k]  = step_word[k][WINDOW_SHIFT-1:0] == {WINDOW_SHIFT{1'b0}} &&
                                       step_word[k][WORD_W-1:WINDOW_SHIFT] != {(WORD_W-WINDOW_SHIFT){1'b0}} &&
                                       step_offset[k] < `SRG_EQ_LOWER;
        end
    endgenerate

    // Track the pass kind and the engine boundary
    reg              first_pass_reg;
    reg              boundary_valid_reg;
    reg [WORD_W-1:0] boundary_word_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            first_pass_reg     <= 1'b1;
            boundary_valid_reg <= 1'b0;
            boundary_word_reg  <= {WORD_W{1'b0}};
        end else if (eq_start && !eq_busy) begin
            first_pass_reg     <= eq_first_pass;
            boundary_valid_reg <= 1'b0;
        end else if (step_valid[2] && !step_window[2]) begin
            boundary_valid_reg <= 1'b1;
            boundary_word_reg  <= step_word[2] + 1'b1;
        end
    end

    // Backward step on the lowest word of window 1 or above, with pairs from below
    wire backward_boundary;

    assign backward_boundary = (step_valid[1] && step_window[1] && window_bottom[1] && step_cancelled[1]) ||
                               (step_valid[3] && step_window[3] && window_bottom[3] && step_cancelled[3]);

    cov_cancel_backward_boundary: cover property (@(posedge clk) disable iff (!rst_n)
        backward_boundary);
    cov_cancel_engine1_warmup: cover property (@(posedge clk) disable iff (!rst_n)
        step_valid[2] && !step_window[2] && step_cancelled[2]);
    cov_cancel_engine_boundary: cover property (@(posedge clk) disable iff (!rst_n)
        step_valid[1] && !step_window[1] && step_cancelled[1] && !first_pass_reg &&
        boundary_valid_reg && step_word[1] == boundary_word_reg);

endmodule

// Cancelled sample at a limit
module srg_cover_cancel_limit (
    input wire clk,
    input wire rst_n,
    input wire sample_limited
);

    cov_cancel_sample_limited: cover property (@(posedge clk) disable iff (!rst_n)
        sample_limited);

endmodule

// Bind where the pass control and the four front ends are both seen
bind srg_eq srg_cover_cancel u_cover_cancel (
    .clk           (clk),
    .rst_n         (rst_n),
    .eq_start      (eq_start),
    .eq_first_pass (eq_first_pass),
    .eq_busy       (eq_busy),
    .stream_sample (stream_sample),
    .stream_context(stream_context),
    .extra         ({g_cancel[3].u_cancel.extra_reg, g_cancel[2].u_cancel.extra_reg,
                     g_cancel[1].u_cancel.extra_reg, g_cancel[0].u_cancel.extra_reg}),
    .cancel_sample (cancel_sample),
    .cancel_tag    (cancel_tag)
);

bind srg_cancel srg_cover_cancel_limit u_cover_limit (
    .clk           (clk),
    .rst_n         (rst_n),
    .sample_limited(sample_limited)
);

// Tap estimation cover points
module srg_cover_est (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      ctrl_abort,

    input wire                      frame_end,
    input wire                      pilot_cut,
    input wire                      pilot_valid,
    input wire                      pilot_first,
    input wire                      pilot_last,
    input wire [               1:0] pilot_periods,
    input wire [               1:0] pilot_mode,

    input wire                      est_valid,
    input wire [`SRG_SLOT_ID_W-1:0] est_slot,
    input wire [               1:0] est_mode,
    input wire                      est_sat,

    input wire                      hold_valid,
    input wire [`SRG_SLOT_ID_W-1:0] hold_slot,
    input wire [    `SRG_SLOTS-1:0] rej_pend,
    input wire                      fill_pend,
    input wire [`SRG_SLOT_ID_W-1:0] fill_slot,
    input wire                      copy_active,
    input wire [`SRG_SLOT_ID_W-1:0] copy_slot
);

    localparam SLOTS = `SRG_SLOTS;

    wire preamble_end;
    wire owed_writes;

    assign preamble_end = pilot_valid & pilot_last;

    // Follow the preamble of the head frame and the mode of the owed estimate
    reg       preamble_done_reg;
    reg       end_after_preamble_reg;
    reg       preamble_end_prev_reg;
    reg [1:0] owed_mode_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            preamble_done_reg      <= 1'b0;
            end_after_preamble_reg <= 1'b0;
            preamble_end_prev_reg  <= 1'b0;
            owed_mode_reg          <= 2'd0;
        end else begin
            end_after_preamble_reg <= frame_end & (preamble_done_reg | preamble_end);
            preamble_end_prev_reg  <= preamble_end;
            if (preamble_end) begin
                owed_mode_reg <= pilot_mode;
            end

            if (frame_end | ctrl_abort) begin
                preamble_done_reg <= 1'b0;
            end else if (preamble_end) begin
                preamble_done_reg <= 1'b1;
            end
        end
    end

    assign owed_writes = (owed_mode_reg == `SRG_EST_MAIN) | (owed_mode_reg == `SRG_EST_ALL);

    // Find a rejection of a lower slot, which goes out ahead of the held one
    reg     lower_rejection;
    integer slot;

    always @(*) begin
        lower_rejection = 1'b0;
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            if (slot < hold_slot && rej_pend[slot]) begin
                lower_rejection = 1'b1;
            end
        end
    end

    // Published modes
    cov_est_published_mode1: cover property (@(posedge clk) disable iff (!rst_n)
        est_valid && est_mode == `SRG_EST_PUBLISH);
    cov_est_published_mode2: cover property (@(posedge clk) disable iff (!rst_n)
        est_valid && est_mode == `SRG_EST_MAIN);
    cov_est_published_mode3: cover property (@(posedge clk) disable iff (!rst_n)
        est_valid && est_mode == `SRG_EST_ALL);
    cov_est_saturated: cover property (@(posedge clk) disable iff (!rst_n)
        est_valid && est_sat);

    // Completed preambles
    cov_pilot_complete_m1: cover property (@(posedge clk) disable iff (!rst_n)
        preamble_end && pilot_periods == 2'd0);
    cov_pilot_complete_m2: cover property (@(posedge clk) disable iff (!rst_n)
        preamble_end && pilot_periods == 2'd1);
    cov_pilot_complete_m4: cover property (@(posedge clk) disable iff (!rst_n)
        preamble_end && pilot_periods == 2'd2);
    cov_pilot_complete_m8: cover property (@(posedge clk) disable iff (!rst_n)
        preamble_end && pilot_periods == 2'd3);

    // Back-to-back and cut preambles
    cov_pilot_back_to_back: cover property (@(posedge clk) disable iff (!rst_n)
        pilot_valid && pilot_first && end_after_preamble_reg);
    cov_pilot_first_after_last: cover property (@(posedge clk) disable iff (!rst_n)
        pilot_valid && pilot_first && preamble_end_prev_reg);
    cov_pilot_cut_short: cover property (@(posedge clk) disable iff (!rst_n)
        pilot_cut && !pilot_last);
    cov_pilot_tlast_on_last: cover property (@(posedge clk) disable iff (!rst_n)
        pilot_cut && pilot_last);

    // Writes that reach no decoded frame
    cov_est_write_rejected: cover property (@(posedge clk) disable iff (!rst_n)
        est_valid && hold_valid && (est_mode == `SRG_EST_MAIN || est_mode == `SRG_EST_ALL) && rej_pend[est_slot]);
    cov_est_write_aborted: cover property (@(posedge clk) disable iff (!rst_n)
        ctrl_abort && hold_valid && owed_writes);

    // Hand-offs delayed by the estimate hold
    cov_est_hold_reject: cover property (@(posedge clk) disable iff (!rst_n)
        hold_valid && rej_pend[hold_slot] && !lower_rejection && !ctrl_abort);
    cov_est_hold_fill: cover property (@(posedge clk) disable iff (!rst_n)
        hold_valid && fill_pend && fill_slot == hold_slot && !(copy_active && copy_slot == fill_slot) && !ctrl_abort);

endmodule

bind srg_top srg_cover_est u_cover_est (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctrl_abort   (ctrl_abort),
    .frame_end    (u_ingress.frame_end),
    .pilot_cut    (u_ingress.sym_pilot & u_ingress.s_axis_sym_tlast),
    .pilot_valid  (pilot_valid),
    .pilot_first  (pilot_first),
    .pilot_last   (pilot_last),
    .pilot_periods(pilot_periods),
    .pilot_mode   (pilot_mode),
    .est_valid    (est_valid),
    .est_slot     (est_slot),
    .est_mode     (est_mode),
    .est_sat      (est_sat),
    .hold_valid   (u_ingress.hold_valid),
    .hold_slot    (u_ingress.hold_slot),
    .rej_pend     (u_ingress.rej_pend_reg),
    .fill_pend    (u_ingress.fill_pend_reg),
    .fill_slot    (u_ingress.fill_slot_reg),
    .copy_active  (u_ingress.copy_active),
    .copy_slot    (u_ingress.copy_slot_reg)
);

// Exchange codes written by one side
//
// A code counts in a cycle when any coder of the side writes it. A tie is a
// coder input that lies halfway between two magnitudes of the side's table,
// which the coder must settle on the lower one. DECODER picks the table and
// the names of the points, 1 for the decoder's lane coders and 0 for the
// equalizer's.

// Points of one code index, declared only where the index exists
`define SRG_COVER_XCODE_INDEX(SIDE, Q) \
    if (Q < `SRG_XCODE_LEVELS) begin : g_index_``Q \
        cov_xcode_``SIDE``_code_p``Q: cover property (@(posedge clk) disable iff (!rst_n) \
            written[Q]); \
        cov_xcode_``SIDE``_code_n``Q: cover property (@(posedge clk) disable iff (!rst_n) \
            written[`SRG_XCODE_LEVELS+Q]); \
    end

// Points of one side
`define SRG_COVER_XCODE_POINTS(SIDE) \
    cov_xcode_``SIDE``_code_zero: cover property (@(posedge clk) disable iff (!rst_n) \
        written[0]); \
    `SRG_COVER_XCODE_INDEX(SIDE, 1) \
    `SRG_COVER_XCODE_INDEX(SIDE, 2) \
    `SRG_COVER_XCODE_INDEX(SIDE, 3) \
    `SRG_COVER_XCODE_INDEX(SIDE, 4) \
    `SRG_COVER_XCODE_INDEX(SIDE, 5) \
    `SRG_COVER_XCODE_INDEX(SIDE, 6) \
    `SRG_COVER_XCODE_INDEX(SIDE, 7) \
    `SRG_COVER_XCODE_INDEX(SIDE, 8) \
    `SRG_COVER_XCODE_INDEX(SIDE, 9) \
    `SRG_COVER_XCODE_INDEX(SIDE, 10) \
    `SRG_COVER_XCODE_INDEX(SIDE, 11) \
    `SRG_COVER_XCODE_INDEX(SIDE, 12) \
    `SRG_COVER_XCODE_INDEX(SIDE, 13) \
    `SRG_COVER_XCODE_INDEX(SIDE, 14) \
    `SRG_COVER_XCODE_INDEX(SIDE, 15) \
    cov_xcode_``SIDE``_tie: cover property (@(posedge clk) disable iff (!rst_n) \
        tie); \
    cov_xcode_``SIDE``_saturated: cover property (@(posedge clk) disable iff (!rst_n) \
        saturated);

module srg_cover_xcode #(
    parameter DECODER = 0,
    parameter CODERS  = 2
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            valid,
    input wire [   CODERS*`SRG_LLR_W-1:0] values,
    input wire [CODERS*`SRG_XCODE_W-1:0]  codes
);

    localparam LLR_W  = `SRG_LLR_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam MAG_W  = `SRG_XCODE_MAG_W;
    localparam STEPS  = `SRG_XCODE_LEVELS;

    localparam [`SRG_XCODE_TABLE_W-1:0] LEVELS = DECODER ? `SRG_LAMBDA_D : `SRG_LAMBDA_E;

    // Collect the codes, ties and saturated inputs of every coder
    reg [2*STEPS-1:0] written;
    reg               tie;
    reg               saturated;
    integer           coder;
    integer           step;

    always @(*) begin
        written   = {(2 * STEPS) {1'b0}};
        tie       = 1'b0;
        saturated = 1'b0;
        for (coder = 0; coder < CODERS; coder = coder + 1) begin : l_coder
            reg signed [LLR_W-1:0] value;
            reg        [LLR_W-1:0] magnitude;

            value     = values[coder*LLR_W+:LLR_W];
            magnitude = value[LLR_W-1] ? -value : value;
            if (valid) begin
                written[codes[coder*CODE_W+:CODE_W]] = 1'b1;
                if (magnitude == `SRG_LLR_MAX) begin
                    saturated = 1'b1;
                end
                for (step = 1; step < STEPS; step = step + 1) begin
                    if ({magnitude, 1'b0} == {2'b00, LEVELS[(step-1)*MAG_W+:MAG_W]} + {2'b00, LEVELS[step*MAG_W+:MAG_W]}) begin
                        tie = 1'b1;
                    end
                end
            end
        end
    end

    generate
        if (DECODER) begin : g_dec
            `SRG_COVER_XCODE_POINTS(dec)
        end else begin : g_eq
            `SRG_COVER_XCODE_POINTS(eq)
        end
    endgenerate

endmodule

`undef SRG_COVER_XCODE_POINTS
`undef SRG_COVER_XCODE_INDEX

// Decoder side: the lane coders, on the cycle of the exchange write
bind srg_ldpc_dp srg_cover_xcode #(
    .DECODER(1),
    .CODERS (LANES)
) u_cover_xcode (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (xd_wr_en),
    .values(w4_ext_data),
    .codes (w4_ext_code)
);

// Equalizer side: the two coders of each srg_llr
//
// The coders work one cycle ahead of m_valid, since their codes are
// registered into ext_reg. Their inputs are therefore qualified by the valid
// bit of the stage before the output, not by m_valid.
bind srg_llr srg_cover_xcode #(
    .DECODER(0),
    .CODERS (2)
) u_cover_xcode (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (psk8 ? step_reg[(DELAY-1)*STEP_W] : step_reg[(DELAY-2)*STEP_W]),
    .values({u_code_q.value, u_code_i.value}),
    .codes ({u_code_q.code, u_code_i.code})
);

// 8PSK cover points
//
// The modulation, header, descriptor, taps and samples of a pass are taken
// at the ports of the equalizer. The window shape follows from N with the
// rules of the algorithm specification, and the estimation mode of a frame
// from the last preamble of its slot since admission.
module srg_cover_psk8 (
    input wire                          clk,
    input wire                          rst_n,

    input wire                          eq_start,
    input wire                          eq_busy,
    input wire                          eq_first_pass,
    input wire [  `SRG_SLOT_ID_W-1:0]   eq_slot,
    input wire                          eq_psk8,
    input wire [     `SRG_DESC_W-1:0]   eq_desc,
    input wire [      `SRG_HDR_W-1:0]   eq_hdr,
    input wire [     `SRG_TAPS_W-1:0]   eq_taps,
    input wire [    `SRG_EXTRA_W-1:0]   eq_extra,
    input wire                          eq_sym_rd_en,
    input wire [`SRG_SLOT_ADDR_W-1:0]   eq_sym_rd_addr,
    input wire [`SRG_SLOT_DATA_W-1:0]   eq_sym_rd_data,

    input wire                          in_admit_valid,
    input wire [  `SRG_SLOT_ID_W-1:0]   in_admit_slot,
    input wire                          pilot_valid,
    input wire                          pilot_last,
    input wire [                 1:0]   pilot_mode,
    input wire [  `SRG_SLOT_ID_W-1:0]   pilot_slot,

    input wire                          dec_start,
    input wire                          dec_busy,
    input wire                          dec_done,
    input wire                          dec_stop,
    input wire [  `SRG_SLOT_ID_W-1:0]   dec_slot
);

    localparam SLOTS    = `SRG_SLOTS;
    localparam NSYM_W   = 16;
    localparam SAMPLES  = `SRG_SLOT_DATA_W / 16;
    localparam RD_LAT   = `SRG_SLOT_RD_LAT;
    localparam ISI_MEM  = `SRG_ISI_MEM;

    wire pass_start;

    assign pass_start = eq_start && !eq_busy;

    // Shape of the frame from N
    wire [NSYM_W-1:0] n_bits;
    wire [NSYM_W-1:0] symbols;
    wire [NSYM_W-1:0] windows;
    wire [NSYM_W-1:0] last_window;
    wire [       3:0] tail;
    wire [NSYM_W-1:0] pads;
    wire [NSYM_W-1:0] last_word;
    wire [NSYM_W-1:0] read_word;

    assign n_bits      = eq_hdr[`SRG_HDR_NB] * eq_hdr[`SRG_HDR_ZDIV] * 32;
    assign symbols     = (n_bits + 2) / 3;
    assign windows     = (symbols + 127) / 128;
    assign last_window = symbols - 128 * (windows - 1);
    assign tail        = symbols[3:0];
    assign pads        = (3 - n_bits % 3) % 3;
    assign last_word   = (symbols - 1) / 16;
    assign read_word   = {{(NSYM_W - `SRG_SLOT_ADDR_W) {1'b0}}, eq_sym_rd_addr};

    // Find taps with I and Q both at an end of the range
    reg     tap_high;
    reg     tap_low;
    integer tap;

    always @(*) begin
        tap_high = 1'b0;
        tap_low  = 1'b0;
        for (tap = 0; tap <= ISI_MEM; tap = tap + 1) begin
            if ($signed(eq_taps[16*tap+:8]) == 127 && $signed(eq_taps[16*tap+8+:8]) == 127) begin
                tap_high = 1'b1;
            end
            if ($signed(eq_taps[16*tap+:8]) <= -127 && $signed(eq_taps[16*tap+8+:8]) <= -127) begin
                tap_low = 1'b1;
            end
        end
    end

    // Hold the pass parameters that the reads need
    reg              pass_psk8_reg;
    reg              scale_max_reg;
    reg [NSYM_W-1:0] last_word_reg;
    reg [       3:0] tail_reg;
    reg [RD_LAT-1:0] read_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            pass_psk8_reg <= 1'b0;
            scale_max_reg <= 1'b0;
            last_word_reg <= {NSYM_W{1'b0}};
            tail_reg      <= 4'd0;
            read_reg      <= {RD_LAT{1'b0}};
        end else begin
            if (pass_start) begin
                pass_psk8_reg <= eq_psk8;
                scale_max_reg <= eq_desc[`SRG_DESC_SCALE] == 8'd255;
                last_word_reg <= last_word;
                tail_reg      <= tail;
            end
            read_reg <= {read_reg[RD_LAT-2:0], eq_sym_rd_en && eq_busy && pass_psk8_reg};
        end
    end

    // Find samples at the rails in the read data
    reg     rail_high;
    reg     rail_low;
    integer sample;

    always @(*) begin
        rail_high = 1'b0;
        rail_low  = 1'b0;
        for (sample = 0; sample < 2 * SAMPLES; sample = sample + 1) begin
            if (eq_sym_rd_data[8*sample+:8] == 8'h7F) begin
                rail_high = 1'b1;
            end
            if (eq_sym_rd_data[8*sample+:8] == 8'h80) begin
                rail_low = 1'b1;
            end
        end
    end

    // Follow the preamble mode, the passes and the decoder turn of each slot
    reg [      1:0] mode_reg   [0:SLOTS-1];
    reg [      3:0] passes_reg [0:SLOTS-1];
    reg [      3:0] outer_reg  [0:SLOTS-1];
    reg [SLOTS-1:0] overtaken_reg;
    reg             running_first_reg;
    reg [`SRG_SLOT_ID_W-1:0] running_slot_reg;
    integer         slot;

    always @(posedge clk) begin
        if (!rst_n) begin
            overtaken_reg     <= {SLOTS{1'b0}};
            running_first_reg <= 1'b0;
            running_slot_reg  <= {`SRG_SLOT_ID_W{1'b0}};
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                mode_reg[slot]   <= 2'd0;
                passes_reg[slot] <= 4'd0;
                outer_reg[slot]  <= 4'd0;
            end
        end else begin
            if (in_admit_valid) begin
                mode_reg[in_admit_slot] <= 2'd0;
            end
            if (pilot_valid && pilot_last) begin
                mode_reg[pilot_slot] <= pilot_mode;
            end
            if (pass_start) begin
                running_first_reg  <= eq_first_pass && eq_psk8;
                running_slot_reg   <= eq_slot;
                outer_reg[eq_slot] <= {1'b0, eq_desc[`SRG_DESC_OUTER]} + 4'd1;
                passes_reg[eq_slot] <= eq_first_pass ? 4'd1 : passes_reg[eq_slot] + 4'd1;
                if (eq_first_pass && eq_psk8 && dec_busy && dec_slot != eq_slot) begin
                    overtaken_reg[dec_slot] <= 1'b1;
                end
            end
            if (dec_start && !dec_busy) begin
                overtaken_reg[dec_slot] <= 1'b0;
            end
        end
    end

    wire turn_lost;

    assign turn_lost = dec_done && !dec_stop && overtaken_reg[dec_slot] && eq_busy && running_first_reg &&
                       running_slot_reg != dec_slot && passes_reg[dec_slot] < outer_reg[dec_slot];

    // Frame shapes
    cov_psk8_one_window: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && windows == 1);
    cov_psk8_two_windows: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && windows == 2);
    cov_psk8_odd_windows: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && windows > 2 && windows[0]);
    cov_psk8_last_window_11_of_two: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && windows == 2 && last_window == 11);
    cov_psk8_last_window_11_of_many: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && windows > 2 && last_window == 11);
    cov_psk8_n16384: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && n_bits == 16384);
    cov_psk8_pad_bits_0: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && pads == 0);
    cov_psk8_pad_bits_1: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && pads == 1);
    cov_psk8_pad_bits_2: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && pads == 2);

    // Reads of the last slot word with 16, 6 and 11 samples
    cov_psk8_last_word_16: cover property (@(posedge clk) disable iff (!rst_n)
        pass_psk8_reg && eq_busy && eq_sym_rd_en && read_word == last_word_reg && tail_reg == 0);
    cov_psk8_last_word_6: cover property (@(posedge clk) disable iff (!rst_n)
        pass_psk8_reg && eq_busy && eq_sym_rd_en && read_word == last_word_reg && tail_reg == 6);
    cov_psk8_last_word_11: cover property (@(posedge clk) disable iff (!rst_n)
        pass_psk8_reg && eq_busy && eq_sym_rd_en && read_word == last_word_reg && tail_reg == 11);

    // Rails at noise scale 255 and taps at the ends of both axes
    cov_psk8_rail_high_scale_255: cover property (@(posedge clk) disable iff (!rst_n)
        read_reg[RD_LAT-1] && scale_max_reg && rail_high);
    cov_psk8_rail_low_scale_255: cover property (@(posedge clk) disable iff (!rst_n)
        read_reg[RD_LAT-1] && scale_max_reg && rail_low);
    cov_psk8_tap_edge_high: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && tap_high);
    cov_psk8_tap_edge_low: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && tap_low);

    // Cancellation on a later pass
    cov_psk8_cancel_extra: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && !eq_first_pass && eq_extra != 0);
    cov_psk8_cancel_tap_l_only: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && !eq_first_pass && eq_extra == 0 && eq_taps[16*ISI_MEM+:16] != 0);

    // Frames decoded after a preamble in each mode
    cov_psk8_preamble_mode1: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && eq_first_pass && mode_reg[eq_slot] == `SRG_EST_PUBLISH);
    cov_psk8_preamble_mode2: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && eq_first_pass && mode_reg[eq_slot] == `SRG_EST_MAIN);
    cov_psk8_preamble_mode3: cover property (@(posedge clk) disable iff (!rst_n)
        pass_start && eq_psk8 && eq_first_pass && mode_reg[eq_slot] == `SRG_EST_ALL);

    // A frame that loses its equalizer turn to a newly filled 8PSK frame
    cov_psk8_turn_lost: cover property (@(posedge clk) disable iff (!rst_n)
        turn_lost);

endmodule

bind srg_top srg_cover_psk8 u_cover_psk8 (
    .clk           (clk),
    .rst_n         (rst_n),
    .eq_start      (eq_start),
    .eq_busy       (eq_busy),
    .eq_first_pass (eq_first_pass),
    .eq_slot       (eq_slot),
    .eq_psk8       (u_eq.eq_psk8),
    .eq_desc       (u_eq.eq_desc),
    .eq_hdr        (u_eq.eq_hdr),
    .eq_taps       (u_eq.eq_taps),
    .eq_extra      (u_eq.eq_extra),
    .eq_sym_rd_en  (u_eq.eq_sym_rd_en),
    .eq_sym_rd_addr(u_eq.eq_sym_rd_addr),
    .eq_sym_rd_data(u_eq.eq_sym_rd_data),
    .in_admit_valid(in_admit_valid),
    .in_admit_slot (in_admit_slot),
    .pilot_valid   (pilot_valid),
    .pilot_last    (pilot_last),
    .pilot_mode    (pilot_mode),
    .pilot_slot    (pilot_slot),
    .dec_start     (dec_start),
    .dec_busy      (dec_busy),
    .dec_done      (dec_done),
    .dec_stop      (dec_stop),
    .dec_slot      (dec_slot)
);
