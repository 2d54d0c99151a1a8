// Frame flow testbench

`include "srg_defs.vh"

module tb_flow;

    localparam int SLOTS      = `SRG_SLOTS;
    localparam int LANES      = `SRG_LANES;
    localparam int DM_WORDS   = `SRG_NMAX / `SRG_LANES;
    localparam int MAX_FRAMES = 1024;
    localparam int MAX_ENT    = 256;
    localparam int WATCHDOG   = 2000000;

    // Clock and reset
    logic clk;
    logic rst_n;
    int   cycle;

    initial begin
        clk = 1'b0;
        forever #1 clk = ~clk;
    end

    // Test control
    string test_name;
    int    seed;
    int    errors;
    int    checks;

    // Device signals
    logic                              sym_tvalid;
    logic                              sym_tready;
    logic [15:0]                       sym_tdata;
    logic                              sym_tlast;
    logic                              desc_tvalid;
    logic                              desc_tready;
    logic [`SRG_DESC_W-1:0]            desc_tdata;
    logic                              bits_tvalid;
    logic                              bits_tready;
    logic [31:0]                       bits_tdata;
    logic                              bits_tlast;
    logic                              stat_tvalid;
    logic                              stat_tready;
    logic [`SRG_STAT_W-1:0]            stat_tdata;

    logic                              ctrl_enable;
    logic                              ctrl_flush;
    logic                              ctrl_abort;
    logic [3:0]                        code_valid;
    logic [3:0]                        isi_valid;
    logic [4*`SRG_HDR_W-1:0]           code_hdr_flat;
    logic [4*`SRG_TAPS_W-1:0]          isi_taps_flat;
    logic [4*`SRG_EXTRA_W-1:0]         isi_extra_flat;
    logic [4*`SRG_EST_CTRL_W-1:0]      isi_est_flat;
    logic [`SRG_PILOT_SEQ_W-1:0]       pilot_seq_cfg;
    logic                              prof_rd_en;
    logic [1:0]                        prof_rd_sel;
    logic [`SRG_ENT_ADDR_W-1:0]        prof_rd_addr;
    logic [`SRG_ENT_W-1:0]             prof_rd_data;
    logic                              copy_busy;
    logic [1:0]                        copy_code_sel;
    logic                              idle;
    logic [SLOTS-1:0]                  slots_busy;
    logic                              ev_admit;
    logic                              ev_stat_valid;
    logic [`SRG_RES_W-1:0]             ev_stat_result;
    logic                              ev_stat_converged;
    logic [5:0]                        ev_stat_iters;

    logic [SLOTS*`SRG_DESC_W-1:0]      slot_desc_flat;
    logic [SLOTS*`SRG_HDR_W-1:0]       slot_hdr_flat;
    logic [SLOTS*`SRG_TAPS_W-1:0]      slot_taps_flat;
    logic [SLOTS*`SRG_EXTRA_W-1:0]     slot_extra_flat;
    logic [SLOTS-1:0]                  slot_psk8_flat;

    logic                              in_admit_valid;
    logic [`SRG_SLOT_ID_W-1:0]         in_admit_slot;
    logic                              in_fill_valid;
    logic [`SRG_SLOT_ID_W-1:0]         in_fill_slot;
    logic                              in_rej_valid;
    logic [`SRG_SLOT_ID_W-1:0]         in_rej_slot;
    logic [`SRG_RES_W-1:0]             in_rej_result;
    logic                              lp_done_valid;
    logic [`SRG_SLOT_ID_W-1:0]         lp_done_slot;
    logic                              lp_done_ctx;
    logic                              lp_done_converged;
    logic [3:0]                        lp_done_outer;
    logic [2:0]                        lp_done_inner;
    logic [`SRG_UNSAT_W-1:0]           lp_done_unsat;
    logic                              eg_ctx_release_valid;
    logic                              eg_ctx_release_ctx;
    logic                              eg_release_valid;
    logic [`SRG_SLOT_ID_W-1:0]         eg_release_slot;

    logic                              eq_start;
    logic [`SRG_SLOT_ID_W-1:0]         eq_slot;
    logic                              eq_ctx;
    logic                              eq_first_pass;
    logic                              eq_abort;
    logic                              eq_done;
    logic                              eq_busy;

    logic                              dec_start;
    logic [`SRG_SLOT_ID_W-1:0]         dec_slot;
    logic                              dec_ctx;
    logic                              dec_first_pass;
    logic                              dec_final_pass;
    logic [2:0]                        dec_iters;
    logic                              dec_abort;
    logic                              dec_done;
    logic                              dec_busy;
    logic                              dec_stop;
    logic                              dec_stop_prev;
    logic [2:0]                        dec_stop_iter;
    logic [`SRG_UNSAT_W-1:0]           dec_unsat;

    logic                              eq_sym_rd_en;
    logic [`SRG_SLOT_ADDR_W-1:0]       eq_sym_rd_addr;
    logic [`SRG_SLOT_DATA_W-1:0]       eq_sym_rd_data;
    logic [`SRG_SLOT_ID_W-1:0]         eg_wr_slot;
    logic [`SRG_SLOT_ID_W-1:0]         eg_rd_slot;
    logic                              eg_slot_wr_en;
    logic [`SRG_SLOT_ADDR_W-1:0]       eg_slot_wr_addr;
    logic [`SRG_SLOT_DATA_W-1:0]       eg_slot_wr_data;
    logic                              eg_slot_rd_en;
    logic [`SRG_SLOT_ADDR_W-1:0]       eg_slot_rd_addr;
    logic [`SRG_SLOT_DATA_W-1:0]       eg_slot_rd_data;
    logic                              snap_rd_en;
    logic [`SRG_ENT_ADDR_W-1:0]        snap_rd_addr;
    logic [`SRG_ENT_W-1:0]             snap_rd_data;
    logic                              eg_dm_rd_en;
    logic                              eg_dm_rd_ctx;
    logic [`SRG_DM_ADDR_W-1:0]         eg_dm_rd_addr;
    logic [`SRG_LANES-1:0]             eg_dm_rd_data;

    // Pilot samples and the estimator stand-in
    logic                              pilot_valid;
    logic                              pilot_first;
    logic                              pilot_last;
    logic [15:0]                       pilot_data;
    logic [`SRG_PILOT_SEQ_W-1:0]       pilot_seq;
    logic [1:0]                        pilot_periods;
    logic [1:0]                        pilot_mode;
    logic [`SRG_SLOT_ID_W-1:0]         pilot_slot;
    logic [15:0]                       pilot_tag;
    logic                              est_valid;
    logic [`SRG_SLOT_ID_W-1:0]         est_slot;
    logic [1:0]                        est_mode;
    logic [`SRG_TAPS*16-1:0]           est_taps;
    logic [`SRG_EXTRA_W-1:0]           est_extra;

    assign pilot_seq_cfg = `SRG_PILOT_SEQ_RESET;

    // Units under test
    srg_ingress u_ingress (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_axis_sym_tvalid (sym_tvalid),
        .s_axis_sym_tready (sym_tready),
        .s_axis_sym_tdata  (sym_tdata),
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
        .slot_psk8_flat    (slot_psk8_flat),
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
        .est_slot          (est_slot),
        .est_mode          (est_mode),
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

    // Error reporting
    function automatic void fail(string what);
        errors++;
        if (errors <= 20) begin
            $display("[%0d] ERROR %s", cycle, what);
        end
    endfunction

    function automatic void check(bit ok, string what);
        checks++;
        if (!ok) begin
            fail(what);
        end
    endfunction

    // Pseudo-random data from a key
    function automatic logic [31:0] mix(logic [31:0] key);
        logic [31:0] x;
        x = key ^ 32'h9E37_79B9;
        x = x ^ (x >> 16);
        x = x * 32'h7FEB_352D;
        x = x ^ (x >> 15);
        x = x * 32'h846C_A68B;
        x = x ^ (x >> 16);
        return x;
    endfunction

    function automatic logic [15:0] sample_of(int frame, int index);
        return mix(frame * 65536 + index + 32'h1000_0000)[15:0];
    endfunction

    function automatic logic [15:0] pilot_of(int frame, int index);
        return mix(frame * 65536 + index + 32'h4000_0000)[15:0];
    endfunction

    function automatic logic bit_of(int frame, int index);
        return mix(frame * 65536 + index + 32'h2000_0000)[7];
    endfunction

    // Resident profiles, as the registers would hold them
    logic [`SRG_HDR_W-1:0]   prof_hdr [4];
    logic [`SRG_TAPS_W-1:0]  prof_taps[4];
    logic [`SRG_EXTRA_W-1:0] prof_extra[4];
    logic [`SRG_ENT_W-1:0]   prof_ent [4][MAX_ENT];
    logic [`SRG_EST_CTRL_W-1:0] prof_est [4];

    always_comb begin
        for (int p = 0; p < 4; p++) begin
            code_hdr_flat[p*`SRG_HDR_W +: `SRG_HDR_W]   = prof_hdr[p];
            isi_taps_flat[p*`SRG_TAPS_W +: `SRG_TAPS_W] = prof_taps[p];
            isi_extra_flat[p*`SRG_EXTRA_W +: `SRG_EXTRA_W] = prof_extra[p];
            isi_est_flat[p*`SRG_EST_CTRL_W +: `SRG_EST_CTRL_W] = prof_est[p];
        end
    end

    // Preamble length of an estimation control, 0 with estimation off
    function automatic int pilot_len(logic [`SRG_EST_CTRL_W-1:0] est);
        if (est[`SRG_EST_MODE] == `SRG_EST_OFF) begin
            return 0;
        end
        return `SRG_PILOT_PREFIX + (`SRG_PILOT_PERIOD << est[`SRG_EST_PERIODS]);
    endfunction

    function automatic logic [31:0] make_hdr(int zdiv, int nb, int mb, int nent);
        logic [31:0] h;
        h = '0;
        h[`SRG_HDR_ZDIV]  = zdiv;
        h[`SRG_HDR_NB]    = nb;
        h[`SRG_HDR_MB]    = mb;
        h[`SRG_HDR_ILV]   = 0;
        h[`SRG_HDR_SCALE] = 16;
        h[`SRG_HDR_NENT]  = nent;
        return h;
    endfunction

    task automatic set_profile(int p, int zdiv, int nb, int mb, int nent);
        prof_hdr[p]  = make_hdr(zdiv, nb, mb, nent);
        prof_taps[p] = {$urandom, $urandom};
        // Derive the extra taps by hashing the taps, which draws no random number
        prof_extra[p] = {mix(prof_taps[p][63:32] + 32'h3000_0000), mix(prof_taps[p][31:0] + 32'h3000_0000)};
        for (int e = 0; e < MAX_ENT; e++) begin
            prof_ent[p][e] = $urandom;
        end
    endtask

    // Profile entry port, one cycle
    always @(posedge clk) begin
        if (prof_rd_en) begin
            prof_rd_data <= prof_ent[prof_rd_sel][prof_rd_addr];
        end
    end

    // Frame plans
    int          f_code     [MAX_FRAMES];
    int          f_isi      [MAX_FRAMES];
    int          f_outer    [MAX_FRAMES];
    int          f_inner    [MAX_FRAMES];
    int          f_len      [MAX_FRAMES];
    int          f_len_mode [MAX_FRAMES];
    int          f_stop_pass[MAX_FRAMES];
    bit          f_stop_prev[MAX_FRAMES];
    int          f_stop_iter[MAX_FRAMES];
    int          f_unsat    [MAX_FRAMES];
    logic [15:0] f_tag      [MAX_FRAMES];
    int          f_pre      [MAX_FRAMES];

    // What each frame took at acceptance
    logic [31:0] a_hdr      [MAX_FRAMES];
    logic [63:0] a_taps     [MAX_FRAMES];
    logic [63:0] a_extra    [MAX_FRAMES];
    logic [14:0] a_ent      [MAX_FRAMES][MAX_ENT];
    int          a_result   [MAX_FRAMES];
    bit          a_aborted  [MAX_FRAMES];
    int          a_slot     [MAX_FRAMES];
    int          a_ctx      [MAX_FRAMES];
    int          a_eq_pass  [MAX_FRAMES];
    int          a_dec_pass [MAX_FRAMES];
    int          a_phase    [MAX_FRAMES];
    int          a_ready_at [MAX_FRAMES];
    bit          a_in_loop  [MAX_FRAMES];
    bit          a_filled   [MAX_FRAMES];
    logic [`SRG_EST_CTRL_W-1:0] a_est [MAX_FRAMES];

    localparam int PH_NONE = 0;
    localparam int PH_EQ   = 1;
    localparam int PH_DEC  = 2;
    localparam int PH_END  = 3;

    int n_frames;
    int frame_base;
    int flip_mod_pml;
    int n_psk8_fill [16];
    int n_psk8_short[2];
    int n_psk8_long [2];
    int n_desc_sent;
    int n_samp_sent;
    int n_accepted;
    int n_admitted;
    int n_out;
    int desc_limit;
    int samp_limit;
    int desc_gap_pct;
    int samp_gap_pct;
    int bits_stall_pct;
    int stat_stall_pct;
    bit bits_hold;
    bit stat_hold;
    int slot_frame[SLOTS];

    // Data samples S of a frame as the interface defines them: N/2 in QPSK,
    // ceil(N/3) in 8PSK, from the header and the estimation control
    function automatic int frame_s(logic [31:0] hdr, logic [`SRG_EST_CTRL_W-1:0] est);
        int n;
        n = hdr[`SRG_HDR_NB] * hdr[`SRG_HDR_ZDIV] * 32;
        if (est[`SRG_EST_MOD] == `SRG_MOD_8PSK) begin
            return (n + 2) / 3;
        end
        return n / 2;
    endfunction

    // Length modes
    localparam int LEN_EXACT = 0;
    localparam int LEN_SHORT = 1;
    localparam int LEN_LONG  = 2;
    localparam int LEN_ONE   = 3;
    localparam int LEN_PILOT = 4;
    localparam int LEN_LAST  = 5;
    localparam int LEN_DATA  = 6;
    localparam int LEN_MINUS = 7;
    localparam int LEN_PLUS  = 8;

    // Add a frame; its length follows the profile it names now
    task automatic add_frame(int code, int isi, int len_mode, int outer, int inner, int stop_pass, bit stop_prev, int stop_iter);
        int f;
        int s;
        f              = n_frames;
        n_frames++;
        f_code[f]      = code;
        f_isi[f]       = isi;
        f_outer[f]     = outer;
        f_inner[f]     = inner;
        f_len_mode[f]  = len_mode;
        f_stop_pass[f] = stop_pass;
        f_stop_prev[f] = stop_prev;
        f_stop_iter[f] = stop_iter;
        f_unsat[f]     = $urandom_range(1, 8191);
        f_tag[f]       = mix(f + 32'h3000_0000)[15:0];
        f_pre[f]       = pilot_len(prof_est[isi]);
        s              = f_pre[f] + frame_s(prof_hdr[code], prof_est[isi]);
        case (len_mode)
            LEN_SHORT: f_len[f] = $urandom_range(1, s - 1);
            LEN_LONG:  f_len[f] = s + $urandom_range(1, 40);
            LEN_ONE:   f_len[f] = 1;
            LEN_PILOT: f_len[f] = $urandom_range(1, f_pre[f] - 1);
            LEN_LAST:  f_len[f] = f_pre[f];
            LEN_DATA:  f_len[f] = f_pre[f] + 1;
            LEN_MINUS: f_len[f] = s - 1;
            LEN_PLUS:  f_len[f] = s + 1;
            default:   f_len[f] = s;
        endcase
    endtask

    task automatic add_random_frame(int bad_pct);
        int code;
        int isi;
        int mode;
        int outer;
        int inner;
        int stop_pass;
        int roll;
        code  = $urandom_range(0, 3);
        isi   = $urandom_range(0, 3);
        outer = $urandom_range(0, 3);
        inner = $urandom_range(0, 3);
        roll  = $urandom_range(0, 99);
        mode  = LEN_EXACT;
        if (roll < bad_pct) begin
            mode = $urandom_range(LEN_SHORT, LEN_LONG);
        end
        stop_pass = $urandom_range(0, outer + 1);
        add_frame(code, isi, mode, outer, inner, stop_pass, (stop_pass > 1) && $urandom_range(0, 1), $urandom_range(1, inner + 1));
    endtask

    // Descriptor driver
    always @(posedge clk) begin
        if (!rst_n) begin
            desc_tvalid <= 1'b0;
        end else begin
            if (desc_tvalid && desc_tready) begin
                desc_tvalid <= 1'b0;
                n_desc_sent++;
            end
            if ((!desc_tvalid || desc_tready) && (frame_base + n_desc_sent + (desc_tvalid && desc_tready ? 0 : 0)) < desc_limit) begin
                if (frame_base + n_desc_sent < n_frames && $urandom_range(0, 99) >= desc_gap_pct) begin
                    int f;
                    f = frame_base + n_desc_sent;
                    desc_tvalid <= 1'b1;
                    desc_tdata  <= {26'($urandom), 2'(f_inner[f]), 1'($urandom), 3'(f_outer[f]), 8'($urandom), 2'($urandom), 2'(f_isi[f]), 2'($urandom), 2'(f_code[f]), f_tag[f]};
                end
            end
        end
    end

    // Sample driver
    int samp_ix;

    always @(posedge clk) begin
        if (!rst_n) begin
            sym_tvalid <= 1'b0;
            samp_ix    = 0;
        end else begin
            if (sym_tvalid && sym_tready) begin
                sym_tvalid <= 1'b0;
                samp_ix++;
                if (sym_tlast) begin
                    n_samp_sent++;
                    samp_ix = 0;
                end
            end
            if (!sym_tvalid || sym_tready) begin
                if (frame_base + n_samp_sent < n_frames && frame_base + n_samp_sent < samp_limit && $urandom_range(0, 99) >= samp_gap_pct) begin
                    int f;
                    f = frame_base + n_samp_sent;
                    sym_tvalid <= 1'b1;
                    sym_tdata  <= (samp_ix < f_pre[f]) ? pilot_of(f, samp_ix) : sample_of(f, samp_ix - f_pre[f]);
                    sym_tlast  <= (samp_ix == f_len[f] - 1);
                end
            end
        end
    end

    // Acceptance monitor
    always @(posedge clk) begin
        if (rst_n && desc_tvalid && desc_tready) begin
            int f;
            int code;
            int isi;
            int s;
            f        = frame_base + n_accepted;
            code     = desc_tdata[`SRG_DESC_CODE];
            isi      = desc_tdata[`SRG_DESC_ISI];
            n_accepted++;
            check(!ctrl_abort && ctrl_enable && !ctrl_flush, "descriptor taken while acceptance is off");
            check(desc_tdata[`SRG_DESC_TAG] == f_tag[f], "descriptor order");
            a_hdr[f]  = prof_hdr[code];
            a_taps[f] = prof_taps[isi];
            a_extra[f] = prof_extra[isi];
            a_est[f]   = prof_est[isi];
            for (int e = 0; e < MAX_ENT; e++) begin
                a_ent[f][e] = prof_ent[code][e];
            end
            s = pilot_len(a_est[f]) + frame_s(a_hdr[f], a_est[f]);
            if (!code_valid[code]) begin
                a_result[f] = 1;
            end else if (!isi_valid[isi]) begin
                a_result[f] = 2;
            end else if (f_len[f] < s) begin
                a_result[f] = 3;
            end else if (f_len[f] > s) begin
                a_result[f] = 4;
            end else begin
                a_result[f] = 0;
            end
            a_aborted[f]  = 1'b0;
            a_eq_pass[f]  = 0;
            a_dec_pass[f] = 0;
            a_phase[f]    = PH_NONE;
            a_in_loop[f]  = 1'b0;
            a_filled[f]   = 1'b0;
            a_ctx[f]      = -1;
        end
    end

    // Pilot sample monitor and estimator stand-in state
    //
    // Their processes come last in the file, so the processes above keep
    // the random streams they had before the preamble was added.
    int pilot_frame;
    int pilot_ix;
    int n_pilot_last;
    int n_est_written;
    int n_rej_after_est;
    int est_last_cycle;
    int est_last_slot;

    logic [1:0]                est_pipe_valid;
    logic [`SRG_SLOT_ID_W-1:0] est_pipe_slot[2];
    logic [1:0]                est_pipe_mode[2];
    logic [15:0]               est_pipe_tag [2];

    // Slot allocation and hand-off monitor
    always @(posedge clk) begin
        if (rst_n) begin
            if (in_admit_valid) begin
                int f;
                f = frame_base + n_admitted;
                n_admitted++;
                check(in_admit_slot == (n_admitted - 1) % SLOTS, "slots are taken round robin");
                slot_frame[in_admit_slot] = f;
                a_slot[f]                 = in_admit_slot;
            end
            if (in_fill_valid) begin
                int f;
                f = slot_frame[in_fill_slot];
                check(a_result[f] == 0 && !a_aborted[f], $sformatf("fill of frame %0d with result %0d", f, a_result[f]));
                a_in_loop[f]  = 1'b1;
                a_filled[f]   = 1'b1;
                a_phase[f]    = PH_EQ;
                a_ready_at[f] = cycle + 1;
            end
            if (in_rej_valid) begin
                int f;
                f = slot_frame[in_rej_slot];
                check(in_rej_result == a_result[f] && !a_aborted[f], $sformatf("rejection of frame %0d: %0d, expected %0d", f, in_rej_result, a_result[f]));
            end
        end
    end

    // Scheduling check: no older frame waits for a unit that a younger one gets
    function automatic void check_order(int f, int phase);
        for (int g = frame_base; g < f; g++) begin
            if (a_in_loop[g] && !a_aborted[g] && a_phase[g] == phase && a_ready_at[g] <= cycle - 3) begin
                fail($sformatf("frame %0d started ahead of older frame %0d", f, g));
            end
        end
        checks++;
    endfunction

    // Equalizer stand-in
    int                         eq_frame;
    int                         eq_left;
    int                         eq_words;
    int                         eq_rd_ix;
    int                         eq_tail;
    bit                         eq_running;
    bit                         eq_just_done;
    bit                         eq_abort_due;
    int                         eq_ret_addr[3];
    bit                         eq_ret_valid[3];
    logic [`SRG_SLOT_ID_W-1:0]  eq_hold_slot;
    logic                       eq_hold_ctx;
    logic                       eq_hold_first;
    int                         eq_min_delay;
    int                         eq_tail_max;
    int                         eq_max_delay;

    always @(posedge clk) begin
        if (!rst_n) begin
            eq_done        <= 1'b0;
            eq_busy        <= 1'b0;
            eq_sym_rd_en   <= 1'b0;
            eq_running     = 1'b0;
            eq_abort_due   = 1'b0;
            eq_tail        = 0;
            eq_ret_valid   = '{default: 1'b0};
        end else begin
            eq_done      <= 1'b0;
            eq_sym_rd_en <= 1'b0;
            eq_just_done = eq_done;

            // Check the returned sample words
            if (eq_ret_valid[2] && eq_running) begin
                logic [255:0] want;
                // Samples after S in the last word of an 8PSK frame are zero
                for (int k = 0; k < 16; k++) begin
                    int ix;
                    ix = eq_ret_addr[2] * 16 + k;
                    want[16*k +: 16] = (ix < frame_s(a_hdr[eq_frame], a_est[eq_frame])) ? sample_of(eq_frame, ix) : 16'd0;
                end
                check(eq_sym_rd_data == want, $sformatf("sample word %0d of frame %0d", eq_ret_addr[2], eq_frame));
            end
            eq_ret_valid[2] = eq_ret_valid[1];
            eq_ret_addr[2]  = eq_ret_addr[1];
            eq_ret_valid[1] = eq_ret_valid[0];
            eq_ret_addr[1]  = eq_ret_addr[0];
            eq_ret_valid[0] = 1'b0;

            if (eq_abort_due) begin
                check(eq_abort, "equalizer started in an abort cycle and then aborted");
                eq_abort_due = 1'b0;
            end
            if (eq_abort) begin
                check(eq_running || eq_just_done, "equalizer abort without a pass");
                eq_running = 1'b0;
                eq_tail    = $urandom_range(1, 4);
            end else if (eq_running) begin
                check(eq_slot == eq_hold_slot && eq_ctx == eq_hold_ctx && eq_first_pass == eq_hold_first, "equalizer pass inputs held");
                if (eq_rd_ix < eq_words) begin
                    eq_sym_rd_en    <= 1'b1;
                    eq_sym_rd_addr  <= eq_rd_ix;
                    eq_ret_valid[0] = 1'b1;
                    eq_ret_addr[0]  = eq_rd_ix;
                    eq_rd_ix++;
                end else if (eq_left > 0) begin
                    eq_left--;
                end else if (!eq_ret_valid[1] && !eq_ret_valid[2]) begin
                    eq_done    <= 1'b1;
                    eq_running = 1'b0;
                    eq_tail    = $urandom_range(0, eq_tail_max);
                    a_phase[eq_frame]    = PH_DEC;
                    a_ready_at[eq_frame] = cycle + 1;
                end
            end else if (eq_tail > 0) begin
                eq_tail--;
                if (eq_tail == 0) begin
                    eq_busy <= 1'b0;
                end
            end else begin
                eq_busy <= 1'b0;
            end

            if (eq_start) begin
                int f;
                f = slot_frame[eq_slot];
                check(!eq_running && !eq_busy, "equalizer started while busy");
                eq_abort_due = ctrl_abort;
                check_order(f, PH_EQ);
                check(a_phase[f] == PH_EQ && a_in_loop[f], $sformatf("frame %0d equalizer pass out of turn", f));
                a_eq_pass[f]++;
                check(eq_first_pass == (a_eq_pass[f] == 1), "equalizer first pass flag");
                if (a_ctx[f] < 0) begin
                    a_ctx[f] = eq_ctx;
                end
                check(a_ctx[f] == eq_ctx, "frame keeps its context");
                check(slot_hdr_flat[eq_slot*32 +: 32] == a_hdr[f], $sformatf("header snapshot of frame %0d", f));
                check(slot_taps_flat[eq_slot*64 +: 16*`SRG_TAPS] == a_taps[f][16*`SRG_TAPS-1:0], "taps snapshot");
                check(slot_extra_flat[eq_slot*64 +: 64] == a_extra[f], "extra taps snapshot");
                check(slot_desc_flat[eq_slot*64 +: 16] == f_tag[f], "descriptor snapshot");
                check(slot_psk8_flat[eq_slot] == a_est[f][`SRG_EST_MOD], $sformatf("modulation snapshot of frame %0d", f));
                a_phase[f]    = PH_NONE;
                eq_frame      = f;
                eq_running    = 1'b1;
                eq_hold_slot  = eq_slot;
                eq_hold_ctx   = eq_ctx;
                eq_hold_first = eq_first_pass;
                eq_words      = eq_first_pass ? (frame_s(a_hdr[f], a_est[f]) + 15) / 16 : 0;
                eq_rd_ix      = 0;
                eq_left       = $urandom_range(eq_min_delay, eq_max_delay);
                eq_busy       <= 1'b1;
            end
        end
    end

    // Decision memories of the two contexts
    logic [LANES-1:0] dm[2][DM_WORDS];
    logic [LANES-1:0] dm_ret[2];
    bit               ctx_held[2];

    task automatic write_decisions(int c, int f);
        int zdiv;
        int nb;
        int z;
        int k;
        zdiv = a_hdr[f][`SRG_HDR_ZDIV];
        nb   = a_hdr[f][`SRG_HDR_NB];
        z    = 32 * zdiv;
        k    = z / LANES;
        for (int b = 0; b < nb; b++) begin
            for (int q = 0; q < k; q++) begin
                for (int p = 0; p < LANES; p++) begin
                    dm[c][b*k+q][p] = bit_of(f, b * z + q + k * p);
                end
            end
        end
    endtask

    always @(posedge clk) begin
        dm_ret[1] <= dm_ret[0];
        if (eg_dm_rd_en) begin
            dm_ret[0] <= dm[eg_dm_rd_ctx][eg_dm_rd_addr];
        end else begin
            dm_ret[0] <= 'x;
        end
    end

    assign eg_dm_rd_data = dm_ret[1];

    // Decoder stand-in
    int                         dec_frame;
    int                         dec_left;
    int                         dec_ents;
    int                         dec_rd_ix;
    int                         dec_tail;
    bit                         dec_running;
    bit                         dec_just_done;
    bit                         dec_abort_due;
    int                         dec_ret_addr[2];
    bit                         dec_ret_valid[2];
    logic [`SRG_SLOT_ID_W-1:0]  dec_hold_slot;
    logic                       dec_hold_ctx;
    int                         dec_min_delay;
    int                         dec_tail_max;
    int                         dec_max_delay;

    always @(posedge clk) begin
        if (!rst_n) begin
            dec_done      <= 1'b0;
            dec_busy      <= 1'b0;
            snap_rd_en    <= 1'b0;
            dec_running   = 1'b0;
            dec_abort_due = 1'b0;
            dec_tail      = 0;
            dec_ret_valid = '{default: 1'b0};
            ctx_held      = '{default: 1'b0};
        end else begin
            dec_done   <= 1'b0;
            snap_rd_en <= 1'b0;
            dec_just_done = dec_done;

            // Check the returned snapshot entries
            if (dec_ret_valid[1] && dec_running) begin
                check(snap_rd_data == a_ent[dec_frame][dec_ret_addr[1]], $sformatf("snapshot entry %0d of frame %0d", dec_ret_addr[1], dec_frame));
            end
            dec_ret_valid[1] = dec_ret_valid[0];
            dec_ret_addr[1]  = dec_ret_addr[0];
            dec_ret_valid[0] = 1'b0;

            if (dec_abort_due) begin
                check(dec_abort, "decoder started in an abort cycle and then aborted");
                dec_abort_due = 1'b0;
            end
            if (dec_abort) begin
                check(dec_running || dec_just_done, "decoder abort without a pass");
                dec_running = 1'b0;
                dec_tail    = $urandom_range(1, 4);
            end else if (dec_running) begin
                check(dec_slot == dec_hold_slot && dec_ctx == dec_hold_ctx, "decoder pass inputs held");
                if (dec_rd_ix < dec_ents) begin
                    snap_rd_en    <= 1'b1;
                    snap_rd_addr  <= dec_rd_ix;
                    dec_ret_valid[0] = 1'b1;
                    dec_ret_addr[0]  = dec_rd_ix;
                    dec_rd_ix++;
                end else if (dec_left > 0 || dec_ret_valid[1]) begin
                    if (dec_left > 0) begin
                        dec_left--;
                    end
                end else begin
                    int  f;
                    int  p;
                    bit  stop;
                    f    = dec_frame;
                    p    = a_dec_pass[f];
                    stop = (f_stop_pass[f] == p);
                    dec_done      <= 1'b1;
                    dec_stop      <= stop;
                    dec_stop_prev <= stop && f_stop_prev[f];
                    dec_stop_iter <= stop ? f_stop_iter[f] : $urandom_range(1, 4);
                    dec_unsat     <= (p == f_outer[f] + 1) ? f_unsat[f] : $urandom;
                    write_decisions(dec_hold_ctx, f);
                    dec_running = 1'b0;
                    dec_tail    = $urandom_range(0, dec_tail_max);
                    if (stop || p == f_outer[f] + 1) begin
                        a_phase[f]   = PH_END;
                        a_in_loop[f] = 1'b0;
                        if (!ctrl_abort) begin
                            ctx_held[dec_hold_ctx] = 1'b1;
                        end
                    end else begin
                        a_phase[f]    = PH_EQ;
                        a_ready_at[f] = cycle + 1;
                    end
                end
            end else if (dec_tail > 0) begin
                dec_tail--;
                if (dec_tail == 0) begin
                    dec_busy <= 1'b0;
                end
            end else begin
                dec_busy <= 1'b0;
            end

            if (dec_start) begin
                int f;
                f = slot_frame[dec_slot];
                check(!dec_running && !dec_busy, "decoder started while busy");
                dec_abort_due = ctrl_abort;
                check_order(f, PH_DEC);
                check(a_phase[f] == PH_DEC && a_in_loop[f], $sformatf("frame %0d decoder pass out of turn", f));
                a_dec_pass[f]++;
                check(a_dec_pass[f] == a_eq_pass[f], "passes alternate");
                check(dec_first_pass == (a_dec_pass[f] == 1), "decoder first pass flag");
                check(dec_final_pass == (a_dec_pass[f] == f_outer[f] + 1), "decoder final pass flag");
                check(dec_iters == f_inner[f], "decoder iterations");
                check(a_ctx[f] == dec_ctx, "decoder context");
                a_phase[f]    = PH_NONE;
                dec_frame     = f;
                dec_running   = 1'b1;
                dec_hold_slot = dec_slot;
                dec_hold_ctx  = dec_ctx;
                dec_ents      = dec_first_pass ? a_hdr[f][`SRG_HDR_NENT] : 0;
                dec_rd_ix     = 0;
                dec_left      = $urandom_range(dec_min_delay, dec_max_delay);
                dec_busy      <= 1'b1;
            end
        end
    end

    // Context release: scribble the memory so a late read shows
    always @(posedge clk) begin
        if (rst_n && ctrl_abort) begin
            ctx_held = '{default: 1'b0};
        end
        if (rst_n && eg_ctx_release_valid && !ctrl_abort) begin
            check(ctx_held[eg_ctx_release_ctx], "release of a context that holds no frame");
            ctx_held[eg_ctx_release_ctx] = 1'b0;
            for (int w = 0; w < DM_WORDS; w++) begin
                dm[eg_ctx_release_ctx][w] = $urandom;
            end
        end
        if (rst_n && eg_dm_rd_en) begin
            check(ctx_held[eg_dm_rd_ctx] || ctrl_abort, "decision read of a context that holds no frame");
        end
    end

    // Expected status word
    function automatic logic [63:0] expected_stat(int f);
        logic [63:0] w;
        int          o;
        int          i;
        w = '0;
        w[`SRG_STAT_TAG] = f_tag[f];
        if (a_aborted[f]) begin
            w[`SRG_STAT_RESULT] = 5;
        end else begin
            w[`SRG_STAT_RESULT] = a_result[f];
            if (a_result[f] == 0) begin
                o = f_outer[f] + 1;
                i = f_inner[f] + 1;
                if (f_stop_pass[f] >= 1 && f_stop_pass[f] <= o) begin
                    w[`SRG_STAT_CONVERGED] = 1'b1;
                    w[`SRG_STAT_OUTER]     = f_stop_prev[f] ? f_stop_pass[f] - 1 : f_stop_pass[f];
                    w[`SRG_STAT_INNER]     = f_stop_iter[f];
                end else begin
                    w[`SRG_STAT_OUTER]     = o;
                    w[`SRG_STAT_INNER]     = i;
                    w[`SRG_STAT_UNSAT]     = f_unsat[f];
                end
            end
        end
        return w;
    endfunction

    function automatic int info_words(int f);
        return (a_hdr[f][`SRG_HDR_NB] - a_hdr[f][`SRG_HDR_MB]) * a_hdr[f][`SRG_HDR_ZDIV];
    endfunction

    // States met by aborts
    localparam int AB_OWED     = 0;
    localparam int AB_RECEIVE  = 1;
    localparam int AB_WAIT     = 2;
    localparam int AB_EQ       = 3;
    localparam int AB_DEC      = 4;
    localparam int AB_COPY     = 5;
    localparam int AB_REJECTED = 6;
    localparam int AB_COMMIT   = 7;
    localparam int AB_STATES   = 8;

    int abort_seen[AB_STATES];
    bit ctx_held_q[2];

    // Held contexts as they stood before this edge
    always @(posedge clk) begin
        ctx_held_q <= ctx_held;
    end

    function automatic void note_abort(int head);
        int samp_frame;
        samp_frame = frame_base + n_samp_sent;
        for (int g = head; g < frame_base + n_accepted; g++) begin
            if (g > samp_frame || (g == samp_frame && samp_ix == 0)) begin
                abort_seen[AB_OWED]++;
            end else if (g == samp_frame) begin
                abort_seen[AB_RECEIVE]++;
            end else if (a_result[g] != 0) begin
                abort_seen[AB_REJECTED]++;
            end else if (a_filled[g] && a_in_loop[g] && a_phase[g] == PH_NONE) begin
                abort_seen[AB_EQ + (a_dec_pass[g] == a_eq_pass[g] ? 1 : 0)]++;
            end else if (a_filled[g] && a_in_loop[g]) begin
                abort_seen[AB_WAIT]++;
            end
        end
        if (ctx_held_q[0] || ctx_held_q[1]) begin
            abort_seen[AB_COPY]++;
        end
        if (out_presented || bits_tvalid || stat_tvalid) begin
            abort_seen[AB_COMMIT]++;
        end
    endfunction

    // Output sinks and checks
    int           out_word;
    bit           out_presented;
    bit           bits_wait;
    logic [31:0]  bits_last_data;
    logic         bits_last_last;
    bit           stat_wait;
    logic [63:0]  stat_last_data;
    logic [63:0]  stat_sent;
    bit           ev_due;
    int           n_bits_words;
    int           n_decoded;
    int           n_aborted;
    int           n_rejected;

    always @(posedge clk) begin
        if (!rst_n) begin
            bits_tready <= 1'b0;
            stat_tready <= 1'b0;
            bits_wait   = 1'b0;
            stat_wait   = 1'b0;
            ev_due      = 1'b0;
        end else begin
            int f;
            f = frame_base + n_out;

            // Stability under backpressure
            if (bits_wait) begin
                check(bits_tvalid && bits_tdata == bits_last_data && bits_tlast == bits_last_last, "bits word held while not ready");
            end
            if (stat_wait) begin
                check(stat_tvalid && stat_tdata == stat_last_data, "status word held while not ready");
            end
            bits_wait      = bits_tvalid && !bits_tready;
            bits_last_data = bits_tdata;
            bits_last_last = bits_tlast;
            stat_wait      = stat_tvalid && !stat_tready;
            stat_last_data = stat_tdata;

            // Commit point of the head frame
            if (ctrl_abort) begin
                note_abort(f);
                for (int g = f; g < frame_base + n_accepted; g++) begin
                    if (!(g == f && (out_presented || bits_tvalid || stat_tvalid))) begin
                        a_aborted[g] = 1'b1;
                    end
                end
            end
            if (bits_tvalid || stat_tvalid) begin
                out_presented = 1'b1;
            end

            // Bits words
            if (bits_tvalid && bits_tready) begin
                logic [31:0] want;
                check(f < frame_base + n_accepted, "bits word with no frame");
                check(!a_aborted[f] && a_result[f] == 0, $sformatf("bits word of frame %0d without bits", f));
                for (int r = 0; r < 32; r++) begin
                    want[r] = bit_of(f, 32 * out_word + r);
                end
                check(bits_tdata == want, $sformatf("bits word %0d of frame %0d: %h, expected %h", out_word, f, bits_tdata, want));
                check(bits_tlast == (out_word == info_words(f) - 1), $sformatf("tlast on word %0d of frame %0d", out_word, f));
                out_word++;
                n_bits_words++;
            end

            // Status words
            if (stat_tvalid && stat_tready) begin
                logic [63:0] want;
                want = expected_stat(f);
                check(f < frame_base + n_accepted, "status word with no frame");
                check(stat_tdata == want, $sformatf("status of frame %0d: %h, expected %h", f, stat_tdata, want));
                if (want[`SRG_STAT_RESULT] == 0) begin
                    check(out_word == info_words(f), $sformatf("frame %0d sent %0d of %0d bits words", f, out_word, info_words(f)));
                    n_decoded++;
                end else begin
                    check(out_word == 0, "bits words taken_before a status without bits");
                    if (want[`SRG_STAT_RESULT] == 5) begin
                        n_aborted++;
                    end else begin
                        n_rejected++;
                    end
                end
                check(slots_busy[a_slot[f]], "status of a free slot");
                stat_sent     = stat_tdata;
                ev_due        = 1'b1;
                out_word      = 0;
                out_presented = 1'b0;
                n_out++;
            end

            // Counter events follow the status
            if (ev_stat_valid) begin
                int iters;
                check(ev_due, "counter event without a status word");
                iters = 0;
                if (stat_sent[`SRG_STAT_RESULT] == 0) begin
                    iters = (stat_sent[`SRG_STAT_OUTER] - 1) * (slot_desc_flat[eg_release_slot*64 + 36 +: 2] + 1) + stat_sent[`SRG_STAT_INNER];
                end
                check(ev_stat_result == stat_sent[`SRG_STAT_RESULT] && ev_stat_converged == stat_sent[`SRG_STAT_CONVERGED] && ev_stat_iters == iters, "counter event fields");
                check(eg_release_valid, "release with the counter event");
                ev_due = 1'b0;
            end

            bits_tready <= !bits_hold && ($urandom_range(0, 99) >= bits_stall_pct);
            stat_tready <= !stat_hold && ($urandom_range(0, 99) >= stat_stall_pct);
        end
    end

    // Cycle count and watchdog
    always @(posedge clk) begin
        cycle++;
        if (cycle > WATCHDOG) begin
            $error("watchdog: cycle limit reached");
            $finish;
        end
    end

    // Snapshot isolation: rewrite the profiles after each acceptance
    bit scramble;

    always @(posedge clk) begin
        if (scramble && rst_n && desc_tvalid && desc_tready) begin
            int code;
            code = desc_tdata[`SRG_DESC_CODE];
            prof_hdr[code][`SRG_HDR_SCALE] <= prof_hdr[code][`SRG_HDR_SCALE] ^ 5'h3;
            prof_taps[desc_tdata[`SRG_DESC_ISI]] <= ~prof_taps[desc_tdata[`SRG_DESC_ISI]];
            prof_extra[desc_tdata[`SRG_DESC_ISI]] <= ~prof_extra[desc_tdata[`SRG_DESC_ISI]];
        end
        // Rewrite entries only where a clearing write would complete
        if (scramble && rst_n && !ev_admit && !(copy_busy && copy_code_sel == 0)) begin
            for (int e = 0; e < MAX_ENT; e++) begin
                prof_ent[0][e] = prof_ent[0][e] + 1;
            end
        end
    end

    // Helpers for the tests
    task automatic wait_cycles(int n);
        repeat (n) @(posedge clk);
    endtask

    task automatic pulse_abort();
        @(posedge clk);
        ctrl_abort <= 1'b1;
        @(posedge clk);
        ctrl_abort <= 1'b0;
    endtask

    task automatic wait_drained(int limit);
        int t;
        t = 0;
        while (!(n_out == n_accepted && frame_base + n_samp_sent >= n_frames && frame_base + n_desc_sent >= n_frames) && t < limit) begin
            @(posedge clk);
            t++;
        end
        wait_cycles(20);
        check(n_out == n_accepted, $sformatf("%0d of %0d frames left", n_out, n_accepted));
        check(frame_base + n_desc_sent >= n_frames, "descriptors left");
        check(frame_base + n_samp_sent >= n_frames, "sample frames left");
    endtask

    task automatic check_idle();
        check(idle && slots_busy == 0, $sformatf("idle %0d, slots %b", idle, slots_busy));
        check(!ctx_held[0] && !ctx_held[1], "a context is still held");
    endtask

    task automatic restart_counts();
        frame_base  = n_frames;
        n_desc_sent = 0;
        n_samp_sent = 0;
        n_accepted  = 0;
        n_admitted  = 0;
        n_out       = 0;
        out_word    = 0;
        out_presented = 1'b0;
        desc_limit  = MAX_FRAMES;
        samp_limit  = MAX_FRAMES;
    endtask

    task automatic do_reset();
        rst_n <= 1'b0;
        wait_cycles(3);
        restart_counts();
        rst_n <= 1'b1;
        wait_cycles(1);
    endtask

    task automatic default_profiles();
        set_profile(0, 1, 2, 1, 4);
        set_profile(1, 3, 5, 2, 40);
        set_profile(2, 2, 4, 1, 256);
        set_profile(3, 8, 2, 1, 17);
        code_valid = 4'hF;
        isi_valid  = 4'hF;
    endtask

    task automatic random_profiles();
        for (int p = 0; p < 4; p++) begin
            int zdiv;
            int nb;
            do begin
                zdiv = $urandom_range(1, 8);
                nb   = $urandom_range(2, 8);
            end while (nb * zdiv * 32 > `SRG_NMAX);
            set_profile(p, zdiv, nb, $urandom_range(1, nb - 1), $urandom_range(1, 256));
        end
    endtask

    // Tests
    task automatic test_pairing();
        $display("pairing: 24 good frames, random gaps, descriptors ahead of samples");
        default_profiles();
        for (int i = 0; i < 24; i++) begin
            add_frame($urandom_range(0, 3), $urandom_range(0, 3), LEN_EXACT, $urandom_range(0, 2), $urandom_range(0, 3), 0, 0, 1);
        end
        desc_gap_pct = 30;
        samp_gap_pct = 30;
        wait_drained(400000);
        check_idle();
    endtask

    task automatic test_reject();
        $display("reject: bad code, bad ISI, both, short, long, one-sample frames");
        default_profiles();
        code_valid = 4'b0111;
        isi_valid  = 4'b1011;
        add_frame(0, 0, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(3, 0, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(0, 2, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(3, 2, LEN_LONG, 0, 0, 0, 0, 1);
        add_frame(1, 1, LEN_SHORT, 0, 0, 0, 0, 1);
        add_frame(2, 0, LEN_LONG, 0, 0, 0, 0, 1);
        add_frame(1, 0, LEN_ONE, 0, 0, 0, 0, 1);
        add_frame(0, 1, LEN_EXACT, 1, 1, 0, 0, 1);
        add_frame(3, 3, LEN_ONE, 0, 0, 0, 0, 1);
        add_frame(2, 2, LEN_SHORT, 0, 0, 0, 0, 1);
        add_frame(1, 3, LEN_EXACT, 0, 1, 1, 0, 2);
        add_frame(0, 0, LEN_LONG, 0, 0, 0, 0, 1);
        for (int i = 0; i < 30; i++) begin
            add_random_frame(40);
        end
        desc_gap_pct = 20;
        samp_gap_pct = 10;
        wait_drained(400000);
        check(n_rejected >= 10, $sformatf("only %0d rejections", n_rejected));
        check_idle();
    endtask

    task automatic test_snapshot();
        $display("snapshot: profile buses change after each acceptance");
        default_profiles();
        scramble = 1'b1;
        for (int i = 0; i < 16; i++) begin
            add_frame($urandom_range(0, 3), $urandom_range(0, 3), LEN_EXACT, $urandom_range(0, 1), $urandom_range(0, 3), 0, 0, 1);
        end
        desc_gap_pct = 50;
        samp_gap_pct = 20;
        wait_drained(400000);
        scramble = 1'b0;
        check_idle();
    endtask

    task automatic test_loop();
        $display("loop: older first, early stop of the younger, stop in the previous pass");
        default_profiles();
        set_profile(0, 4, 8, 2, 8);
        eq_min_delay  = 20;
        eq_max_delay  = 60;
        dec_min_delay = 20;
        dec_max_delay = 60;
        // Older runs every pass, younger stops in its first
        add_frame(0, 0, LEN_EXACT, 7, 3, 0, 0, 1);
        add_frame(1, 1, LEN_EXACT, 3, 1, 1, 0, 2);
        add_frame(2, 2, LEN_EXACT, 2, 2, 3, 1, 4);
        add_frame(3, 0, LEN_EXACT, 4, 0, 2, 1, 1);
        add_frame(0, 1, LEN_EXACT, 1, 3, 2, 0, 3);
        add_frame(1, 2, LEN_EXACT, 0, 0, 1, 0, 1);
        add_frame(2, 3, LEN_EXACT, 5, 2, 6, 1, 2);
        for (int i = 0; i < 20; i++) begin
            add_random_frame(0);
        end
        desc_gap_pct = 0;
        samp_gap_pct = 0;
        wait_drained(800000);
        check_idle();

        // Long busy tails make both frames wait for one unit
        $display("loop: both frames wait for the same unit");
        eq_tail_max   = 120;
        dec_min_delay = 0;
        dec_max_delay = 10;
        for (int i = 0; i < 12; i++) begin
            add_frame(i % 4, 0, LEN_EXACT, 3, 0, 0, 0, 1);
        end
        wait_drained(800000);
        eq_tail_max   = 3;
        dec_tail_max  = 120;
        eq_min_delay  = 0;
        eq_max_delay  = 10;
        dec_min_delay = 20;
        dec_max_delay = 60;
        for (int i = 0; i < 12; i++) begin
            add_frame(i % 4, 0, LEN_EXACT, 3, 0, 0, 0, 1);
        end
        wait_drained(800000);
        check_idle();
    endtask

    task automatic test_copy();
        $display("copy: decisions into natural order for every Z");
        for (int zdiv = 1; zdiv <= 8; zdiv++) begin
            int nb;
            nb = (`SRG_NMAX / (32 * zdiv) < 12) ? `SRG_NMAX / (32 * zdiv) : 12;
            set_profile(0, zdiv, nb, 1, 3);
            set_profile(1, zdiv, nb, nb - 1, 3);
            set_profile(2, zdiv, 2, 1, 3);
            set_profile(3, zdiv, nb, nb / 2, 3);
            code_valid = 4'hF;
            isi_valid  = 4'hF;
            for (int p = 0; p < 4; p++) begin
                add_frame(p, 0, LEN_EXACT, 0, 0, 1, 0, 1);
            end
            wait_drained(400000);
        end
        check_idle();
    endtask

    task automatic test_abort();
        $display("abort: descriptors ahead of samples, frames in every state");
        default_profiles();

        // Three descriptors, no samples yet
        for (int i = 0; i < 3; i++) begin
            add_frame(i, 0, LEN_EXACT, 1, 1, 0, 0, 1);
        end
        samp_limit = frame_base;
        wait_cycles(300);
        pulse_abort();
        for (int i = 0; i < 6; i++) begin
            add_frame($urandom_range(0, 3), 0, LEN_EXACT, 1, 1, 0, 0, 1);
        end
        samp_limit = MAX_FRAMES;
        wait_drained(400000);
        check(n_aborted >= 3, "the three early frames end aborted");
        check_idle();

        // Aborts at random points of random traffic
        eq_min_delay  = 0;
        eq_max_delay  = 200;
        dec_min_delay = 0;
        dec_max_delay = 200;
        for (int round = 0; round < 12; round++) begin
            int start;
            start = n_frames;
            for (int i = 0; i < 10; i++) begin
                add_random_frame(20);
            end
            code_valid = $urandom_range(0, 99) < 50 ? 4'hF : 4'($urandom);
            wait_cycles($urandom_range(50, 3000));
            pulse_abort();
            if ($urandom_range(0, 1)) begin
                wait_cycles($urandom_range(0, 20));
                pulse_abort();
            end
            wait_drained(400000);
            check_idle();
        end

        // Abort during a decision copy
        set_profile(0, 8, `SRG_NMAX / 256, 1, 4);
        code_valid = 4'hF;
        for (int round = 0; round < 3; round++) begin
            for (int i = 0; i < 3; i++) begin
                add_frame(0, 0, LEN_EXACT, 0, 0, 1, 0, 1);
            end
            while (!lp_done_valid) begin
                @(posedge clk);
            end
            wait_cycles($urandom_range(2, 20));
            check(ctx_held[0] || ctx_held[1], "abort lands in a copy");
            pulse_abort();
            wait_drained(400000);
            check_idle();
        end

        // Abort while a filled frame waits for the busy equalizer
        default_profiles();
        eq_min_delay = 400;
        eq_max_delay = 400;
        begin
            int first;
            first = n_frames;
            add_frame(0, 0, LEN_EXACT, 0, 0, 0, 0, 1);
            add_frame(0, 1, LEN_EXACT, 0, 0, 0, 0, 1);
            while (!(a_filled[first] && a_filled[first+1] && n_accepted >= 2)) begin
                @(posedge clk);
            end
        end
        wait_cycles(10);
        pulse_abort();
        eq_min_delay = 0;
        eq_max_delay = 200;
        wait_drained(400000);
        check_idle();

        // Abort while a status word waits for ready
        default_profiles();
        code_valid = 4'b1110;
        stat_hold  = 1'b1;
        add_frame(0, 0, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(0, 0, LEN_SHORT, 0, 0, 0, 0, 1);
        add_frame(1, 0, LEN_EXACT, 0, 0, 0, 0, 1);
        while (!stat_tvalid || frame_base + n_samp_sent < n_frames) begin
            @(posedge clk);
        end
        wait_cycles(5);
        pulse_abort();
        wait_cycles(5);
        stat_hold = 1'b0;
        wait_drained(400000);
        check_idle();

        // Report and require every state at an abort
        $display("abort: states met by aborts: owed %0d, receiving %0d, waiting %0d, equalizer %0d, decoder %0d, copy %0d, rejected %0d, committed %0d",
                 abort_seen[AB_OWED], abort_seen[AB_RECEIVE], abort_seen[AB_WAIT], abort_seen[AB_EQ], abort_seen[AB_DEC],
                 abort_seen[AB_COPY], abort_seen[AB_REJECTED], abort_seen[AB_COMMIT]);
        for (int k = 0; k < AB_STATES; k++) begin
            check(abort_seen[k] > 0, $sformatf("no abort met state %0d", k));
        end
    endtask

    task automatic test_abort_hold();
        $display("abort while a bits word is held by backpressure");
        default_profiles();
        set_profile(0, 4, 6, 2, 8);
        eq_min_delay  = 30;
        eq_max_delay  = 30;
        dec_min_delay = 30;
        dec_max_delay = 30;
        add_frame(0, 0, LEN_EXACT, 0, 0, 1, 0, 1);
        add_frame(0, 1, LEN_EXACT, 2, 1, 0, 0, 1);
        add_frame(0, 2, LEN_EXACT, 2, 1, 0, 0, 1);
        bits_hold = 1'b1;
        while (!bits_tvalid) begin
            @(posedge clk);
        end
        wait_cycles(10);
        pulse_abort();
        wait_cycles(10);
        bits_hold = 1'b0;
        for (int i = 0; i < 4; i++) begin
            add_frame(0, 3, LEN_EXACT, 0, 1, 0, 0, 1);
        end
        wait_drained(400000);
        check(n_decoded >= 5 && n_aborted == 2, $sformatf("decoded %0d, aborted %0d", n_decoded, n_aborted));
        check_idle();
    endtask

    task automatic test_flush();
        int taken_before;
        $display("flush: acceptance stops, admitted frames finish, idle follows");
        default_profiles();
        for (int i = 0; i < 5; i++) begin
            add_frame(i % 4, 0, LEN_EXACT, 0, 0, 0, 0, 1);
        end
        wait_cycles(40);
        ctrl_flush <= 1'b1;
        wait_cycles(2);
        taken_before = n_accepted;
        wait_cycles(3000);
        check(n_accepted == taken_before, "descriptor taken during a flush");
        check(n_out == n_accepted, "admitted frames finish during a flush");
        check(idle, "idle once the admitted frames finish during a flush");
        ctrl_flush <= 1'b0;
        wait_drained(400000);
        ctrl_enable <= 1'b0;
        add_frame(0, 0, LEN_EXACT, 0, 0, 0, 0, 1);
        wait_cycles(200);
        check(frame_base + n_accepted < n_frames, "descriptor taken while disabled");
        ctrl_enable <= 1'b1;
        wait_drained(400000);
        check_idle();
    endtask

    task automatic test_reset();
        $display("reset in mid traffic, then clean traffic");
        default_profiles();
        for (int round = 0; round < 4; round++) begin
            for (int i = 0; i < 12; i++) begin
                add_random_frame(20);
            end
            wait_cycles($urandom_range(100, 4000));
            do_reset();
            check(!bits_tvalid && !stat_tvalid && idle && slots_busy == 0, "outputs and slots clear after reset");
        end
        for (int i = 0; i < 12; i++) begin
            add_random_frame(20);
        end
        wait_drained(400000);
        check_idle();
    endtask

    task automatic test_preamble();
        $display("preamble: pilot samples, held hand-offs and estimate writes");
        default_profiles();
        prof_est[0]    = {2'd0, `SRG_EST_MAIN};
        prof_est[1]    = {2'd0, `SRG_EST_OFF};
        prof_est[2]    = {2'd0, `SRG_EST_ALL};
        prof_est[3]    = {2'd1, `SRG_EST_PUBLISH};
        desc_gap_pct   = 0;
        samp_gap_pct   = 0;
        bits_stall_pct = 0;
        stat_stall_pct = 0;

        // A ends at its first data sample while D waits for its slot
        add_frame(0, 0, LEN_DATA, 0, 0, 0, 0, 1);
        add_frame(0, 1, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(0, 1, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(0, 1, LEN_EXACT, 0, 0, 0, 0, 1);
        wait_drained(400000);
        check_idle();

        // A ends on its last pilot sample and the next preamble follows at once
        add_frame(0, 0, LEN_LAST, 0, 0, 0, 0, 1);
        add_frame(0, 2, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(0, 0, LEN_EXACT, 0, 0, 0, 0, 1);
        add_frame(0, 3, LEN_LAST, 0, 0, 0, 0, 1);
        add_frame(0, 0, LEN_DATA, 0, 0, 0, 0, 1);
        add_frame(0, 1, LEN_EXACT, 0, 0, 0, 0, 1);
        wait_drained(400000);
        check_idle();

        // Random controls, lengths, gaps and aborts
        for (int round = 0; round < 8; round++) begin
            for (int p = 0; p < 4; p++) begin
                prof_est[p] = 4'($urandom);
            end
            isi_valid      = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
            desc_gap_pct   = $urandom_range(0, 60);
            samp_gap_pct   = $urandom_range(0, 30);
            bits_stall_pct = $urandom_range(0, 50);
            stat_stall_pct = $urandom_range(0, 50);
            for (int i = 0; i < 20; i++) begin
                int isi;
                int len_mode;
                isi      = $urandom_range(0, 3);
                len_mode = $urandom_range(0, 9);
                if (len_mode > LEN_DATA || (len_mode >= LEN_PILOT && pilot_len(prof_est[isi]) == 0)) begin
                    len_mode = LEN_EXACT;
                end
                add_frame($urandom_range(0, 3), isi, len_mode, $urandom_range(0, 2), $urandom_range(0, 3), 0, 0, 1);
            end
            if ($urandom_range(0, 1)) begin
                wait_cycles($urandom_range(10, 3000));
                pulse_abort();
            end
            wait_drained(800000);
            check_idle();
        end
        $display("preamble: %0d preambles complete, %0d estimates written, %0d rejections right after their estimate",
                 n_pilot_last, n_est_written, n_rej_after_est);
        check(n_pilot_last >= 40 && n_est_written >= 10 && n_rej_after_est >= 2, "too few preambles, estimate writes or held rejections");
    endtask

    task automatic test_psk8();
        int rem;
        int want;
        $display("psk8: S = ceil(N/3), lengths S-1, S and S+1 with and without a preamble, partial last words");
        // S = 22, 43, 32 and 374: S mod 16 is 6, 11, 0 and 6
        set_profile(0, 1, 2, 1, 4);
        set_profile(1, 1, 4, 1, 8);
        set_profile(2, 1, 3, 1, 8);
        set_profile(3, 5, 7, 3, 30);
        code_valid     = 4'hF;
        isi_valid      = 4'hF;
        prof_est[0]    = {`SRG_MOD_QPSK, 2'd0, `SRG_EST_OFF};
        prof_est[1]    = {`SRG_MOD_8PSK, 2'd0, `SRG_EST_OFF};
        prof_est[2]    = {`SRG_MOD_8PSK, 2'd0, `SRG_EST_MAIN};
        prof_est[3]    = {`SRG_MOD_8PSK, 2'd1, `SRG_EST_PUBLISH};
        for (int p = 0; p < 4; p++) begin
            rem = frame_s(prof_hdr[p], prof_est[1]) % 16;
            check(rem == (p == 2 ? 0 : (p == 1 ? 11 : 6)), $sformatf("8PSK S of code %0d is %0d", p, frame_s(prof_hdr[p], prof_est[1])));
        end

        // Every code and ISI profile at S - 1, S and S + 1, with no gaps and then with gaps
        for (int pass = 0; pass < 2; pass++) begin
            desc_gap_pct   = pass ? 30 : 0;
            samp_gap_pct   = pass ? 30 : 0;
            bits_stall_pct = pass ? 30 : 0;
            stat_stall_pct = pass ? 30 : 0;
            for (int code = 0; code < 4; code++) begin
                for (int isi = 0; isi < 4; isi++) begin
                    for (int len_mode = LEN_MINUS; len_mode <= LEN_PLUS; len_mode++) begin
                        add_frame(code, isi, len_mode, 0, $urandom_range(0, 1), 0, 0, 1);
                        want = pilot_len(prof_est[isi]) + frame_s(prof_hdr[code], prof_est[isi]);
                        check(f_len[n_frames-1] == want + (len_mode == LEN_PLUS) - (len_mode == LEN_MINUS), "frame length plan");
                    end
                    add_frame(code, isi, LEN_EXACT, 0, 0, 0, 0, 1);
                end
            end
            wait_drained(800000);
            check_idle();
        end

        // Random controls, lengths, gaps, modulation changes under live frames and aborts
        for (int round = 0; round < 8; round++) begin
            for (int p = 0; p < 4; p++) begin
                prof_est[p] = `SRG_EST_CTRL_W'($urandom);
            end
            isi_valid      = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
            desc_gap_pct   = $urandom_range(0, 60);
            samp_gap_pct   = $urandom_range(0, 30);
            bits_stall_pct = $urandom_range(0, 50);
            stat_stall_pct = $urandom_range(0, 50);
            flip_mod_pml   = (round % 2) ? 2 : 0;
            for (int i = 0; i < 20; i++) begin
                int isi;
                int len_mode;
                isi      = $urandom_range(0, 3);
                len_mode = $urandom_range(0, 11);
                if (len_mode > LEN_PLUS || (len_mode >= LEN_PILOT && len_mode <= LEN_DATA && pilot_len(prof_est[isi]) == 0)) begin
                    len_mode = LEN_EXACT;
                end
                add_frame($urandom_range(0, 3), isi, len_mode, $urandom_range(0, 2), $urandom_range(0, 3), 0, 0, 1);
            end
            if ($urandom_range(0, 2) == 0) begin
                wait_cycles($urandom_range(10, 3000));
                pulse_abort();
            end
            wait_drained(800000);
            flip_mod_pml = 0;
            check_idle();
        end
        $display("psk8: 8PSK fills with S mod 16 of 0, 6 and 11: %0d, %0d, %0d; short and long without a preamble %0d, %0d, with one %0d, %0d",
                 n_psk8_fill[0], n_psk8_fill[6], n_psk8_fill[11], n_psk8_short[0], n_psk8_long[0], n_psk8_short[1], n_psk8_long[1]);
        check(n_psk8_fill[0] >= 4 && n_psk8_fill[6] >= 4 && n_psk8_fill[11] >= 4, "too few 8PSK fills of some S mod 16");
        check(n_psk8_short[0] >= 4 && n_psk8_long[0] >= 4 && n_psk8_short[1] >= 4 && n_psk8_long[1] >= 4,
              "too few 8PSK short or long frames with or without a preamble");
        for (int r = 0; r < 16; r++) begin
            check(r == 0 || r == 6 || r == 11 || n_psk8_fill[r] == 0, $sformatf("8PSK fill with S mod 16 = %0d", r));
        end
    endtask

    task automatic test_random();
        $display("random: profiles, lengths, stops, backpressure and aborts");
        for (int round = 0; round < 6; round++) begin
            random_profiles();
            code_valid     = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
            isi_valid      = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
            desc_gap_pct   = $urandom_range(0, 80);
            samp_gap_pct   = $urandom_range(0, 60);
            bits_stall_pct = $urandom_range(0, 70);
            stat_stall_pct = $urandom_range(0, 70);
            eq_min_delay   = 0;
            eq_max_delay   = $urandom_range(0, 300);
            dec_min_delay  = 0;
            dec_max_delay  = $urandom_range(0, 300);
            for (int i = 0; i < 20; i++) begin
                add_random_frame(15);
            end
            if ($urandom_range(0, 1)) begin
                wait_cycles($urandom_range(10, 5000));
                pulse_abort();
            end
            wait_drained(800000);
            check_idle();
        end
    endtask

    // Main
    initial begin
        if (!$value$plusargs("test=%s", test_name)) begin
            test_name = "random";
        end
        if (!$value$plusargs("seed=%d", seed)) begin
            seed = 1;
        end
        void'($urandom(seed));
        errors         = 0;
        checks         = 0;
        cycle          = 0;
        n_frames       = 0;
        scramble       = 1'b0;
        bits_hold      = 1'b0;
        stat_hold      = 1'b0;
        desc_gap_pct   = 10;
        samp_gap_pct   = 10;
        bits_stall_pct = 20;
        stat_stall_pct = 20;
        eq_min_delay   = 0;
        eq_max_delay   = 40;
        dec_min_delay  = 0;
        dec_max_delay  = 40;
        eq_tail_max    = 3;
        dec_tail_max   = 3;
        n_decoded      = 0;
        n_aborted      = 0;
        n_rejected     = 0;
        n_bits_words   = 0;
        ctrl_enable    = 1'b1;
        ctrl_flush     = 1'b0;
        ctrl_abort     = 1'b0;
        sym_tlast      = 1'b0;
        sym_tdata      = '0;
        desc_tdata     = '0;
        n_pilot_last    = 0;
        n_est_written   = 0;
        n_rej_after_est = 0;
        est_last_cycle  = -10;
        est_last_slot   = -1;
        prof_est       = '{default: '0};
        flip_mod_pml   = 0;
        default_profiles();
        restart_counts();
        rst_n = 1'b0;
        wait_cycles(4);
        rst_n <= 1'b1;
        wait_cycles(2);
        $display("tb_flow: test %s, seed %0d, %0d lanes", test_name, seed, LANES);
        case (test_name)
            "pairing":    test_pairing();
            "reject":     test_reject();
            "snapshot":   test_snapshot();
            "loop":       test_loop();
            "copy":       test_copy();
            "abort":      test_abort();
            "abort_hold": test_abort_hold();
            "flush":      test_flush();
            "reset":      test_reset();
            "preamble":   test_preamble();
            "psk8":       test_psk8();
            "random":     test_random();
            default:      fail($sformatf("unknown test %s", test_name));
        endcase
        $display("tb_flow: %0d frames, %0d decoded, %0d rejected, %0d aborted, %0d bits words, %0d checks, %0d errors",
                 n_frames, n_decoded, n_rejected, n_aborted, n_bits_words, checks, errors);
        if (errors != 0 || checks == 0 || srg_chk_pkg::failures != 0) begin
            $error("tb_flow: FAIL, %0d assertion failures", srg_chk_pkg::failures);
        end else begin
            $display("tb_flow: PASS");
        end
        $finish;
    end

    // Pilot sample monitor
    //
    // Sample frames go out in admission order, those of aborted frames
    // included, so counting transfers names the frame and the position of
    // each sample.
    always @(posedge clk) begin
        if (!rst_n) begin
            pilot_frame = frame_base;
            pilot_ix    = 0;
        end else if (sym_tvalid && sym_tready) begin
            int f;
            int len;
            bit want;
            f    = pilot_frame;
            len  = pilot_len(a_est[f]);
            want = !a_aborted[f] && a_result[f] != 1 && a_result[f] != 2 && pilot_ix < len;
            check(pilot_valid == want, $sformatf("pilot_valid %0d on sample %0d of frame %0d", pilot_valid, pilot_ix, f));
            if (pilot_valid) begin
                check(pilot_first == (pilot_ix == 0) && pilot_last == (pilot_ix == len - 1),
                      $sformatf("pilot_first %0d, pilot_last %0d on sample %0d of %0d", pilot_first, pilot_last, pilot_ix, len));
                check(pilot_data == sym_tdata && pilot_slot == a_slot[f] && pilot_tag == f_tag[f]
                      && pilot_mode == a_est[f][`SRG_EST_MODE] && pilot_periods == a_est[f][`SRG_EST_PERIODS],
                      $sformatf("pilot sample %0d of frame %0d", pilot_ix, f));
                n_pilot_last += pilot_last;
            end
            if (sym_tlast) begin
                pilot_frame++;
                pilot_ix = 0;
            end else begin
                pilot_ix++;
            end
        end else begin
            check(!pilot_valid, "pilot sample without a transfer");
        end
    end

    // Estimator stand-in
    //
    // It publishes random taps two cycles after pilot_last, as srg_pilot
    // does, and drops them on an abort or reset. The frame's expected taps
    // follow the mode.
    always @(posedge clk) begin
        if (!rst_n) begin
            est_pipe_valid <= 2'b00;
        end else begin
            est_pipe_valid <= {est_pipe_valid[0] && !ctrl_abort, pilot_valid && pilot_last && !ctrl_abort};
        end
        est_pipe_slot[0] <= pilot_slot;
        est_pipe_mode[0] <= pilot_mode;
        est_pipe_tag[0]  <= pilot_tag;
        est_pipe_slot[1] <= est_pipe_slot[0];
        est_pipe_mode[1] <= est_pipe_mode[0];
        est_pipe_tag[1]  <= est_pipe_tag[0];
        if (est_pipe_valid[0]) begin
            est_taps  <= {$urandom, $urandom};
            est_extra <= {$urandom, $urandom};
        end
    end

    assign est_valid = est_pipe_valid[1] && !ctrl_abort && rst_n;
    assign est_slot  = est_pipe_slot[1];
    assign est_mode  = est_pipe_mode[1];

    always @(posedge clk) begin
        if (rst_n && est_valid) begin
            int f;
            f = slot_frame[est_slot];
            check(f_tag[f] == est_pipe_tag[1], $sformatf("estimate of tag %h reaches frame %0d", est_pipe_tag[1], f));
            if (est_mode == `SRG_EST_MAIN || est_mode == `SRG_EST_ALL) begin
                a_taps[f][16*`SRG_TAPS-1:0] = est_taps;
                n_est_written++;
            end
            if (est_mode == `SRG_EST_ALL) begin
                a_extra[f] = est_extra;
            end
        end
    end

    // Count rejections that leave right after their frame's estimate
    always @(posedge clk) begin
        if (rst_n) begin
            if (in_rej_valid && in_rej_slot == est_last_slot && cycle - est_last_cycle <= 1) begin
                n_rej_after_est++;
            end
            if (est_valid) begin
                est_last_cycle = cycle;
                est_last_slot  = est_slot;
            end
        end
    end


    // 8PSK frames that reach a fill or a short or long rejection, by S mod 16
    // and by preamble
    initial begin
        n_psk8_fill  = '{default: 0};
        n_psk8_short = '{default: 0};
        n_psk8_long  = '{default: 0};
    end

    always @(posedge clk) begin
        if (rst_n && in_fill_valid) begin
            int f;
            f = slot_frame[in_fill_slot];
            if (a_est[f][`SRG_EST_MOD] == `SRG_MOD_8PSK) begin
                n_psk8_fill[frame_s(a_hdr[f], a_est[f]) % 16]++;
            end
        end
        if (rst_n && in_rej_valid) begin
            int f;
            f = slot_frame[in_rej_slot];
            if (a_est[f][`SRG_EST_MOD] == `SRG_MOD_8PSK && in_rej_result == `SRG_RES_SHORT) begin
                n_psk8_short[pilot_len(a_est[f]) != 0]++;
            end
            if (a_est[f][`SRG_EST_MOD] == `SRG_MOD_8PSK && in_rej_result == `SRG_RES_LONG) begin
                n_psk8_long[pilot_len(a_est[f]) != 0]++;
            end
        end
    end

    // Modulation changes in the ISI profiles while frames are in flight, at
    // flip_mod_pml per mille of the cycles. Off by default, so the other
    // tests keep their random streams.
    always @(posedge clk) begin
        if (rst_n && flip_mod_pml != 0) begin
            if ($urandom_range(0, 999) < flip_mod_pml) begin
                int p;
                p = $urandom_range(0, 3);
                prof_est[p][`SRG_EST_MOD] <= ~prof_est[p][`SRG_EST_MOD];
            end
        end
    end

endmodule
