// Flow checker bindings

bind tb_flow srg_flow_chk u_flow_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_abort          (ctrl_abort),
    .s_axis_sym_tready   (sym_tready),
    .s_axis_desc_tvalid  (desc_tvalid),
    .s_axis_desc_tready  (desc_tready),
    .m_axis_bits_tvalid  (bits_tvalid),
    .m_axis_bits_tready  (bits_tready),
    .m_axis_bits_tdata   (bits_tdata),
    .m_axis_bits_tlast   (bits_tlast),
    .m_axis_stat_tvalid  (stat_tvalid),
    .m_axis_stat_tready  (stat_tready),
    .m_axis_stat_tdata   (stat_tdata),
    .slots_busy          (slots_busy),
    .slot_desc_flat      (slot_desc_flat),
    .in_admit_valid      (in_admit_valid),
    .in_admit_slot       (in_admit_slot),
    .in_fill_valid       (in_fill_valid),
    .in_fill_slot        (in_fill_slot),
    .in_rej_valid        (in_rej_valid),
    .in_rej_slot         (in_rej_slot),
    .in_rej_result       (in_rej_result),
    .lp_done_valid       (lp_done_valid),
    .lp_done_slot        (lp_done_slot),
    .lp_done_ctx         (lp_done_ctx),
    .lp_done_outer       (lp_done_outer),
    .lp_done_inner       (lp_done_inner),
    .eg_ctx_release_valid(eg_ctx_release_valid),
    .eg_ctx_release_ctx  (eg_ctx_release_ctx),
    .eg_release_valid    (eg_release_valid),
    .eg_release_slot     (eg_release_slot),
    .eq_start            (eq_start),
    .eq_slot             (eq_slot),
    .eq_ctx              (eq_ctx),
    .eq_first_pass       (eq_first_pass),
    .eq_done             (eq_done),
    .eq_busy             (eq_busy),
    .eq_sym_rd_en        (eq_sym_rd_en),
    .dec_start           (dec_start),
    .dec_slot            (dec_slot),
    .dec_ctx             (dec_ctx),
    .dec_done            (dec_done),
    .dec_busy            (dec_busy),
    .eg_wr_slot          (eg_wr_slot),
    .eg_rd_slot          (eg_rd_slot),
    .eg_slot_wr_en       (eg_slot_wr_en),
    .eg_slot_rd_en       (eg_slot_rd_en),
    .eg_dm_rd_en         (eg_dm_rd_en),
    .eg_dm_rd_ctx        (eg_dm_rd_ctx)
);

bind srg_ingress srg_ingress_chk u_ingress_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctrl_abort     (ctrl_abort),
    .queue_count_reg(queue_count_reg),
    .drop_count_reg (drop_count_reg),
    .drop_count_next(drop_count_next),
    .busy_reg       (busy_reg),
    .rej_pend_reg   (rej_pend_reg),
    .fill_pend_reg  (fill_pend_reg),
    .desc_fire      (desc_fire),
    .copy_active    (copy_active)
);

bind srg_loop srg_loop_chk u_loop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_fill_valid  (in_fill_valid),
    .queue_count_reg(queue_count_reg)
);

bind srg_egress srg_egress_chk u_egress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_abort    (ctrl_abort),
    .lp_done_valid (lp_done_valid),
    .copy_pend_reg (copy_pend_reg),
    .copy_phase_reg(copy_phase_reg)
);
