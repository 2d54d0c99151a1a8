// Equalizer 8PSK checker binding

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

bind srg_eq srg_psk8_pass_chk #(
    .Units(13)
) u_psk8_pass_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .eq_start (eq_start),
    .eq_abort (eq_abort),
    .eq_done  (eq_done),
    .eq_busy  (eq_busy),
    .eq_psk8  (eq_psk8),
    .unit_psk8({
        psk8_reg,
        u_ctl.psk8,
        g_cancel[0].u_cancel.psk8,
        g_cancel[1].u_cancel.psk8,
        g_cancel[2].u_cancel.psk8,
        g_cancel[3].u_cancel.psk8,
        u_bmu.psk8,
        u_fwd0.psk8,
        u_bwd0.psk8,
        u_llr0.psk8,
        u_fwd1.psk8,
        u_bwd1.psk8,
        u_llr1.psk8
    })
);

bind srg_bcjr_ctl srg_psk8_frame_chk u_psk8_frame_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .eq_start      (eq_start),
    .eq_busy       (eq_busy),
    .eq_first_pass (eq_first_pass),
    .start_psk8    (start_psk8),
    .hdr_nb        (hdr_nb),
    .hdr_zdiv      (hdr_zdiv),
    .eq_sym_rd_en  (eq_sym_rd_en),
    .eq_sym_rd_addr(eq_sym_rd_addr),
    .xe_rd_en      (xe_rd_en),
    .xe_rd_addr    (xe_rd_addr),
    .xe_rd_data    (xe_rd_data),
    .xe_wr_en      (xe_wr_en),
    .xe_wr_addr    (xe_wr_addr),
    .xe_wr_data    (xe_wr_data),
    .m_tag         (m_tag),
    .m_prior       (m_prior),
    .m_context8    (m_context8),
    .llr_valid     (llr_valid),
    .llr_word      (llr_word),
    .llr_offset    (llr_offset),
    .llr_ext       (llr_ext)
);

bind srg_acs_fwd srg_psk8_select_chk #(
    .Backward(1'b0)
) u_psk8_select_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psk8   (psk8),
    .clear  (clear),
    .step   (step),
    .half   (half_reg),
    .metrics(alpha_reg),
    .gamma  (s_gamma)
);

bind srg_acs_bwd srg_psk8_select_chk #(
    .Backward(1'b1)
) u_psk8_select_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .psk8   (psk8),
    .clear  (s_tag[`SRG_EQ_TAG_FIRST]),
    .step   (step),
    .half   (half_reg),
    .metrics(beta_reg),
    .gamma  (s_gamma)
);
