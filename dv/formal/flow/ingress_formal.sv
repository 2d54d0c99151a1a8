// Ingress proof harness

`include "srg_defs.vh"

module ingress_formal (
    input wire                   clk,

    input wire                   env_sym_valid,
    input wire                   env_sym_last,
    input wire                   env_desc_valid,
    input wire [1:0]             env_code,
    input wire [1:0]             env_isi,
    input wire                   env_release,
    input wire                   ctrl_enable,
    input wire                   ctrl_flush,
    input wire                   ctrl_abort,
    input wire [3:0]             code_valid,
    input wire [3:0]             isi_valid,
    input wire [4*`SRG_EST_CTRL_W-1:0] isi_est_flat,
    input wire [31:0]            pilot_seq_cfg,
    input wire [`SRG_TAPS*16-1:0] est_taps,
    input wire [`SRG_EXTRA_W-1:0] est_extra,
    input wire [`SRG_ENT_W-1:0]  prof_rd_data
);

    localparam SLOTS   = `SRG_SLOTS;
    localparam SLOT_W  = `SRG_SLOT_ID_W;
    localparam FRAME_S = 32;
    localparam FRAME_S8 = 22;

    // One reset cycle at the start
    reg  started = 1'b0;
    wire rst_n;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    assign rst_n = started;

    // Smallest code in every profile: 32 samples in QPSK, 22 in 8PSK, one entry
    localparam [31:0] HDR = {9'd1, 5'd16, 2'd0, 5'd1, 7'd2, 4'd1};

    wire [4*`SRG_HDR_W-1:0]  code_hdr_flat;
    wire [4*`SRG_TAPS_W-1:0] isi_taps_flat;
    wire [4*`SRG_EXTRA_W-1:0] isi_extra_flat;

    assign code_hdr_flat = {HDR, HDR, HDR, HDR};
    assign isi_taps_flat = {4 * `SRG_TAPS_W{1'b0}};
    assign isi_extra_flat = {4 * `SRG_EXTRA_W{1'b0}};

    // Sources that hold a word until it is taken
    reg                      sym_tvalid;
    reg                      sym_tlast;
    reg                      desc_tvalid;
    reg  [1:0]               desc_code;
    reg  [1:0]               desc_isi;
    wire                     sym_tready;
    wire                     desc_tready;

    always @(posedge clk) begin
        if (!rst_n) begin
            sym_tvalid  <= 1'b0;
            desc_tvalid <= 1'b0;
        end else begin
            if (!sym_tvalid || sym_tready) begin
                sym_tvalid <= env_sym_valid;
                sym_tlast  <= env_sym_last;
            end
            if (!desc_tvalid || desc_tready) begin
                desc_tvalid <= env_desc_valid;
                desc_code   <= env_code;
                desc_isi    <= env_isi;
            end
        end
    end

    // Slot releases from egress, in admission order, of slots egress owns
    localparam [1:0] OWN_NONE    = 2'd0;
    localparam [1:0] OWN_INGRESS = 2'd1;
    localparam [1:0] OWN_OTHER   = 2'd2;

    reg  [1:0]               slot_owner[0:3];
    reg  [SLOT_W-1:0]        admit_ptr;
    reg  [SLOT_W-1:0]        release_ptr;
    wire                     eg_release_valid;

    assign eg_release_valid = env_release & (slot_owner[release_ptr] == OWN_OTHER);

    // Unit
    wire                          prof_rd_en;
    wire [1:0]                    prof_rd_sel;
    wire [`SRG_ENT_ADDR_W-1:0]    prof_rd_addr;
    wire                          copy_busy;
    wire [1:0]                    copy_code_sel;
    wire                          idle;
    wire [SLOTS-1:0]              slots_busy;
    wire                          ev_admit;
    wire [SLOTS*`SRG_DESC_W-1:0]  slot_desc_flat;
    wire [SLOTS*`SRG_HDR_W-1:0]   slot_hdr_flat;
    wire [SLOTS*`SRG_TAPS_W-1:0]  slot_taps_flat;
    wire [SLOTS*`SRG_EXTRA_W-1:0] slot_extra_flat;
    wire                          in_admit_valid;
    wire [SLOT_W-1:0]             in_admit_slot;
    wire                          in_fill_valid;
    wire [SLOT_W-1:0]             in_fill_slot;
    wire                          in_rej_valid;
    wire [SLOT_W-1:0]             in_rej_slot;
    wire [`SRG_RES_W-1:0]         in_rej_result;
    wire [`SRG_SLOT_DATA_W-1:0]   eq_sym_rd_data;
    wire [`SRG_SLOT_DATA_W-1:0]   eg_slot_rd_data;
    wire [`SRG_ENT_W-1:0]         snap_rd_data;
    wire [`SRG_DESC_W-1:0]        desc_tdata;
    wire                          pilot_valid;
    wire                          pilot_first;
    wire                          pilot_last;
    wire [15:0]                   pilot_data;
    wire [31:0]                   pilot_seq;
    wire [1:0]                    pilot_periods;
    wire [1:0]                    pilot_mode;
    wire [SLOT_W-1:0]             pilot_slot;
    wire [15:0]                   pilot_tag;

    // Estimator stand-in with the timing of srg_pilot
    wire [1:0]        est_pipe_valid;
    wire [SLOT_W-1:0] est_pipe_slot[0:1];
    wire [1:0]        est_pipe_mode[0:1];
    wire              est_valid;

    srg_pilot_standin #(
        .SLOT_W(SLOT_W)
    ) u_estimator (
        .clk        (clk),
        .rst_n      (rst_n),
        .abort      (ctrl_abort),
        .pilot_valid(pilot_valid),
        .pilot_last (pilot_last),
        .pilot_slot (pilot_slot),
        .pilot_mode (pilot_mode),
        .pipe_valid (est_pipe_valid),
        .pipe_slot0 (est_pipe_slot[0]),
        .pipe_slot1 (est_pipe_slot[1]),
        .pipe_mode0 (est_pipe_mode[0]),
        .pipe_mode1 (est_pipe_mode[1]),
        .est_valid  (est_valid)
    );

    assign desc_tdata = {42'd0, desc_isi, 2'd0, desc_code, 16'd0};

    srg_ingress u_ingress (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_axis_sym_tvalid (sym_tvalid),
        .s_axis_sym_tready (sym_tready),
        .s_axis_sym_tdata  (16'd0),
        .s_axis_sym_tlast  (sym_tlast),
        .s_axis_desc_tvalid(desc_tvalid),
        .s_axis_desc_tready(desc_tready),
        .s_axis_desc_tdata (desc_tdata),
        .ctrl_enable       (ctrl_enable),
        .ctrl_flush        (ctrl_flush),
        .ctrl_abort        (ctrl_abort),
        .code_valid        (code_valid),
        .isi_valid         (isi_valid),
        .code_hdr_flat     (code_hdr_flat),
        .isi_taps_flat     (isi_taps_flat),
        .isi_extra_flat    (isi_extra_flat),
        .isi_est_flat      (isi_est_flat),
        .pilot_seq_cfg     (pilot_seq_cfg),
        .prof_rd_en        (prof_rd_en),
        .prof_rd_sel       (prof_rd_sel),
        .prof_rd_addr      (prof_rd_addr),
        .prof_rd_data      (prof_rd_data),
        .copy_busy         (copy_busy),
        .copy_code_sel     (copy_code_sel),
        .idle              (idle),
        .slots_busy        (slots_busy),
        .ev_admit          (ev_admit),
        .slot_desc_flat    (slot_desc_flat),
        .slot_hdr_flat     (slot_hdr_flat),
        .slot_taps_flat    (slot_taps_flat),
        .slot_extra_flat   (slot_extra_flat),
        .in_admit_valid    (in_admit_valid),
        .in_admit_slot     (in_admit_slot),
        .in_fill_valid     (in_fill_valid),
        .in_fill_slot      (in_fill_slot),
        .in_rej_valid      (in_rej_valid),
        .in_rej_slot       (in_rej_slot),
        .in_rej_result     (in_rej_result),
        .eg_release_valid  (eg_release_valid),
        .eg_release_slot   (release_ptr),
        .pilot_valid       (pilot_valid),
        .pilot_first       (pilot_first),
        .pilot_last        (pilot_last),
        .pilot_data        (pilot_data),
        .pilot_seq         (pilot_seq),
        .pilot_periods     (pilot_periods),
        .pilot_mode        (pilot_mode),
        .pilot_slot        (pilot_slot),
        .pilot_tag         (pilot_tag),
        .est_valid         (est_valid),
        .est_slot          (est_pipe_slot[1]),
        .est_mode          (est_pipe_mode[1]),
        .est_taps          (est_taps),
        .est_extra         (est_extra),
        .eq_slot           (2'd0),
        .eq_sym_rd_en      (1'b0),
        .eq_sym_rd_addr    ({`SRG_SLOT_ADDR_W{1'b0}}),
        .eq_sym_rd_data    (eq_sym_rd_data),
        .eg_wr_slot        (2'd0),
        .eg_rd_slot        (2'd0),
        .eg_slot_wr_en     (1'b0),
        .eg_slot_wr_addr   ({`SRG_SLOT_ADDR_W{1'b0}}),
        .eg_slot_wr_data   ({`SRG_SLOT_DATA_W{1'b0}}),
        .eg_slot_rd_en     (1'b0),
        .eg_slot_rd_addr   ({`SRG_SLOT_ADDR_W{1'b0}}),
        .eg_slot_rd_data   (eg_slot_rd_data),
        .dec_slot          (2'd0),
        .snap_rd_en        (1'b0),
        .snap_rd_addr      ({`SRG_ENT_ADDR_W{1'b0}}),
        .snap_rd_data      (snap_rd_data)
    );

    // Reference pairing of descriptors and sample frames
    //
    // Each accepted descriptor owes one sample frame, in order. The result
    // that each frame must hand off is set when it becomes known.
    localparam [2:0] EXP_NONE = 3'd7;
    localparam [2:0] EXP_FILL = 3'd0;

    reg  [SLOT_W-1:0]        owed_slot[0:3];
    reg  [3:0]               owed_bad;
    reg  [1:0]               owed_mode[0:3];
    reg  [1:0]               owed_periods[0:3];
    reg  [3:0]               owed_psk8;
    reg  [7:0]               pilot_count;
    reg                      pilot_done;
    reg                      hold;
    reg  [SLOT_W-1:0]        hold_slot;
    reg  [1:0]               owed_rd;
    reg  [2:0]               owed_count;
    reg  [4:0]               drop_count;
    reg  [5:0]               sample_count;
    reg                      owed_long;
    reg  [2:0]               wanted   [0:3];
    integer                  i;

    wire                     desc_fire;
    wire                     sym_fire;
    wire                     desc_bad;
    wire [SLOT_W-1:0]        head_slot;
    wire                     head_store;
    wire [1:0]               owed_tail;
    wire [`SRG_EST_CTRL_W-1:0] desc_est;
    wire                     head_pilot;
    wire [7:0]               pilot_end;
    wire [5:0]               frame_last;

    assign desc_est   = isi_est_flat[desc_isi*`SRG_EST_CTRL_W+:`SRG_EST_CTRL_W];
    assign head_pilot = head_store & (owed_mode[owed_rd] != 2'd0) & ~pilot_done;
    assign pilot_end  = 8'd7 + (8'd16 << owed_periods[owed_rd]);
    assign frame_last = owed_psk8[owed_rd] ? 6'(FRAME_S8 - 1) : 6'(FRAME_S - 1);

    assign owed_tail  = owed_rd + owed_count[1:0];

    assign desc_fire  = desc_tvalid & desc_tready;
    assign sym_fire   = sym_tvalid & sym_tready;
    assign desc_bad   = ~code_valid[desc_code] | ~isi_valid[desc_isi];
    assign head_slot  = owed_slot[owed_rd];
    assign head_store = (drop_count == 0) & (owed_count != 0) & ~owed_bad[owed_rd] & ~owed_long;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < 4; i = i + 1) begin
                slot_owner[i] <= OWN_NONE;
                wanted[i]     <= EXP_NONE;
            end
            admit_ptr    <= {SLOT_W{1'b0}};
            release_ptr  <= {SLOT_W{1'b0}};
            owed_rd      <= 2'd0;
            owed_count   <= 3'd0;
            drop_count   <= 5'd0;
            sample_count <= 6'd0;
            owed_long    <= 1'b0;
            pilot_count  <= 8'd0;
            pilot_done   <= 1'b0;
            hold         <= 1'b0;
        end else begin
            // Estimate owed from the last pilot sample until it is published
            if (est_valid) begin
                hold <= 1'b0;
            end
            if (sym_fire && head_pilot && pilot_count == pilot_end) begin
                hold      <= 1'b1;
                hold_slot <= head_slot;
            end

            // Hand-offs end the ingress ownership
            if (in_fill_valid) begin
                slot_owner[in_fill_slot] <= OWN_OTHER;
                wanted[in_fill_slot]     <= EXP_NONE;
            end
            if (in_rej_valid) begin
                slot_owner[in_rej_slot] <= OWN_OTHER;
                wanted[in_rej_slot]     <= EXP_NONE;
            end
            if (eg_release_valid) begin
                slot_owner[release_ptr] <= OWN_NONE;
                release_ptr             <= (release_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : release_ptr + 1'b1;
            end

            // Samples of the oldest owed frame
            if (sym_fire) begin
                if (drop_count != 0) begin
                    if (sym_tlast) begin
                        drop_count <= drop_count - 1'b1;
                    end
                end else if (owed_bad[owed_rd] || owed_long) begin
                    if (sym_tlast) begin
                        owed_rd    <= owed_rd + 1'b1;
                        owed_count <= owed_count - 1'b1;
                        owed_long  <= 1'b0;
                        pilot_done <= 1'b0;
                    end
                end else if (head_pilot) begin
                    pilot_count <= pilot_count + 1'b1;
                    if (sym_tlast) begin
                        owed_rd           <= owed_rd + 1'b1;
                        owed_count        <= owed_count - 1'b1;
                        pilot_count       <= 8'd0;
                        wanted[head_slot] <= `SRG_RES_SHORT;
                    end else if (pilot_count == pilot_end) begin
                        pilot_count <= 8'd0;
                        pilot_done  <= 1'b1;
                    end
                end else begin
                    sample_count <= sample_count + 1'b1;
                    if (sym_tlast) begin
                        owed_rd           <= owed_rd + 1'b1;
                        owed_count        <= owed_count - 1'b1;
                        sample_count      <= 6'd0;
                        pilot_done        <= 1'b0;
                        wanted[head_slot] <= (sample_count == frame_last) ? EXP_FILL : `SRG_RES_SHORT;
                    end else if (sample_count == frame_last) begin
                        owed_long         <= 1'b1;
                        sample_count      <= 6'd0;
                        wanted[head_slot] <= `SRG_RES_LONG;
                    end
                end
            end

            // Accepted descriptors
            if (desc_fire) begin
                slot_owner[admit_ptr]          <= OWN_INGRESS;
                admit_ptr                      <= (admit_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : admit_ptr + 1'b1;
                owed_slot[owed_tail]            <= admit_ptr;
                owed_bad[owed_tail]             <= desc_bad;
                owed_mode[owed_tail]            <= desc_est[1:0];
                owed_periods[owed_tail]         <= desc_est[3:2];
                owed_psk8[owed_tail]            <= desc_est[`SRG_EST_MOD];
                owed_count                     <= owed_count + 1'b1 - (sym_fire && sym_tlast && drop_count == 0 && owed_count != 0);
                if (desc_bad) begin
                    wanted[admit_ptr] <= ~code_valid[desc_code] ? `SRG_RES_BAD_CODE : `SRG_RES_BAD_ISI;
                end
            end

            // Abort: the owed frames are dropped, the slots go to egress
            if (ctrl_abort) begin
                drop_count   <= drop_count + owed_count;
                owed_count   <= 3'd0;
                owed_long    <= 1'b0;
                sample_count <= 6'd0;
                pilot_count  <= 8'd0;
                pilot_done   <= 1'b0;
                hold         <= 1'b0;
                for (i = 0; i < 4; i = i + 1) begin
                    wanted[i] <= EXP_NONE;
                    if (slot_owner[i] == OWN_INGRESS) begin
                        slot_owner[i] <= OWN_OTHER;
                    end
                end
            end
        end
    end

    // Hand-offs match the reference and come from the owner
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!in_admit_valid || (desc_fire && in_admit_slot == admit_ptr && slot_owner[admit_ptr] == OWN_NONE));
            assert (!desc_fire || in_admit_valid);
            assert (!in_fill_valid || (slot_owner[in_fill_slot] == OWN_INGRESS && wanted[in_fill_slot] == EXP_FILL));
            assert (!in_rej_valid || (slot_owner[in_rej_slot] == OWN_INGRESS && wanted[in_rej_slot] == in_rej_result));
            assert (!(in_fill_valid && in_rej_valid && in_fill_slot == in_rej_slot));
            assert (slots_busy == {slot_owner[2] != OWN_NONE, slot_owner[1] != OWN_NONE, slot_owner[0] != OWN_NONE});
            assert (!ctrl_abort || (!sym_tready && !desc_tready && !in_fill_valid && !in_rej_valid));
            assert (idle == (slots_busy == 3'd0 && owed_count == 0 && drop_count == 0));
        end
    end

    // Pilot samples, the hold and the estimate write match the reference
    wire sample_pilot;
    wire sample_data;

    assign sample_pilot = sym_fire & head_pilot;
    assign sample_data  = sym_fire & head_store & ~head_pilot;

    always @(posedge clk) begin
        if (rst_n) begin
            assert (pilot_valid == sample_pilot);
            assert (pilot_first == (sample_pilot && pilot_count == 8'd0));
            assert (pilot_last == (sample_pilot && pilot_count == pilot_end));
            assert (!pilot_valid || (pilot_slot == head_slot && pilot_mode == owed_mode[owed_rd]
                                     && pilot_periods == owed_periods[owed_rd]));
            assert (u_ingress.sym_store == sample_data);
            assert (!(in_fill_valid && hold && in_fill_slot == hold_slot));
            assert (!(in_rej_valid && hold && in_rej_slot == hold_slot));
            assert (!est_valid || (hold && est_pipe_slot[1] == hold_slot && slot_owner[hold_slot] == OWN_INGRESS));
            assert (!u_ingress.est_taps_wr || (est_valid && est_pipe_mode[1][1]));
            assert (!u_ingress.est_extra_wr || (est_valid && est_pipe_mode[1] == 2'd3));
        end
    end

`ifdef INGRESS_INVARIANTS
    // Invariants that tie the reference to the state of the unit, so that
    // induction closes at a small depth
    localparam [10:0] WORDS = HDR[`SRG_HDR_NB] * HDR[`SRG_HDR_ZDIV];
    localparam [15:0] COUNT = (32 * WORDS + 2) / 3;
    localparam [9:0]  LAST_NONE = 10'h3ff;
    localparam [9:0]  LAST_PSK8 = 10'(COUNT - 1);

    `include "flow_wrap3.svh"

    wire [1:0]        queue_count;
    wire [1:0]        queue_rd;
    wire [1:0]        queue_pos   [0:2];
    wire [SLOT_W-1:0] queue_entry [0:2];
    wire [1:0]        owed_pos    [0:2];
    wire [3:0]        good;
    wire              head_data;
    wire [9:0]        head_index;
    wire [SLOT_W-1:0] count_slot  [0:2];
    wire [`SRG_HDR_W-1:0] count_hdr;
    wire [`SRG_EST_CTRL_W-1:0] snap_est [0:2];
    wire [9:0]        last_index  [0:2];

    assign queue_count = u_ingress.queue_count_reg;
    assign queue_rd    = u_ingress.queue_rd_reg;
    assign head_data   = head_store & ~head_pilot;
    assign head_index  = {u_ingress.head_word_reg, u_ingress.head_lane_reg};
    assign count_hdr   = slot_hdr_flat[(count_slot[0][1] ? 2 : count_slot[0][0]) * `SRG_HDR_W+:`SRG_HDR_W];

    genvar k;
    generate
        for (k = 0; k < 3; k = k + 1) begin : g_inv
            assign queue_pos[k]   = wrap3({2'b00, queue_rd} + k);
            assign queue_entry[k] = u_ingress.queue_slot_reg[queue_pos[k]];
            assign owed_pos[k]    = owed_rd + k;
            assign count_slot[k]  = u_ingress.psk8_pipe_slot_reg[k];
            assign snap_est[k]    = u_ingress.snap_est_reg[k];
            assign last_index[k]  = u_ingress.psk8_last_reg[k];
        end
        for (k = 0; k < 4; k = k + 1) begin : g_good
            assign good[k] = (owed_count > 3'd0 && owed_slot[owed_rd] == k && !owed_bad[owed_rd] && !owed_long)
                             || (owed_count > 3'd1 && owed_slot[owed_pos[1]] == k && !owed_bad[owed_pos[1]])
                             || (owed_count > 3'd2 && owed_slot[owed_pos[2]] == k && !owed_bad[owed_pos[2]]);
        end
    endgenerate

    integer j;

    always @(posedge clk) begin
        if (rst_n) begin
            // Slots, queue and drop count
            assert (admit_ptr <= 2'd2 && release_ptr <= 2'd2 && u_ingress.alloc_reg == admit_ptr);
            assert (slot_owner[3] == OWN_NONE && wanted[3] == EXP_NONE);
            assert (owed_count == {1'b0, queue_count} && drop_count == {1'b0, u_ingress.drop_count_reg});
            assert ({1'b0, u_ingress.drop_count_reg} + queue_count <= 5'd15);
            assert (queue_count <= 2'd3 && queue_rd <= 2'd2 && u_ingress.queue_wr_reg == wrap3({2'b00, queue_rd} + queue_count));
            for (j = 0; j < 3; j = j + 1) begin
                if (j < queue_count) begin
                    assert (queue_entry[j] == owed_slot[owed_pos[j]] && u_ingress.queue_drop_reg[queue_pos[j]] == owed_bad[owed_pos[j]]);
                    assert (owed_slot[owed_pos[j]] == wrap3({2'b00, admit_ptr} + 4'd3 - queue_count + j));
                end
            end
            assert (owed_long == u_ingress.head_long_reg);
            assert (!owed_long || (owed_count != 0 && !owed_bad[owed_rd]));

            // Owners, results owed and pending hand-offs
            for (j = 0; j < 3; j = j + 1) begin
                assert (slot_owner[j] == OWN_NONE || slot_hdr_flat[j*`SRG_HDR_W+:`SRG_HDR_W] == HDR);
                assert (!good[j] || (slot_owner[j] == OWN_INGRESS && !u_ingress.rej_pend_reg[j] && wanted[j] == EXP_NONE
                                     && u_ingress.snap_psk8_reg[j] == snap_est[j][`SRG_EST_MOD]));
                assert (!u_ingress.rej_pend_reg[j] || (slot_owner[j] == OWN_INGRESS && wanted[j] == u_ingress.rej_res_reg[j]
                                                       && wanted[j] != EXP_NONE && wanted[j] != EXP_FILL));
                assert (slot_owner[j] != OWN_INGRESS || good[j] || u_ingress.rej_pend_reg[j]
                        || (u_ingress.fill_pend_reg && u_ingress.fill_slot_reg == j));
                assert (wanted[j] == EXP_NONE || u_ingress.rej_pend_reg[j] || (u_ingress.fill_pend_reg && u_ingress.fill_slot_reg == j));
            end
            assert (!u_ingress.fill_pend_reg || (u_ingress.fill_slot_reg <= 2'd2 && slot_owner[u_ingress.fill_slot_reg] == OWN_INGRESS
                                                 && wanted[u_ingress.fill_slot_reg] == EXP_FILL && !good[u_ingress.fill_slot_reg]
                                                 && !u_ingress.rej_pend_reg[u_ingress.fill_slot_reg]));
            for (j = 0; j < 3; j = j + 1) begin
                if (j < owed_count) begin
                    assert (owed_bad[owed_pos[j]] || (snap_est[owed_slot[owed_pos[j]]] == {owed_psk8[owed_pos[j]], owed_periods[owed_pos[j]],
                                                                                         owed_mode[owed_pos[j]]}));
                end
            end

            // Profile copy of the newest slot, over before its frame can end
            assert (!u_ingress.copy_run_reg || (u_ingress.copy_addr_reg == 0 && u_ingress.copy_last_reg == 0
                                                && !u_ingress.copy_pipe_valid_reg[0]));
            assert (!copy_busy || u_ingress.copy_slot_reg == wrap3({2'b00, admit_ptr} + 4'd2));
            assert (!(copy_busy && head_data && head_slot == u_ingress.copy_slot_reg)
                    || sample_count <= {5'd0, !u_ingress.copy_run_reg});
            assert (!(u_ingress.fill_pend_reg && copy_busy && u_ingress.copy_slot_reg == u_ingress.fill_slot_reg));

            // Head frame position
            assert (head_index == {4'd0, sample_count});
            assert (head_data || sample_count == 6'd0);
            assert (sample_count <= frame_last);

            // Preamble and the estimate owed
            assert (pilot_count == u_ingress.u_preamble.count_reg && pilot_done == u_ingress.u_preamble.done_reg);
            assert (pilot_count == 8'd0 || (head_pilot && pilot_count <= pilot_end));
            assert (!pilot_done || (drop_count == 0 && owed_count != 0 && !owed_bad[owed_rd] && owed_mode[owed_rd] != 2'd0));
            assert (hold == u_ingress.u_preamble.hold_reg && (!hold || hold_slot == u_ingress.u_preamble.hold_slot_reg));
            assert (hold == (est_pipe_valid != 2'b00) && est_pipe_valid != 2'b11);
            assert (!est_pipe_valid[0] || (hold_slot == est_pipe_slot[0] && pilot_count == 8'd0));
            assert (!est_pipe_valid[1] || (hold_slot == est_pipe_slot[1] && pilot_count <= 8'd1));
            assert (!hold || (hold_slot <= 2'd2 && slot_owner[hold_slot] == OWN_INGRESS));
            assert (!hold || (head_data && head_slot == hold_slot && pilot_done && sample_count <= {5'd0, est_pipe_valid[1]})
                    || u_ingress.rej_pend_reg[hold_slot]);

            // 8PSK symbol count of the head frame
            assert (!u_ingress.psk8_pipe_valid_reg[0] || count_hdr == HDR);
            assert (!u_ingress.psk8_pipe_valid_reg[1] || u_ingress.psk8_words_reg == WORDS);
            assert (!u_ingress.psk8_pipe_valid_reg[2] || u_ingress.psk8_count_reg == COUNT);
            for (j = 0; j < 3; j = j + 1) begin
                assert (last_index[j] == LAST_NONE || last_index[j] == LAST_PSK8);
                assert (!u_ingress.psk8_pipe_valid_reg[j] || count_slot[j] <= 2'd2);
                assert (!(good[j] && u_ingress.snap_psk8_reg[j]) || last_index[j] == LAST_PSK8
                        || (u_ingress.psk8_pipe_valid_reg[0] && count_slot[0] == j)
                        || (u_ingress.psk8_pipe_valid_reg[1] && count_slot[1] == j)
                        || (u_ingress.psk8_pipe_valid_reg[2] && count_slot[2] == j));
            end
            assert (!(head_data && owed_psk8[owed_rd]) || last_index[head_slot] == LAST_PSK8
                    || (u_ingress.psk8_pipe_valid_reg[0] && count_slot[0] == head_slot && sample_count == 6'd0)
                    || (u_ingress.psk8_pipe_valid_reg[1] && count_slot[1] == head_slot && sample_count <= 6'd1)
                    || (u_ingress.psk8_pipe_valid_reg[2] && count_slot[2] == head_slot && sample_count <= 6'd2));
        end
    end
`endif

    // Reachable hand-offs
    reg aborted;

    always @(posedge clk) begin
        if (!rst_n) begin
            aborted <= 1'b0;
        end else if (ctrl_abort && owed_count != 0) begin
            aborted <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            cover (in_fill_valid);
            cover (in_fill_valid && aborted);
            cover (in_rej_valid && in_rej_result == `SRG_RES_BAD_ISI);
            cover (in_rej_valid && in_rej_result == `SRG_RES_SHORT);
            cover (in_rej_valid && in_rej_result == `SRG_RES_LONG);
        end
    end

endmodule
