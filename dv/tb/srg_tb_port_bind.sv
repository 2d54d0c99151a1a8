// Port checker binding

bind srg_top srg_port_chk u_port_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_sym_tvalid (s_axis_sym_tvalid),
    .s_axis_sym_tready (s_axis_sym_tready),
    .s_axis_sym_tdata  (s_axis_sym_tdata),
    .s_axis_sym_tlast  (s_axis_sym_tlast),
    .s_axis_desc_tvalid(s_axis_desc_tvalid),
    .s_axis_desc_tready(s_axis_desc_tready),
    .s_axis_desc_tdata (s_axis_desc_tdata),
    .m_axis_bits_tvalid(m_axis_bits_tvalid),
    .m_axis_bits_tready(m_axis_bits_tready),
    .m_axis_bits_tdata (m_axis_bits_tdata),
    .m_axis_bits_tlast (m_axis_bits_tlast),
    .m_axis_stat_tvalid(m_axis_stat_tvalid),
    .m_axis_stat_tready(m_axis_stat_tready),
    .m_axis_stat_tdata (m_axis_stat_tdata),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_prdata      (s_apb_prdata),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .irq               (irq)
);
