// Srirangam-FTN checker binding

bind srg_top srg_flow_order_chk u_flow_order_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_abort         (ctrl_abort),
    .s_axis_desc_tvalid (s_axis_desc_tvalid),
    .s_axis_desc_tready (s_axis_desc_tready),
    .s_axis_desc_tdata  (s_axis_desc_tdata),
    .m_axis_bits_tvalid (m_axis_bits_tvalid),
    .m_axis_bits_tready (m_axis_bits_tready),
    .m_axis_stat_tvalid (m_axis_stat_tvalid),
    .m_axis_stat_tready (m_axis_stat_tready),
    .m_axis_stat_tdata  (m_axis_stat_tdata),
    .slot_hdr_flat      (slot_hdr_flat),
    .in_admit_valid     (in_admit_valid),
    .in_admit_slot      (in_admit_slot),
    .in_fill_valid      (in_fill_valid),
    .in_fill_slot       (in_fill_slot),
    .in_rej_valid       (in_rej_valid),
    .in_rej_slot        (in_rej_slot),
    .lp_done_valid      (lp_done_valid),
    .lp_done_slot       (lp_done_slot),
    .eg_release_valid   (eg_release_valid),
    .eg_release_slot    (eg_release_slot),
    .eq_start           (eq_start),
    .eq_done            (eq_done),
    .dec_start          (dec_start),
    .dec_done           (dec_done),
    .dec_abort          (dec_abort),
    .dec_slot           (dec_slot),
    .snap_rd_en         (snap_rd_en)
);

bind srg_pilot srg_pilot_chk u_pilot_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .pilot_valid  (pilot_valid),
    .pilot_first  (pilot_first),
    .pilot_last   (pilot_last),
    .pilot_seq    (pilot_seq),
    .pilot_periods(pilot_periods),
    .pilot_mode   (pilot_mode),
    .pilot_slot   (pilot_slot),
    .pilot_tag    (pilot_tag),
    .est_valid    (est_valid)
);
