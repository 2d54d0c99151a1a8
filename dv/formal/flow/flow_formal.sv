// Frame flow proof harness

`include "srg_defs.vh"

// The progress task takes the properties that the joint task proves as
// assumptions, which holds because its environment only narrows that one.
`ifdef FLOW_PROGRESS
`define FLOW_CHECK assume
`else
`define FLOW_CHECK assert
`endif

module flow_formal (
    input wire                      clk,

    input wire                      env_reset,
    input wire                      env_sym_valid,
    input wire                      env_sym_last,
    input wire                      env_desc_valid,
    input wire [1:0]                env_code,
    input wire [1:0]                env_isi,
    input wire [2:0]                env_outer,
    input wire [1:0]                env_inner,
    input wire                      env_bits_ready,
    input wire                      env_stat_ready,
    input wire                      ctrl_enable,
    input wire                      ctrl_flush,
    input wire                      ctrl_abort,
    input wire [3:0]                code_valid,
    input wire [3:0]                isi_valid,
    input wire [4*`SRG_EST_CTRL_W-1:0] isi_est_flat,
    input wire [`SRG_TAPS*16-1:0]   est_taps,
    input wire [`SRG_EXTRA_W-1:0]   est_extra,
    input wire                      env_eq_done,
    input wire                      env_eq_idle,
    input wire                      env_eq_read,
    input wire                      env_dec_done,
    input wire                      env_dec_idle,
    input wire                      env_dec_read,
    input wire                      env_dec_stop,
    input wire                      env_dec_stop_prev,
    input wire [2:0]                env_dec_stop_iter,
    input wire [`SRG_UNSAT_W-1:0]   dec_unsat,
    input wire [`SRG_ENT_W-1:0]     prof_rd_data,
    input wire [`SRG_LANES-1:0]     eg_dm_rd_data
);

    localparam SLOTS  = `SRG_SLOTS;
    localparam SLOT_W = `SRG_SLOT_ID_W;

    // Longest pass of the stand-in equalizer and decoder, in cycles
    localparam PASS_MAX = 2;
    localparam PASS_W   = 2;

    // Reset in the first cycle, and at any later cycle unless a task rules it out
    reg  started = 1'b0;
    wire rst_n;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    assign rst_n = started & ~env_reset;

    // Give every profile the smallest code, N = 64 or 32 samples
    localparam [31:0] HDR = {9'd1, 5'd16, 2'd0, 5'd1, 7'd2, 4'd1};
    localparam FRAME_S = 32;

    wire [4*`SRG_HDR_W-1:0]  code_hdr_flat;
    wire [4*`SRG_TAPS_W-1:0] isi_taps_flat;
    wire [4*`SRG_EXTRA_W-1:0] isi_extra_flat;

    assign code_hdr_flat = {HDR, HDR, HDR, HDR};
    assign isi_taps_flat = {4 * `SRG_TAPS_W{1'b0}};
    assign isi_extra_flat = {4 * `SRG_EXTRA_W{1'b0}};

    // Every ISI profile selects QPSK, whose frames the harness counts. The
    // ingress task proves the 8PSK frame lengths.
    always @(*) begin
        assume (isi_est_flat[0 * `SRG_EST_CTRL_W + `SRG_EST_MOD] == `SRG_MOD_QPSK);
        assume (isi_est_flat[1 * `SRG_EST_CTRL_W + `SRG_EST_MOD] == `SRG_MOD_QPSK);
        assume (isi_est_flat[2 * `SRG_EST_CTRL_W + `SRG_EST_MOD] == `SRG_MOD_QPSK);
        assume (isi_est_flat[3 * `SRG_EST_CTRL_W + `SRG_EST_MOD] == `SRG_MOD_QPSK);
    end

    // Number the descriptors in order, so the tag names the admission
    //
    // Ingress and egress carry the tag as opaque data, so a tag that counts
    // admissions modulo four shows every reorder, loss or repeat among the
    // three frames that can be in flight.
    reg  [1:0]             admit_count;
    reg  [1:0]             sent_count;
    reg  [2:0]             flight;

    // Sources that hold a word until it is taken
    reg                    sym_tvalid;
    reg                    sym_tlast;
    reg                    desc_tvalid;
    reg  [1:0]             desc_code;
    reg  [1:0]             desc_isi;
    reg  [2:0]             desc_outer;
    reg  [1:0]             desc_inner;
    wire [`SRG_DESC_W-1:0] desc_tdata;
    wire                   sym_tready;
    wire                   desc_tready;

    assign desc_tdata = {26'd0, desc_inner, 1'b0, desc_outer, 10'd0, desc_isi, 2'd0, desc_code, 14'd0, admit_count};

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
                desc_outer  <= env_outer;
                desc_inner  <= env_inner;
            end
        end
    end

    // Equalizer and decoder stand-ins
    //
    // A pass ends after 1 to PASS_MAX cycles. After an abort the unit stays
    // busy up to PASS_MAX cycles more, as a real unit does while it drains.
    wire              eq_start;
    wire [SLOT_W-1:0] eq_slot;
    wire              eq_ctx;
    wire              eq_first_pass;
    wire              eq_abort;
    wire              eq_done;
    wire              eq_busy;
    wire              eq_sym_rd_en;
    reg               eq_run;
    reg               eq_tail;
    reg  [PASS_W-1:0] eq_age;
    wire              dec_start;
    wire [SLOT_W-1:0] dec_slot;
    wire              dec_ctx;
    wire              dec_first_pass;
    wire              dec_final_pass;
    wire [2:0]        dec_iters;
    wire              dec_abort;
    wire              dec_done;
    wire              dec_busy;
    wire              dec_stop;
    wire              dec_stop_prev;
    wire [2:0]        dec_stop_iter;
    wire              snap_rd_en;
    reg               dec_run;
    reg               dec_tail;
    reg  [PASS_W-1:0] dec_age;

    assign eq_done       = eq_run & ~eq_abort & (env_eq_done | (eq_age == PASS_MAX - 1));
    assign eq_busy       = eq_run | eq_tail;
    assign eq_sym_rd_en  = eq_run & env_eq_read;
    assign dec_done      = dec_run & ~dec_abort & (env_dec_done | (dec_age == PASS_MAX - 1));
    assign dec_busy      = dec_run | dec_tail;
    assign snap_rd_en    = dec_run & env_dec_read;
    assign dec_stop      = env_dec_stop;
    assign dec_stop_prev = env_dec_stop & env_dec_stop_prev & ~dec_first_pass;
    assign dec_stop_iter = (env_dec_stop_iter == 3'd0 || env_dec_stop_iter > {1'b0, dec_iters} + 3'd1) ? 3'd1 : env_dec_stop_iter;

    always @(posedge clk) begin
        if (!rst_n) begin
            eq_run   <= 1'b0;
            eq_tail  <= 1'b0;
            dec_run  <= 1'b0;
            dec_tail <= 1'b0;
        end else begin
            eq_age  <= (eq_age == PASS_MAX - 1) ? eq_age : eq_age + 1'b1;
            dec_age <= (dec_age == PASS_MAX - 1) ? dec_age : dec_age + 1'b1;
            if (eq_tail && (env_eq_idle || eq_age == PASS_MAX - 1)) begin
                eq_tail <= 1'b0;
            end
            if (eq_abort && eq_run) begin
                eq_run  <= 1'b0;
                eq_tail <= 1'b1;
                eq_age  <= {PASS_W{1'b0}};
            end else if (eq_done) begin
                eq_run <= 1'b0;
            end else if (eq_start) begin
                eq_run <= 1'b1;
                eq_age <= {PASS_W{1'b0}};
            end
            if (dec_tail && (env_dec_idle || dec_age == PASS_MAX - 1)) begin
                dec_tail <= 1'b0;
            end
            if (dec_abort && dec_run) begin
                dec_run  <= 1'b0;
                dec_tail <= 1'b1;
                dec_age  <= {PASS_W{1'b0}};
            end else if (dec_done) begin
                dec_run <= 1'b0;
            end else if (dec_start) begin
                dec_run <= 1'b1;
                dec_age <= {PASS_W{1'b0}};
            end
        end
    end

    // Output sinks
    wire bits_tvalid;
    wire stat_tvalid;
    wire bits_tready;
    wire stat_tready;

    assign bits_tready = env_bits_ready;
    assign stat_tready = env_stat_ready;

    // Units
    wire                             prof_rd_en;
    wire [1:0]                       prof_rd_sel;
    wire [`SRG_ENT_ADDR_W-1:0]       prof_rd_addr;
    wire                             copy_busy;
    wire [1:0]                       copy_code_sel;
    wire                             idle;
    wire [SLOTS-1:0]                 slots_busy;
    wire                             ev_admit;
    wire [SLOTS*`SRG_DESC_W-1:0]     slot_desc_flat;
    wire [SLOTS*`SRG_HDR_W-1:0]      slot_hdr_flat;
    wire [SLOTS*`SRG_TAPS_W-1:0]     slot_taps_flat;
    wire [SLOTS*`SRG_EXTRA_W-1:0]    slot_extra_flat;
    wire                             in_admit_valid;
    wire [SLOT_W-1:0]                in_admit_slot;
    wire                             in_fill_valid;
    wire [SLOT_W-1:0]                in_fill_slot;
    wire                             in_rej_valid;
    wire [SLOT_W-1:0]                in_rej_slot;
    wire [`SRG_RES_W-1:0]            in_rej_result;
    wire                             lp_done_valid;
    wire [SLOT_W-1:0]                lp_done_slot;
    wire                             lp_done_ctx;
    wire                             lp_done_converged;
    wire [3:0]                       lp_done_outer;
    wire [2:0]                       lp_done_inner;
    wire [`SRG_UNSAT_W-1:0]          lp_done_unsat;
    wire                             eg_ctx_release_valid;
    wire                             eg_ctx_release_ctx;
    wire                             eg_release_valid;
    wire [SLOT_W-1:0]                eg_release_slot;
    wire [`SRG_SLOT_ADDR_W-1:0]      eq_sym_rd_addr;
    wire [`SRG_SLOT_DATA_W-1:0]      eq_sym_rd_data;
    wire [SLOT_W-1:0]                eg_wr_slot;
    wire [SLOT_W-1:0]                eg_rd_slot;
    wire                             eg_slot_wr_en;
    wire [`SRG_SLOT_ADDR_W-1:0]      eg_slot_wr_addr;
    wire [`SRG_SLOT_DATA_W-1:0]      eg_slot_wr_data;
    wire                             eg_slot_rd_en;
    wire [`SRG_SLOT_ADDR_W-1:0]      eg_slot_rd_addr;
    wire [`SRG_SLOT_DATA_W-1:0]      eg_slot_rd_data;
    wire [`SRG_ENT_ADDR_W-1:0]       snap_rd_addr;
    wire [`SRG_ENT_W-1:0]            snap_rd_data;
    wire                             eg_dm_rd_en;
    wire                             eg_dm_rd_ctx;
    wire [`SRG_DM_ADDR_W-1:0]        eg_dm_rd_addr;
    wire [31:0]                      bits_tdata;
    wire                             bits_tlast;
    wire [`SRG_STAT_W-1:0]           stat_tdata;
    wire                             ev_stat_valid;
    wire [`SRG_RES_W-1:0]            ev_stat_result;
    wire                             ev_stat_converged;
    wire [5:0]                       ev_stat_iters;
    wire                             pilot_valid;
    wire                             pilot_first;
    wire                             pilot_last;
    wire [15:0]                      pilot_data;
    wire [31:0]                      pilot_seq;
    wire [1:0]                       pilot_periods;
    wire [1:0]                       pilot_mode;
    wire [SLOT_W-1:0]                pilot_slot;
    wire [15:0]                      pilot_tag;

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

    assign eq_sym_rd_addr = {`SRG_SLOT_ADDR_W{1'b0}};
    assign snap_rd_addr   = {`SRG_ENT_ADDR_W{1'b0}};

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
        .pilot_seq_cfg     (32'd0),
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
        .eg_release_slot   (eg_release_slot),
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
        .eq_slot           (eq_slot),
        .eq_sym_rd_en      (eq_sym_rd_en),
        .eq_sym_rd_addr    (eq_sym_rd_addr),
        .eq_sym_rd_data    (eq_sym_rd_data),
        .eg_wr_slot        (eg_wr_slot),
        .eg_rd_slot        (eg_rd_slot),
        .eg_slot_wr_en     (eg_slot_wr_en),
        .eg_slot_wr_addr   (eg_slot_wr_addr),
        .eg_slot_wr_data   (eg_slot_wr_data),
        .eg_slot_rd_en     (eg_slot_rd_en),
        .eg_slot_rd_addr   (eg_slot_rd_addr),
        .eg_slot_rd_data   (eg_slot_rd_data),
        .dec_slot          (dec_slot),
        .snap_rd_en        (snap_rd_en),
        .snap_rd_addr      (snap_rd_addr),
        .snap_rd_data      (snap_rd_data)
    );

    srg_loop u_loop (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctrl_abort          (ctrl_abort),
        .slot_desc_flat      (slot_desc_flat),
        .in_fill_valid       (in_fill_valid),
        .in_fill_slot        (in_fill_slot),
        .eq_start            (eq_start),
        .eq_slot             (eq_slot),
        .eq_ctx              (eq_ctx),
        .eq_first_pass       (eq_first_pass),
        .eq_abort            (eq_abort),
        .eq_done             (eq_done),
        .eq_busy             (eq_busy),
        .dec_start           (dec_start),
        .dec_slot            (dec_slot),
        .dec_ctx             (dec_ctx),
        .dec_first_pass      (dec_first_pass),
        .dec_final_pass      (dec_final_pass),
        .dec_iters           (dec_iters),
        .dec_abort           (dec_abort),
        .dec_done            (dec_done),
        .dec_busy            (dec_busy),
        .dec_stop            (dec_stop),
        .dec_stop_prev       (dec_stop_prev),
        .dec_stop_iter       (dec_stop_iter),
        .dec_unsat           (dec_unsat),
        .lp_done_valid       (lp_done_valid),
        .lp_done_slot        (lp_done_slot),
        .lp_done_ctx         (lp_done_ctx),
        .lp_done_converged   (lp_done_converged),
        .lp_done_outer       (lp_done_outer),
        .lp_done_inner       (lp_done_inner),
        .lp_done_unsat       (lp_done_unsat),
        .eg_ctx_release_valid(eg_ctx_release_valid),
        .eg_ctx_release_ctx  (eg_ctx_release_ctx)
    );

    srg_egress u_egress (
        .clk                 (clk),
        .rst_n               (rst_n),
        .m_axis_bits_tvalid  (bits_tvalid),
        .m_axis_bits_tready  (bits_tready),
        .m_axis_bits_tdata   (bits_tdata),
        .m_axis_bits_tlast   (bits_tlast),
        .m_axis_stat_tvalid  (stat_tvalid),
        .m_axis_stat_tready  (stat_tready),
        .m_axis_stat_tdata   (stat_tdata),
        .ctrl_abort          (ctrl_abort),
        .slot_desc_flat      (slot_desc_flat),
        .slot_hdr_flat       (slot_hdr_flat),
        .in_admit_valid      (in_admit_valid),
        .in_admit_slot       (in_admit_slot),
        .in_rej_valid        (in_rej_valid),
        .in_rej_slot         (in_rej_slot),
        .in_rej_result       (in_rej_result),
        .lp_done_valid       (lp_done_valid),
        .lp_done_slot        (lp_done_slot),
        .lp_done_ctx         (lp_done_ctx),
        .lp_done_converged   (lp_done_converged),
        .lp_done_outer       (lp_done_outer),
        .lp_done_inner       (lp_done_inner),
        .lp_done_unsat       (lp_done_unsat),
        .eg_ctx_release_valid(eg_ctx_release_valid),
        .eg_ctx_release_ctx  (eg_ctx_release_ctx),
        .eg_release_valid    (eg_release_valid),
        .eg_release_slot     (eg_release_slot),
        .eg_wr_slot          (eg_wr_slot),
        .eg_rd_slot          (eg_rd_slot),
        .eg_slot_wr_en       (eg_slot_wr_en),
        .eg_slot_wr_addr     (eg_slot_wr_addr),
        .eg_slot_wr_data     (eg_slot_wr_data),
        .eg_slot_rd_en       (eg_slot_rd_en),
        .eg_slot_rd_addr     (eg_slot_rd_addr),
        .eg_slot_rd_data     (eg_slot_rd_data),
        .eg_dm_rd_en         (eg_dm_rd_en),
        .eg_dm_rd_ctx        (eg_dm_rd_ctx),
        .eg_dm_rd_addr       (eg_dm_rd_addr),
        .eg_dm_rd_data       (eg_dm_rd_data),
        .ev_stat_valid       (ev_stat_valid),
        .ev_stat_result      (ev_stat_result),
        .ev_stat_converged   (ev_stat_converged),
        .ev_stat_iters       (ev_stat_iters)
    );

    // Count admissions and status words
    wire desc_fire;
    wire stat_fire;

    assign desc_fire = desc_tvalid & desc_tready;
    assign stat_fire = stat_tvalid & stat_tready;

    always @(posedge clk) begin
        if (!rst_n) begin
            admit_count <= 2'd0;
            sent_count  <= 2'd0;
            flight      <= 3'd0;
        end else begin
            admit_count <= admit_count + desc_fire;
            sent_count  <= sent_count + stat_fire;
            flight      <= flight + desc_fire - stat_fire;
        end
    end

    // Follow the owner of each slot and context
    localparam [1:0] OWN_NONE    = 2'd0;
    localparam [1:0] OWN_INGRESS = 2'd1;
    localparam [1:0] OWN_LOOP    = 2'd2;
    localparam [1:0] OWN_EGRESS  = 2'd3;

    reg  [1:0]        slot_owner[0:SLOTS-1];
    reg  [1:0]        ctx_owner [0:1];
    reg  [SLOT_W-1:0] admit_ptr;
    reg  [SLOT_W-1:0] release_ptr;
    integer           i;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < SLOTS; i = i + 1) begin
                slot_owner[i] <= OWN_NONE;
            end
            ctx_owner[0] <= OWN_NONE;
            ctx_owner[1] <= OWN_NONE;
            admit_ptr    <= {SLOT_W{1'b0}};
            release_ptr  <= {SLOT_W{1'b0}};
        end else begin
            if (in_fill_valid) begin
                slot_owner[in_fill_slot] <= OWN_LOOP;
            end
            if (in_rej_valid) begin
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
            if (in_admit_valid) begin
                slot_owner[in_admit_slot] <= OWN_INGRESS;
                admit_ptr                 <= (admit_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : admit_ptr + 1'b1;
            end
        end
    end

    // Check each tag leaves once, in admission order
    always @(posedge clk) begin
        if (rst_n) begin
            `FLOW_CHECK (flight <= SLOTS);
            `FLOW_CHECK (!desc_fire || in_admit_valid);
            `FLOW_CHECK (!stat_tvalid || (flight != 0 && stat_tdata[`SRG_STAT_TAG] == {14'd0, sent_count}));
            `FLOW_CHECK (!bits_tvalid || flight != 0);
            `FLOW_CHECK (!(bits_tvalid && stat_tvalid));
        end
    end

    // Check slots and contexts are used by their owner only
    always @(posedge clk) begin
        if (rst_n) begin
            `FLOW_CHECK (!in_admit_valid || (in_admit_slot == admit_ptr && slot_owner[in_admit_slot] == OWN_NONE));
            `FLOW_CHECK (!eg_release_valid || (eg_release_slot == release_ptr && slot_owner[eg_release_slot] == OWN_EGRESS));
            `FLOW_CHECK (!in_fill_valid || slot_owner[in_fill_slot] == OWN_INGRESS);
            `FLOW_CHECK (!in_rej_valid || slot_owner[in_rej_slot] == OWN_INGRESS);
            `FLOW_CHECK (!(in_fill_valid && in_rej_valid && in_fill_slot == in_rej_slot));
            `FLOW_CHECK (!lp_done_valid || ctrl_abort || (slot_owner[lp_done_slot] == OWN_LOOP && ctx_owner[lp_done_ctx] != OWN_EGRESS));
            `FLOW_CHECK (!eg_ctx_release_valid || ctrl_abort || ctx_owner[eg_ctx_release_ctx] == OWN_EGRESS);
            `FLOW_CHECK (!eq_start || ctrl_abort || (slot_owner[eq_slot] == OWN_LOOP && ctx_owner[eq_ctx] != OWN_EGRESS));
            `FLOW_CHECK (!dec_start || ctrl_abort || (slot_owner[dec_slot] == OWN_LOOP && ctx_owner[dec_ctx] != OWN_EGRESS));
            `FLOW_CHECK (!eq_sym_rd_en || ctrl_abort || eq_abort || slot_owner[eq_slot] == OWN_LOOP);
            `FLOW_CHECK (!snap_rd_en || ctrl_abort || dec_abort || slot_owner[dec_slot] == OWN_LOOP);
            `FLOW_CHECK (!eg_slot_wr_en || ctrl_abort || slot_owner[eg_wr_slot] == OWN_EGRESS);
            `FLOW_CHECK (!eg_slot_rd_en || slot_owner[eg_rd_slot] == OWN_EGRESS);
            `FLOW_CHECK (!eg_dm_rd_en || ctrl_abort || ctx_owner[eg_dm_rd_ctx] == OWN_EGRESS);
            `FLOW_CHECK (!eq_start || !eq_busy);
            `FLOW_CHECK (!dec_start || !dec_busy);
            `FLOW_CHECK (slots_busy == {slot_owner[2] != OWN_NONE, slot_owner[1] != OWN_NONE, slot_owner[0] != OWN_NONE});
            `FLOW_CHECK (!est_valid || slot_owner[est_pipe_slot[1]] == OWN_INGRESS);
            `FLOW_CHECK (!u_ingress.est_taps_wr || (est_valid && slot_owner[est_pipe_slot[1]] == OWN_INGRESS));
        end
    end

`ifdef FLOW_COVER_EARLY
    // Show that rejected and aborted frames leave
    always @(posedge clk) begin
        if (rst_n) begin
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_BAD_CODE);
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_BAD_ISI);
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_SHORT);
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_ABORTED);
        end
    end
`endif

`ifdef FLOW_COVER_LATE
    // Show that decoded frames leave, after one pass or with
    // FLOW_COVER_TWICE after two, and with FLOW_COVER_LONG that frames one
    // sample too long leave
    //
    // A steady source of valid frames of one length, with no abort or
    // reset, keeps the search short enough to reach the status output.
`ifdef FLOW_COVER_LONG
    localparam COVER_SAMPLES = FRAME_S + 1;
`else
    localparam COVER_SAMPLES = FRAME_S;
`endif

    reg [5:0] cover_samples;

    always @(posedge clk) begin
        if (!rst_n) begin
            cover_samples <= 6'd0;
        end else if ((!sym_tvalid || sym_tready) && env_sym_valid) begin
            cover_samples <= (cover_samples == COVER_SAMPLES - 1) ? 6'd0 : cover_samples + 1'b1;
        end
    end

    always @(*) begin
        if (started) begin
            assume (env_sym_valid && !env_reset && !ctrl_abort && env_bits_ready && env_stat_ready);
            assume (ctrl_enable && !ctrl_flush && code_valid == 4'hf && isi_valid == 4'hf && isi_est_flat == '0);
            assume (env_sym_last == (cover_samples == COVER_SAMPLES - 1));
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
`ifdef FLOW_COVER_LONG
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_LONG);
`elsif FLOW_COVER_TWICE
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_DECODED && stat_tdata[`SRG_STAT_OUTER] == 4'd2);
`else
            cover (stat_fire && stat_tdata[`SRG_STAT_RESULT] == `SRG_RES_DECODED);
`endif
        end
    end
`endif

`ifdef FLOW_INVARIANTS
    // Invariants that tie the owners to the state of the three units, so
    // that induction closes at a small depth
    localparam [1:0] SLOT_FREE   = 2'd0;
    localparam [1:0] SLOT_WAIT   = 2'd1;
    localparam [1:0] SLOT_COPY   = 2'd2;
    localparam [1:0] SLOT_READY  = 2'd3;
    localparam [1:0] OUT_IDLE    = 2'd0;
    localparam [1:0] OUT_BITS    = 2'd1;
    localparam [1:0] OUT_LOAD    = 2'd2;
    localparam [1:0] OUT_STAT    = 2'd3;
    localparam [2:0] COPY_IDLE   = 3'd0;
    localparam [2:0] COPY_ISSUE  = 3'd1;
    localparam [2:0] COPY_DRAIN  = 3'd2;
    localparam [2:0] COPY_EMIT   = 3'd3;
    localparam [2:0] COPY_FINISH = 3'd4;
    localparam [2:0] CTX_FREE    = 3'd0;
    localparam [2:0] CTX_WAIT_EQ = 3'd1;
    localparam [2:0] CTX_RUN_EQ  = 3'd2;
    localparam [2:0] CTX_WAIT_DEC = 3'd3;
    localparam [2:0] CTX_RUN_DEC = 3'd4;
    localparam [2:0] CTX_DONE    = 3'd5;

    `include "flow_wrap3.svh"

    // Ring of owned slots, oldest first
    reg  [1:0]        held;
    wire [SLOT_W-1:0] head;
    wire              release_now;
    wire [SLOT_W-1:0] ring    [0:2];
    wire [SLOT_W-1:0] in_ring [0:2];

    always @(*) begin
        held = {1'b0, slot_owner[0] != OWN_NONE} + {1'b0, slot_owner[1] != OWN_NONE} + {1'b0, slot_owner[2] != OWN_NONE};
    end

    assign head        = u_egress.head_reg;
    assign release_now = u_egress.release_reg;

    // Ingress state
    wire [1:0]        in_qcount;
    wire [1:0]        in_qrd;
    wire              in_long;
    wire [SLOT_W-1:0] in_qslot [0:2];
    wire [SLOT_W-1:0] in_entry [0:2];
    wire [1:0]        in_pos   [0:2];
    wire [15:0]       tag      [0:2];
    wire [3:0]        in_queued;
    wire [3:0]        in_good;
    wire [3:0]        in_bad;

    assign in_qcount = u_ingress.queue_count_reg;
    assign in_qrd    = u_ingress.queue_rd_reg;
    assign in_long   = u_ingress.head_long_reg;

    // Head frame in its preamble
    wire              in_head_good;
    wire [1:0]        in_head_mode;
    wire              in_pre;

    assign in_head_good = (in_qcount != 2'd0) && !u_ingress.queue_drop_reg[in_qrd];
    assign in_head_mode = u_ingress.snap_est_reg[in_entry[0]][1:0];
    assign in_pre       = in_head_good && !in_long && in_head_mode != 2'd0 && !u_ingress.u_preamble.done_reg;

    // Loop state
    wire [2:0]        state  [0:1];
    wire [SLOT_W-1:0] cslot  [0:1];
    wire [1:0]        active;
    wire [1:0]        lp_qcount;
    wire [1:0]        lp_qrd;
    wire [SLOT_W-1:0] lp_qslot [0:2];
    wire [SLOT_W-1:0] lp_entry [0:2];
    wire [3:0]        lp_queued;
    wire [3:0]        lp_held;
    wire              done_now;
    wire [SLOT_W-1:0] done_slot;
    wire              done_ctx;

    assign state[0]  = u_loop.ctx_state_reg[0];
    assign state[1]  = u_loop.ctx_state_reg[1];
    assign cslot[0]  = u_loop.ctx_slot_reg[0];
    assign cslot[1]  = u_loop.ctx_slot_reg[1];
    assign active[0] = (state[0] >= CTX_WAIT_EQ) && (state[0] <= CTX_RUN_DEC);
    assign active[1] = (state[1] >= CTX_WAIT_EQ) && (state[1] <= CTX_RUN_DEC);
    assign lp_qcount = u_loop.queue_count_reg;
    assign lp_qrd    = u_loop.queue_rd_reg;
    assign done_now  = u_loop.done_valid_reg;
    assign done_slot = u_loop.done_slot_reg;
    assign done_ctx  = u_loop.done_ctx_reg;

    // Egress state
    wire [1:0]        eg_state [0:2];
    wire [2:0]        copy_phase;
    wire              copy_pend;
    wire [SLOT_W-1:0] copy_slot;
    wire              copy_ctx;
    wire [SLOT_W-1:0] pend_slot;
    wire              pend_ctx;
    wire [1:0]        out_phase;

    assign copy_phase = u_egress.copy_phase_reg;
    assign copy_pend  = u_egress.copy_pend_reg;
    assign copy_slot  = u_egress.copy_slot_reg;
    assign copy_ctx   = u_egress.copy_ctx_reg;
    assign pend_slot  = u_egress.copy_pend_slot_reg;
    assign pend_ctx   = u_egress.copy_pend_ctx_reg;
    assign out_phase  = u_egress.out_phase_reg;

    genvar k;
    generate
        for (k = 0; k < 3; k = k + 1) begin : g_inv
            assign ring[k]     = wrap3({2'b00, release_ptr} + k);
            assign in_ring[k]  = wrap3({2'b00, head} + k);
            assign tag[k]      = u_ingress.snap_desc_reg[k][15:0];
            assign in_pos[k]   = wrap3({2'b00, in_qrd} + k);
            assign in_qslot[k] = u_ingress.queue_slot_reg[k];
            assign in_entry[k] = in_qslot[in_pos[k]];
            assign lp_qslot[k] = u_loop.queue_slot_reg[k];
            assign lp_entry[k] = lp_qslot[wrap3({2'b00, lp_qrd} + k)];
            assign eg_state[k] = u_egress.slot_state_reg[k];
        end
        for (k = 0; k < 4; k = k + 1) begin : g_slot_sets
            assign in_queued[k] = (in_qcount > 2'd0 && in_entry[0] == k) || (in_qcount > 2'd1 && in_entry[1] == k)
                                  || (in_qcount > 2'd2 && in_entry[2] == k);
            assign in_good[k]   = (in_qcount > 2'd0 && in_entry[0] == k && !u_ingress.queue_drop_reg[in_pos[0]] && !in_long)
                                  || (in_qcount > 2'd1 && in_entry[1] == k && !u_ingress.queue_drop_reg[in_pos[1]])
                                  || (in_qcount > 2'd2 && in_entry[2] == k && !u_ingress.queue_drop_reg[in_pos[2]]);
            assign in_bad[k]    = in_queued[k] & ~in_good[k];
            assign lp_queued[k] = (lp_qcount > 2'd0 && lp_entry[0] == k) || (lp_qcount > 2'd1 && lp_entry[1] == k)
                                  || (lp_qcount > 2'd2 && lp_entry[2] == k);
            assign lp_held[k]   = (active[0] && cslot[0] == k) || (active[1] && cslot[1] == k) || (done_now && done_slot == k);
        end
    endgenerate

    always @(posedge clk) begin
        if (rst_n) begin
            // Ring, counts and tags
            `FLOW_CHECK (admit_ptr <= 2'd2 && release_ptr <= 2'd2 && head <= 2'd2);
            `FLOW_CHECK (held == 2'd3 ? admit_ptr == release_ptr : admit_ptr == wrap3({2'b00, release_ptr} + held));
            `FLOW_CHECK (admit_count == sent_count + flight[1:0]);
            `FLOW_CHECK ({1'b0, flight} + release_now == {2'b00, held});
            `FLOW_CHECK (head == (release_now ? ring[1] : ring[0]));
            `FLOW_CHECK (!release_now || (u_egress.release_slot_reg == release_ptr && slot_owner[release_ptr] == OWN_EGRESS));
            for (i = 0; i < 3; i = i + 1) begin
                `FLOW_CHECK ((slot_owner[ring[i]] != OWN_NONE) == (i < held));
                if (i < flight) begin
                    `FLOW_CHECK (tag[in_ring[i]] == {14'd0, sent_count + i[1:0]});
                end
            end

            // Ingress
            `FLOW_CHECK (u_ingress.alloc_reg == admit_ptr);
            `FLOW_CHECK (u_ingress.snap_psk8_reg == 3'd0);
            `FLOW_CHECK (in_qcount <= 2'd3 && in_qrd <= 2'd2 && u_ingress.queue_wr_reg == wrap3({2'b00, in_qrd} + in_qcount));
            for (i = 0; i < 3; i = i + 1) begin
                if (i < in_qcount) begin
                    `FLOW_CHECK (in_entry[i] == wrap3({2'b00, admit_ptr} + 4'd3 - in_qcount + i));
                end
                `FLOW_CHECK (!in_good[i] || (slot_owner[i] == OWN_INGRESS && !u_ingress.rej_pend_reg[i]));
                `FLOW_CHECK (!u_ingress.rej_pend_reg[i] || slot_owner[i] == OWN_INGRESS);
                `FLOW_CHECK (slot_owner[i] == OWN_NONE || u_ingress.snap_hdr_reg[i] == HDR);
                `FLOW_CHECK (!in_bad[i] || slot_owner[i] == OWN_EGRESS || slot_owner[i] == OWN_NONE || u_ingress.rej_pend_reg[i]);
                `FLOW_CHECK (slot_owner[i] != OWN_INGRESS || in_queued[i] || u_ingress.rej_pend_reg[i]
                        || (u_ingress.fill_pend_reg && u_ingress.fill_slot_reg == i));
                `FLOW_CHECK (!(in_good[i] && u_ingress.fill_pend_reg && u_ingress.fill_slot_reg == i));
            end
            `FLOW_CHECK (!u_ingress.fill_pend_reg || (u_ingress.fill_slot_reg <= 2'd2 && slot_owner[u_ingress.fill_slot_reg] == OWN_INGRESS
                                                 && !u_ingress.rej_pend_reg[u_ingress.fill_slot_reg] && !in_queued[u_ingress.fill_slot_reg]));
            `FLOW_CHECK (!in_long || (in_qcount != 2'd0 && !u_ingress.queue_drop_reg[in_qrd]));
            `FLOW_CHECK (u_ingress.head_word_reg <= 6'd1);
            `FLOW_CHECK ((in_qcount != 2'd0 && !u_ingress.queue_drop_reg[in_qrd] && !in_long)
                    || (u_ingress.head_word_reg == 6'd0 && u_ingress.head_lane_reg == 4'd0));
            `FLOW_CHECK (!u_ingress.word_wr_reg || (u_ingress.word_slot_reg <= 2'd2 && slot_owner[u_ingress.word_slot_reg] == OWN_INGRESS));
            `FLOW_CHECK (!(u_ingress.copy_run_reg || u_ingress.copy_pipe_valid_reg[0])
                    || (u_ingress.copy_slot_reg == wrap3({2'b00, admit_ptr} + 4'd2) && slot_owner[u_ingress.copy_slot_reg] != OWN_LOOP));
            `FLOW_CHECK (!u_ingress.copy_run_reg || (u_ingress.copy_addr_reg == 8'd0 && u_ingress.copy_last_reg == 8'd0 && !u_ingress.copy_pipe_valid_reg[0]));
            `FLOW_CHECK (!((u_ingress.copy_run_reg || u_ingress.copy_pipe_valid_reg[0]) && in_qcount != 2'd0 && in_entry[0] == u_ingress.copy_slot_reg
                      && !u_ingress.queue_drop_reg[in_qrd] && !in_long)
                    || (u_ingress.head_word_reg == 6'd0 && u_ingress.head_lane_reg <= {3'd0, !u_ingress.copy_run_reg}));
            `FLOW_CHECK (!(u_ingress.fill_pend_reg && (u_ingress.copy_run_reg || u_ingress.copy_pipe_valid_reg[0])
                      && u_ingress.copy_slot_reg == u_ingress.fill_slot_reg));

            // Preamble of the head frame
            `FLOW_CHECK (!in_pre || (u_ingress.head_word_reg == 6'd0 && u_ingress.head_lane_reg == 4'd0));
            `FLOW_CHECK (!u_ingress.u_preamble.done_reg || (in_head_good && in_head_mode != 2'd0));
            `FLOW_CHECK (u_ingress.u_preamble.count_reg == 8'd0 || in_pre);

            // Estimate owed, and the preamble position it leaves behind
            `FLOW_CHECK (u_ingress.u_preamble.hold_reg == (est_pipe_valid != 2'b00));
            `FLOW_CHECK (est_pipe_valid != 2'b11);
            `FLOW_CHECK (!est_pipe_valid[0] || (u_ingress.u_preamble.hold_slot_reg == est_pipe_slot[0]
                                                 && u_ingress.u_preamble.count_reg == 8'd0));
            `FLOW_CHECK (!est_pipe_valid[1] || (u_ingress.u_preamble.hold_slot_reg == est_pipe_slot[1]
                                                 && u_ingress.u_preamble.count_reg <= 8'd1));
            `FLOW_CHECK (!u_ingress.u_preamble.hold_reg || (u_ingress.u_preamble.hold_slot_reg <= 2'd2
                                                           && slot_owner[u_ingress.u_preamble.hold_slot_reg] == OWN_INGRESS));
            `FLOW_CHECK (!u_ingress.u_preamble.hold_reg
                    || (in_head_good && !in_long && in_entry[0] == u_ingress.u_preamble.hold_slot_reg && u_ingress.u_preamble.done_reg
                        && u_ingress.head_word_reg == 6'd0 && u_ingress.head_lane_reg <= {3'd0, est_pipe_valid[1]})
                    || u_ingress.rej_pend_reg[u_ingress.u_preamble.hold_slot_reg]);

            // Loop
            `FLOW_CHECK (lp_qcount <= 2'd3 && lp_qrd <= 2'd2 && u_loop.queue_wr_reg == wrap3({2'b00, lp_qrd} + lp_qcount));
            for (i = 0; i < 3; i = i + 1) begin
                `FLOW_CHECK ((slot_owner[i] == OWN_LOOP) == (lp_queued[i] || lp_held[i]));
                `FLOW_CHECK (!(lp_queued[i] && lp_held[i]));
                if (i < lp_qcount) begin
                    `FLOW_CHECK (lp_entry[i] <= 2'd2);
                end
            end
            `FLOW_CHECK (!(lp_qcount > 2'd1 && lp_entry[0] == lp_entry[1]));
            `FLOW_CHECK (!(lp_qcount > 2'd2 && lp_entry[0] == lp_entry[2]));
            `FLOW_CHECK (!(lp_qcount > 2'd2 && lp_entry[1] == lp_entry[2]));
            `FLOW_CHECK (state[0] <= CTX_DONE && state[1] <= CTX_DONE);
            `FLOW_CHECK (!active[0] || cslot[0] <= 2'd2);
            `FLOW_CHECK (!active[1] || cslot[1] <= 2'd2);
            `FLOW_CHECK (!(active[0] && active[1] && cslot[0] == cslot[1]));
            `FLOW_CHECK (!done_now || (state[done_ctx] == CTX_DONE && cslot[done_ctx] == done_slot && done_slot <= 2'd2));
            `FLOW_CHECK (!(done_now && active[!done_ctx] && cslot[!done_ctx] == done_slot));
            `FLOW_CHECK ((ctx_owner[0] == OWN_EGRESS) == (state[0] == CTX_DONE && !(done_now && done_ctx == 1'b0)));
            `FLOW_CHECK ((ctx_owner[1] == OWN_EGRESS) == (state[1] == CTX_DONE && !(done_now && done_ctx == 1'b1)));
            `FLOW_CHECK (ctx_owner[0] == OWN_NONE || ctx_owner[0] == OWN_EGRESS);
            `FLOW_CHECK (ctx_owner[1] == OWN_NONE || ctx_owner[1] == OWN_EGRESS);

            // Passes in flight
            `FLOW_CHECK (u_loop.eq_run_reg == (state[0] == CTX_RUN_EQ || state[1] == CTX_RUN_EQ));
            `FLOW_CHECK (u_loop.dec_run_reg == (state[0] == CTX_RUN_DEC || state[1] == CTX_RUN_DEC));
            `FLOW_CHECK (!(state[0] == CTX_RUN_EQ && state[1] == CTX_RUN_EQ));
            `FLOW_CHECK (!(state[0] == CTX_RUN_DEC && state[1] == CTX_RUN_DEC));
            `FLOW_CHECK (!u_loop.eq_run_reg || (state[u_loop.eq_ctx_reg] == CTX_RUN_EQ && cslot[u_loop.eq_ctx_reg] == u_loop.eq_slot_reg));
            `FLOW_CHECK (!u_loop.dec_run_reg || (state[u_loop.dec_ctx_reg] == CTX_RUN_DEC && cslot[u_loop.dec_ctx_reg] == u_loop.dec_slot_reg));
            `FLOW_CHECK (!u_loop.eq_start_reg || (u_loop.eq_run_reg && !eq_run && !eq_tail));
            `FLOW_CHECK (!u_loop.dec_start_reg || (u_loop.dec_run_reg && !dec_run && !dec_tail));
            `FLOW_CHECK (!u_loop.eq_run_reg || u_loop.eq_start_reg || eq_run);
            `FLOW_CHECK (!u_loop.dec_run_reg || u_loop.dec_start_reg || dec_run);
            `FLOW_CHECK (!eq_run || u_loop.eq_run_reg || u_loop.eq_abort_reg);
            `FLOW_CHECK (!dec_run || u_loop.dec_run_reg || u_loop.dec_abort_reg);
            `FLOW_CHECK (!u_loop.eq_abort_reg || (!u_loop.eq_run_reg && eq_run));
            `FLOW_CHECK (!u_loop.dec_abort_reg || (!u_loop.dec_run_reg && dec_run));
            `FLOW_CHECK (!(eq_run && eq_tail) && !(dec_run && dec_tail));

            // Egress
            for (i = 0; i < 3; i = i + 1) begin
                `FLOW_CHECK ((eg_state[i] == SLOT_FREE) == (slot_owner[i] == OWN_NONE || (release_now && u_egress.release_slot_reg == i)));
                `FLOW_CHECK ((eg_state[i] == SLOT_WAIT) == (slot_owner[i] == OWN_INGRESS || slot_owner[i] == OWN_LOOP));
                `FLOW_CHECK (eg_state[i] != SLOT_COPY || (copy_phase != COPY_IDLE && copy_slot == i) || (copy_pend && pend_slot == i));
            end
            `FLOW_CHECK (!copy_pend || (pend_slot <= 2'd2 && eg_state[pend_slot] == SLOT_COPY && ctx_owner[pend_ctx] == OWN_EGRESS));
            `FLOW_CHECK (copy_phase == COPY_IDLE || (copy_slot <= 2'd2 && eg_state[copy_slot] == SLOT_COPY && ctx_owner[copy_ctx] == OWN_EGRESS));
            `FLOW_CHECK (!copy_pend || copy_phase == COPY_IDLE || (pend_slot != copy_slot && pend_ctx != copy_ctx));
            `FLOW_CHECK (!copy_pend || (state[pend_ctx] == CTX_DONE && cslot[pend_ctx] == pend_slot));
            `FLOW_CHECK (copy_phase == COPY_IDLE || (state[copy_ctx] == CTX_DONE && cslot[copy_ctx] == copy_slot));
            `FLOW_CHECK (!u_egress.ctx_rel_reg || state[u_egress.ctx_rel_ctx_reg] == CTX_DONE);
            `FLOW_CHECK (copy_phase <= 3'd4);
            `FLOW_CHECK (!u_egress.wr_en_reg || copy_phase != COPY_IDLE);
            `FLOW_CHECK (!u_egress.ctx_rel_reg || ctx_owner[u_egress.ctx_rel_ctx_reg] == OWN_EGRESS);
            `FLOW_CHECK (!(u_egress.ctx_rel_reg && copy_phase != COPY_IDLE && copy_ctx == u_egress.ctx_rel_ctx_reg));
            `FLOW_CHECK (!(u_egress.ctx_rel_reg && copy_pend && pend_ctx == u_egress.ctx_rel_ctx_reg));
            `FLOW_CHECK (ctx_owner[0] != OWN_EGRESS || (copy_phase != COPY_IDLE && copy_ctx == 1'b0) || (copy_pend && pend_ctx == 1'b0)
                    || (u_egress.ctx_rel_reg && u_egress.ctx_rel_ctx_reg == 1'b0));
            `FLOW_CHECK (ctx_owner[1] != OWN_EGRESS || (copy_phase != COPY_IDLE && copy_ctx == 1'b1) || (copy_pend && pend_ctx == 1'b1)
                    || (u_egress.ctx_rel_reg && u_egress.ctx_rel_ctx_reg == 1'b1));
            `FLOW_CHECK (out_phase == OUT_IDLE || eg_state[head] == SLOT_READY);
            `FLOW_CHECK (!u_egress.bits_valid_reg || out_phase == OUT_BITS);
            `FLOW_CHECK (!u_egress.stat_valid_reg || out_phase == OUT_STAT);
            `FLOW_CHECK (!u_egress.rd_en_reg || out_phase == OUT_BITS);
            `FLOW_CHECK (u_egress.rd_pipe_reg == 2'b00 || out_phase == OUT_BITS);
            `FLOW_CHECK (!(u_egress.rd_en_reg || u_egress.rd_pipe_reg != 2'b00) || (!u_egress.loaded_reg && !u_egress.data_ok_reg));
            `FLOW_CHECK ({1'b0, u_egress.rd_en_reg} + u_egress.rd_pipe_reg[0] + u_egress.rd_pipe_reg[1] <= 2'd1);
            `FLOW_CHECK (!(u_egress.bits_valid_reg && u_egress.bits_last_reg) || u_egress.loaded_reg);
            `FLOW_CHECK (!(out_phase == OUT_BITS && !u_egress.loaded_reg && !u_egress.data_ok_reg) || u_egress.rd_en_reg || u_egress.rd_pipe_reg != 2'b00);
            `FLOW_CHECK (u_egress.arr_valid_reg == 2'b00 || copy_phase == COPY_ISSUE || copy_phase == COPY_DRAIN);
            `FLOW_CHECK (!(u_egress.arr_valid_reg[1] && u_egress.arr_last_reg[1]) || !u_egress.arr_valid_reg[0]);
            `FLOW_CHECK (copy_phase != COPY_DRAIN || (u_egress.arr_valid_reg[0] && u_egress.arr_last_reg[0])
                    || (u_egress.arr_valid_reg[1] && u_egress.arr_last_reg[1]));
            `FLOW_CHECK (copy_phase != COPY_ISSUE || !(u_egress.arr_valid_reg[0] && u_egress.arr_last_reg[0]));
            `FLOW_CHECK (copy_phase != COPY_ISSUE || !(u_egress.arr_valid_reg[1] && u_egress.arr_last_reg[1]));
            `FLOW_CHECK (!u_egress.stat_valid_reg || u_egress.stat_data_reg[15:0] == tag[head]);
            `FLOW_CHECK (!u_egress.commit_reg || out_phase != OUT_IDLE);
        end
    end
`endif

`ifdef FLOW_PROGRESS
    // Bound the wait of the oldest frame once ingress has handed it off
    //
    // Nothing is aborted or reset and both outputs are always ready. The
    // clock of a frame starts when it is the oldest in flight and ingress
    // has filled or rejected it. The loop binds it within 2 cycles. Each of
    // its 2 O pass phases takes at most 2 P + 3 cycles, P + 1 to wait for a
    // pass of the younger frame and P + 2 for its own. After the last pass,
    // the copy of the younger frame can hold the copy engine for 10 cycles,
    // and the frame's own copy and output take 17.
    localparam PHASE_CYCLES = 2 * PASS_MAX + 3;
    localparam END_CYCLES   = 2 + 10 + 17;
    localparam COPY_CYCLES  = 9;
    localparam OUT_CYCLES   = 7;
    localparam DONE_CYCLES  = COPY_CYCLES + COPY_CYCLES + OUT_CYCLES;
    localparam AGE_W        = 8;

    always @(*) begin
        if (started) begin
            assume (!env_reset && !ctrl_abort && env_bits_ready && env_stat_ready);
        end
    end

    // Follow the oldest frame in flight and its limit
    reg  [2:0]        frame_outer[0:SLOTS-1];
    reg  [SLOT_W-1:0] out_ptr;
    reg  [AGE_W-1:0]  age;
    wire              running;
    wire [3:0]        out_passes;
    wire [AGE_W:0]    bound;

    assign running    = (flight != 0) && (slot_owner[out_ptr] == OWN_LOOP || slot_owner[out_ptr] == OWN_EGRESS);
    assign out_passes = {1'b0, frame_outer[out_ptr]} + 4'd1;
    assign bound      = 2 * PHASE_CYCLES * out_passes + END_CYCLES;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_ptr <= {SLOT_W{1'b0}};
            age     <= {AGE_W{1'b0}};
        end else begin
            if (in_admit_valid) begin
                frame_outer[in_admit_slot] <= desc_outer;
            end
            if (stat_fire) begin
                out_ptr <= (out_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : out_ptr + 1'b1;
            end
            if (stat_fire || !running) begin
                age <= {AGE_W{1'b0}};
            end else if (~&age) begin
                age <= age + 1'b1;
            end
        end
    end

    // Check the oldest frame leaves in time
    always @(posedge clk) begin
        if (rst_n) begin
            assert (age < bound);
        end
    end

`ifdef FLOW_INVARIANTS
    // Cycles the oldest frame still needs at most, which falls by one or
    // more in every cycle, so induction closes on age plus this
    reg  [AGE_W:0]    rank;
    reg  [AGE_W:0]    phase;
    reg  [AGE_W:0]    copy_left;
    reg  [AGE_W:0]    engine_left;
    reg  [AGE_W:0]    out_left;
    reg  [3:0]        phases_left;
    wire              out_bound;
    wire [1:0]        age_ring [0:2];
    wire [2:0]        out_state;
    wire              out_decoded;

    assign out_bound   = (state[1] != CTX_FREE && cslot[1] == out_ptr);
    assign out_state   = state[out_bound];
    assign out_decoded = (u_egress.slot_res_reg[out_ptr] == `SRG_RES_DECODED);

    generate
        for (k = 0; k < 3; k = k + 1) begin : g_age
            assign age_ring[k] = wrap3({2'b00, k[1:0]} + 4'd3 - out_ptr);
        end
    endgenerate

    always @(*) begin
        // Copy in the engine, until its slot is ready
        case (copy_phase)
            COPY_ISSUE:  copy_left = {6'd0, u_egress.copy_qlast_reg - u_egress.copy_q_reg} + 9'd5;
            COPY_DRAIN:  copy_left = (u_egress.arr_valid_reg[1] && u_egress.arr_last_reg[1]) ? 9'd3 : 9'd4;
            COPY_EMIT:   copy_left = 9'd2;
            COPY_FINISH: copy_left = 9'd1;
            default:     copy_left = 9'd0;
        endcase
        engine_left = copy_left + (copy_pend ? COPY_CYCLES : 9'd0);

        // Output of a ready frame
        case (out_phase)
            OUT_IDLE: out_left = out_decoded ? OUT_CYCLES : 9'd2;
            OUT_BITS: out_left = u_egress.rd_en_reg ? 9'd6 : u_egress.rd_pipe_reg[0] ? 9'd5 : u_egress.rd_pipe_reg[1] ? 9'd4
                                 : u_egress.bits_valid_reg ? 9'd2 : 9'd3;
            OUT_LOAD: out_left = 9'd1;
            default:  out_left = 9'd0;
        endcase

        // Phase in the loop, with the pass of the younger frame ahead of it
        phases_left = 4'd2 * ({1'b0, frame_outer[out_ptr]} - {1'b0, u_loop.ctx_pass_reg[out_bound]});
        case (out_state)
            CTX_WAIT_EQ:  phase = PASS_MAX + 2 + (u_loop.eq_start_reg ? PASS_MAX + 1 : eq_run ? PASS_MAX - eq_age : 0);
            CTX_RUN_EQ:   phase = u_loop.eq_start_reg ? PASS_MAX + 1 : PASS_MAX - eq_age;
            CTX_WAIT_DEC: phase = PASS_MAX + 2 + (u_loop.dec_start_reg ? PASS_MAX + 1 : dec_run ? PASS_MAX - dec_age : 0);
            CTX_RUN_DEC:  phase = u_loop.dec_start_reg ? PASS_MAX + 1 : PASS_MAX - dec_age;
            default:      phase = 9'd0;
        endcase
        if (out_state == CTX_WAIT_EQ || out_state == CTX_RUN_EQ) begin
            phases_left = phases_left + 4'd1;
        end

        // Whole wait by where the frame is
        if (!running) begin
            rank = 9'd0;
        end else if (slot_owner[out_ptr] == OWN_LOOP && lp_queued[out_ptr]) begin
            rank = 1 + PASS_MAX + 2 + (2 * frame_outer[out_ptr] + 1) * PHASE_CYCLES + DONE_CYCLES;
        end else if (slot_owner[out_ptr] == OWN_LOOP && !(done_now && done_slot == out_ptr)) begin
            rank = phase + phases_left * PHASE_CYCLES + DONE_CYCLES;
        end else if (done_now && done_slot == out_ptr) begin
            rank = ((engine_left != 0) ? engine_left : 9'd1) + COPY_CYCLES + OUT_CYCLES;
        end else if (eg_state[out_ptr] == SLOT_COPY && copy_pend && pend_slot == out_ptr) begin
            rank = copy_left + COPY_CYCLES + OUT_CYCLES;
        end else if (eg_state[out_ptr] == SLOT_COPY) begin
            rank = copy_left + OUT_CYCLES;
        end else begin
            rank = out_left;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            assert (age + rank < bound);
            assert (out_ptr == head);
            assert (!u_loop.eq_abort_reg && !u_loop.dec_abort_reg && !eq_tail && !dec_tail);
            assert (u_egress.stat_valid_reg == (out_phase == OUT_STAT));
            assert (!(out_phase == OUT_BITS && u_egress.loaded_reg) || (u_egress.bits_valid_reg && u_egress.bits_last_reg));
            assert (!(eq_run || eq_tail) || eq_age < PASS_MAX);
            assert (!(dec_run || dec_tail) || dec_age < PASS_MAX);
            for (i = 0; i < 3; i = i + 1) begin
                if (slot_owner[i] != OWN_NONE) begin
                    assert (frame_outer[i] == u_ingress.snap_desc_reg[i][30:28]);
                end
            end

            // Contexts hold frames in flight, older than those queued, and
            // the older of two bound frames goes first
            for (i = 0; i < 2; i = i + 1) begin
                if (state[i] != CTX_FREE) begin
                    assert (cslot[i] <= 2'd2 && age_ring[cslot[i]] < flight);
                    assert (!(lp_qcount > 2'd0 && age_ring[cslot[i]] >= age_ring[lp_entry[0]]));
                end
                if (active[i]) begin
                    assert (u_loop.ctx_pass_reg[i] <= frame_outer[cslot[i]]);
                end
            end
            assert (!(active[0] && active[1]) || u_loop.old_ctx_reg == (age_ring[cslot[0]] < age_ring[cslot[1]] ? 1'b0 : 1'b1));
            assert (!(state[0] != CTX_FREE && state[1] != CTX_FREE && cslot[0] == cslot[1]));
            assert (!(lp_qcount > 2'd1 && age_ring[lp_entry[0]] >= age_ring[lp_entry[1]]));

            // Frames still owed samples are younger than those filled
            for (i = 0; i < 3; i = i + 1) begin
                if (in_good[i] || (u_ingress.fill_pend_reg && u_ingress.fill_slot_reg == i)) begin
                    assert (state[0] == CTX_FREE || age_ring[cslot[0]] < age_ring[i]);
                    assert (state[1] == CTX_FREE || age_ring[cslot[1]] < age_ring[i]);
                    assert (lp_qcount == 2'd0 || age_ring[lp_entry[0]] < age_ring[i]);
                    assert (lp_qcount <= 2'd1 || age_ring[lp_entry[1]] < age_ring[i]);
                end
                if (in_good[i]) begin
                    assert (!u_ingress.fill_pend_reg || age_ring[u_ingress.fill_slot_reg] < age_ring[i]);
                end
            end

            // Sizes of the smallest code in the copy and the output
            assert (copy_phase == COPY_IDLE || (u_egress.copy_zdiv_reg == 4'd1 && u_egress.copy_qlast_reg == 5'd3
                                                && u_egress.copy_blast_reg == 6'd0 && u_egress.copy_t_reg == 3'd0));
            assert (copy_phase == COPY_IDLE || copy_phase == COPY_FINISH || u_egress.copy_blk_reg == 6'd0);
            assert (copy_phase != COPY_ISSUE || u_egress.copy_q_reg <= 5'd3);
            assert (out_phase != OUT_BITS || (u_egress.last_ix_reg == 9'd0 && (u_egress.loaded_reg || u_egress.load_ix_reg == 9'd0)));
        end
    end
`endif
`endif

endmodule
