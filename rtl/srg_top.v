// Srirangam-FTN top level

`include "srg_defs.vh"

module srg_top (
    input wire clk,
    input wire rst_n,

    input  wire        s_axis_sym_tvalid,
    output wire        s_axis_sym_tready,
    input  wire [15:0] s_axis_sym_tdata,
    input  wire        s_axis_sym_tlast,

    input  wire                   s_axis_desc_tvalid,
    output wire                   s_axis_desc_tready,
    input  wire [`SRG_DESC_W-1:0] s_axis_desc_tdata,

    output wire        m_axis_bits_tvalid,
    input  wire        m_axis_bits_tready,
    output wire [31:0] m_axis_bits_tdata,
    output wire        m_axis_bits_tlast,

    output wire                   m_axis_stat_tvalid,
    input  wire                   m_axis_stat_tready,
    output wire [`SRG_STAT_W-1:0] m_axis_stat_tdata,

    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`SRG_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire irq
);

    `include "srg_slot_entry.vh"

    // Port gating after reset
    //
    // Inputs are masked as well as the ready outputs, so a unit never sees a
    // handshake that the bus did not complete. The reset input gates the
    // ports directly because the first cycle of a reset comes before any
    // register has seen it. The two-stage enable keeps the ports closed in
    // the cycle in which reset rises and in the cycle after the edge that
    // samples it high.
    reg  accept_wait_reg;
    reg  accept_en_reg;
    wire accept_wait_next;
    wire accept_en_next;
    wire accept_en;

    assign accept_wait_next = 1'b1;
    assign accept_en_next   = accept_wait_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            accept_wait_reg <= 1'b0;
            accept_en_reg   <= 1'b0;
        end else begin
            accept_wait_reg <= accept_wait_next;
            accept_en_reg   <= accept_en_next;
        end
    end

    assign accept_en = accept_en_reg & rst_n;

    wire sym_tvalid;
    wire sym_tready;
    wire desc_tvalid;
    wire desc_tready;
    wire apb_psel;
    wire apb_pready;

    assign sym_tvalid         = s_axis_sym_tvalid & accept_en;
    assign s_axis_sym_tready  = sym_tready & accept_en;
    assign desc_tvalid        = s_axis_desc_tvalid & accept_en;
    assign s_axis_desc_tready = desc_tready & accept_en;
    assign apb_psel           = s_apb_psel & accept_en;
    assign s_apb_pready       = apb_pready & accept_en;

    // Control and profiles
    wire                               ctrl_enable;
    wire                               ctrl_flush;
    wire                               ctrl_abort;
    wire [                        3:0] code_valid;
    wire [                        3:0] isi_valid;
    wire [           4*`SRG_HDR_W-1:0] code_hdr_flat;
    wire [          4*`SRG_TAPS_W-1:0] isi_taps_flat;
    wire [         4*`SRG_EXTRA_W-1:0] isi_extra_flat;
    wire [      4*`SRG_EST_CTRL_W-1:0] isi_est_flat;
    wire [       `SRG_PILOT_SEQ_W-1:0] pilot_seq_cfg;
    wire                               prof_rd_en;
    wire [                        1:0] prof_rd_sel;
    wire [        `SRG_ENT_ADDR_W-1:0] prof_rd_addr;
    wire [             `SRG_ENT_W-1:0] prof_rd_data;
    wire                               copy_busy;
    wire [                        1:0] copy_code_sel;

    // Status and events
    wire                               idle;
    wire [             `SRG_SLOTS-1:0] slots_busy;
    wire                               ev_admit;
    wire                               ev_stat_valid;
    wire [             `SRG_RES_W-1:0] ev_stat_result;
    wire                               ev_stat_converged;
    wire [                        5:0] ev_stat_iters;

    // Slot snapshots
    wire [ `SRG_SLOTS*`SRG_DESC_W-1:0] slot_desc_flat;
    wire [  `SRG_SLOTS*`SRG_HDR_W-1:0] slot_hdr_flat;
    wire [ `SRG_SLOTS*`SRG_TAPS_W-1:0] slot_taps_flat;
    wire [`SRG_SLOTS*`SRG_EXTRA_W-1:0] slot_extra_flat;
    wire [             `SRG_SLOTS-1:0] slot_psk8_flat;

    // Frame hand-offs
    wire                               in_admit_valid;
    wire [         `SRG_SLOT_ID_W-1:0] in_admit_slot;
    wire                               in_fill_valid;
    wire [         `SRG_SLOT_ID_W-1:0] in_fill_slot;
    wire                               in_rej_valid;
    wire [         `SRG_SLOT_ID_W-1:0] in_rej_slot;
    wire [             `SRG_RES_W-1:0] in_rej_result;
    wire                               lp_done_valid;
    wire [         `SRG_SLOT_ID_W-1:0] lp_done_slot;
    wire                               lp_done_ctx;
    wire                               lp_done_converged;
    wire [                        3:0] lp_done_outer;
    wire [                        2:0] lp_done_inner;
    wire [           `SRG_UNSAT_W-1:0] lp_done_unsat;
    wire                               eg_ctx_release_valid;
    wire                               eg_ctx_release_ctx;
    wire                               eg_release_valid;
    wire [         `SRG_SLOT_ID_W-1:0] eg_release_slot;

    // Pilot samples and the estimate
    wire                               pilot_valid;
    wire                               pilot_first;
    wire                               pilot_last;
    wire [                       15:0] pilot_data;
    wire [       `SRG_PILOT_SEQ_W-1:0] pilot_seq;
    wire [                        1:0] pilot_periods;
    wire [                        1:0] pilot_mode;
    wire [         `SRG_SLOT_ID_W-1:0] pilot_slot;
    wire [                       15:0] pilot_tag;
    wire                               est_valid;
    wire [         `SRG_SLOT_ID_W-1:0] est_slot;
    wire [                        1:0] est_mode;
    wire [           `SRG_TAPS*16-1:0] est_taps;
    wire [           `SRG_EXTRA_W-1:0] est_extra;
    wire                               est_sat;
    wire [                       15:0] est_tag;

    // Equalizer pass control
    wire                               eq_start;
    wire [         `SRG_SLOT_ID_W-1:0] eq_slot;
    wire                               eq_ctx;
    wire                               eq_first_pass;
    wire                               eq_abort;
    wire                               eq_done;
    wire                               eq_busy;

    // Decoder pass control
    wire                               dec_start;
    wire [         `SRG_SLOT_ID_W-1:0] dec_slot;
    wire                               dec_ctx;
    wire                               dec_first_pass;
    wire                               dec_final_pass;
    wire [                        2:0] dec_iters;
    wire                               dec_abort;
    wire                               dec_done;
    wire                               dec_busy;
    wire                               dec_stop;
    wire                               dec_stop_prev;
    wire [                        2:0] dec_stop_iter;
    wire [           `SRG_UNSAT_W-1:0] dec_unsat;

    // Slot RAM ports
    wire                               eq_sym_rd_en;
    wire [       `SRG_SLOT_ADDR_W-1:0] eq_sym_rd_addr;
    wire [       `SRG_SLOT_DATA_W-1:0] eq_sym_rd_data;
    wire [         `SRG_SLOT_ID_W-1:0] eg_wr_slot;
    wire [         `SRG_SLOT_ID_W-1:0] eg_rd_slot;
    wire                               eg_slot_wr_en;
    wire [       `SRG_SLOT_ADDR_W-1:0] eg_slot_wr_addr;
    wire [       `SRG_SLOT_DATA_W-1:0] eg_slot_wr_data;
    wire                               eg_slot_rd_en;
    wire [       `SRG_SLOT_ADDR_W-1:0] eg_slot_rd_addr;
    wire [       `SRG_SLOT_DATA_W-1:0] eg_slot_rd_data;

    // Snapshot entry port
    wire                               snap_rd_en;
    wire [        `SRG_ENT_ADDR_W-1:0] snap_rd_addr;
    wire [             `SRG_ENT_W-1:0] snap_rd_data;

    // Exchange context, equalizer side
    wire                               xe_rd_en;
    wire [         `SRG_XC_ADDR_W-1:0] xe_rd_addr;
    wire [         `SRG_XC_DATA_W-1:0] xe_rd_data;
    wire                               xe_wr_en;
    wire [         `SRG_XC_ADDR_W-1:0] xe_wr_addr;
    wire [         `SRG_XC_DATA_W-1:0] xe_wr_data;

    // Decision memory, egress side
    wire                               eg_dm_rd_en;
    wire                               eg_dm_rd_ctx;
    wire [         `SRG_DM_ADDR_W-1:0] eg_dm_rd_addr;
    wire [             `SRG_LANES-1:0] eg_dm_rd_data;

    // Frame parameters of the slots in the equalizer and the decoder
    wire [            `SRG_DESC_W-1:0] eq_desc;
    wire [             `SRG_HDR_W-1:0] eq_hdr;
    wire [            `SRG_TAPS_W-1:0] eq_taps;
    wire [           `SRG_EXTRA_W-1:0] eq_extra;
    wire                               eq_psk8;
    wire [             `SRG_HDR_W-1:0] dec_hdr;

    assign eq_desc  = slot_desc_flat[slot_entry(eq_slot)*`SRG_DESC_W+:`SRG_DESC_W];
    assign eq_hdr   = slot_hdr_flat[slot_entry(eq_slot)*`SRG_HDR_W+:`SRG_HDR_W];
    assign eq_taps  = slot_taps_flat[slot_entry(eq_slot)*`SRG_TAPS_W+:`SRG_TAPS_W];
    assign eq_extra = slot_extra_flat[slot_entry(eq_slot)*`SRG_EXTRA_W+:`SRG_EXTRA_W];
    assign eq_psk8  = slot_psk8_flat[slot_entry(eq_slot)];
    assign dec_hdr  = slot_hdr_flat[slot_entry(dec_slot)*`SRG_HDR_W+:`SRG_HDR_W];

    srg_regs u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_apb_psel       (apb_psel),
        .s_apb_penable    (s_apb_penable),
        .s_apb_pwrite     (s_apb_pwrite),
        .s_apb_paddr      (s_apb_paddr),
        .s_apb_pwdata     (s_apb_pwdata),
        .s_apb_prdata     (s_apb_prdata),
        .s_apb_pready     (apb_pready),
        .s_apb_pslverr    (s_apb_pslverr),
        .irq              (irq),
        .ctrl_enable      (ctrl_enable),
        .ctrl_flush       (ctrl_flush),
        .ctrl_abort       (ctrl_abort),
        .code_valid       (code_valid),
        .isi_valid        (isi_valid),
        .code_hdr_flat    (code_hdr_flat),
        .isi_taps_flat    (isi_taps_flat),
        .isi_extra_flat   (isi_extra_flat),
        .isi_est_flat     (isi_est_flat),
        .pilot_seq_cfg    (pilot_seq_cfg),
        .prof_rd_en       (prof_rd_en),
        .prof_rd_sel      (prof_rd_sel),
        .prof_rd_addr     (prof_rd_addr),
        .prof_rd_data     (prof_rd_data),
        .copy_busy        (copy_busy),
        .copy_code_sel    (copy_code_sel),
        .idle             (idle),
        .slots_busy       (slots_busy),
        .ev_admit         (ev_admit),
        .est_valid        (est_valid),
        .est_taps         (est_taps),
        .est_extra        (est_extra),
        .est_sat          (est_sat),
        .est_tag          (est_tag),
        .ev_stat_valid    (ev_stat_valid),
        .ev_stat_result   (ev_stat_result),
        .ev_stat_converged(ev_stat_converged),
        .ev_stat_iters    (ev_stat_iters)
    );

    srg_ingress u_ingress (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_axis_sym_tvalid (sym_tvalid),
        .s_axis_sym_tready (sym_tready),
        .s_axis_sym_tdata  (s_axis_sym_tdata),
        .s_axis_sym_tlast  (s_axis_sym_tlast),
        .s_axis_desc_tvalid(desc_tvalid),
        .s_axis_desc_tready(desc_tready),
        .s_axis_desc_tdata (s_axis_desc_tdata),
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

    srg_pilot u_pilot (
        .clk          (clk),
        .rst_n        (rst_n),
        .abort        (ctrl_abort),
        .pilot_valid  (pilot_valid),
        .pilot_first  (pilot_first),
        .pilot_last   (pilot_last),
        .pilot_data   (pilot_data),
        .pilot_seq    (pilot_seq),
        .pilot_periods(pilot_periods),
        .pilot_mode   (pilot_mode),
        .pilot_slot   (pilot_slot),
        .pilot_tag    (pilot_tag),
        .est_valid    (est_valid),
        .est_slot     (est_slot),
        .est_mode     (est_mode),
        .est_taps     (est_taps),
        .est_extra    (est_extra),
        .est_sat      (est_sat),
        .est_tag      (est_tag)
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
        .m_axis_bits_tvalid  (m_axis_bits_tvalid),
        .m_axis_bits_tready  (m_axis_bits_tready),
        .m_axis_bits_tdata   (m_axis_bits_tdata),
        .m_axis_bits_tlast   (m_axis_bits_tlast),
        .m_axis_stat_tvalid  (m_axis_stat_tvalid),
        .m_axis_stat_tready  (m_axis_stat_tready),
        .m_axis_stat_tdata   (m_axis_stat_tdata),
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

    srg_eq u_eq (
        .clk           (clk),
        .rst_n         (rst_n),
        .eq_start      (eq_start),
        .eq_ctx        (eq_ctx),
        .eq_first_pass (eq_first_pass),
        .eq_abort      (eq_abort),
        .eq_psk8       (eq_psk8),
        .eq_done       (eq_done),
        .eq_busy       (eq_busy),
        .eq_desc       (eq_desc),
        .eq_hdr        (eq_hdr),
        .eq_taps       (eq_taps),
        .eq_extra      (eq_extra),
        .eq_sym_rd_en  (eq_sym_rd_en),
        .eq_sym_rd_addr(eq_sym_rd_addr),
        .eq_sym_rd_data(eq_sym_rd_data),
        .xe_rd_en      (xe_rd_en),
        .xe_rd_addr    (xe_rd_addr),
        .xe_rd_data    (xe_rd_data),
        .xe_wr_en      (xe_wr_en),
        .xe_wr_addr    (xe_wr_addr),
        .xe_wr_data    (xe_wr_data)
    );

    srg_dec u_dec (
        .clk           (clk),
        .rst_n         (rst_n),
        .dec_start     (dec_start),
        .dec_ctx       (dec_ctx),
        .dec_first_pass(dec_first_pass),
        .dec_final_pass(dec_final_pass),
        .dec_iters     (dec_iters),
        .dec_abort     (dec_abort),
        .dec_done      (dec_done),
        .dec_busy      (dec_busy),
        .dec_stop      (dec_stop),
        .dec_stop_prev (dec_stop_prev),
        .dec_stop_iter (dec_stop_iter),
        .dec_unsat     (dec_unsat),
        .dec_hdr       (dec_hdr),
        .snap_rd_en    (snap_rd_en),
        .snap_rd_addr  (snap_rd_addr),
        .snap_rd_data  (snap_rd_data),
        .eq_ctx        (eq_ctx),
        .eq_hdr        (eq_hdr),
        .xe_rd_en      (xe_rd_en),
        .xe_rd_addr    (xe_rd_addr),
        .xe_rd_data    (xe_rd_data),
        .xe_wr_en      (xe_wr_en),
        .xe_wr_addr    (xe_wr_addr),
        .xe_wr_data    (xe_wr_data),
        .eg_dm_rd_en   (eg_dm_rd_en),
        .eg_dm_rd_ctx  (eg_dm_rd_ctx),
        .eg_dm_rd_addr (eg_dm_rd_addr),
        .eg_dm_rd_data (eg_dm_rd_data)
    );

endmodule
