// Known-output checker binding

bind srg_top srg_gls_known_chk u_known_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_sym_tready (s_axis_sym_tready),
    .s_axis_desc_tready(s_axis_desc_tready),
    .m_axis_bits_tvalid(m_axis_bits_tvalid),
    .m_axis_bits_tlast (m_axis_bits_tlast),
    .m_axis_stat_tvalid(m_axis_stat_tvalid),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .irq               (irq)
);
