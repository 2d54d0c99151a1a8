// Decoder checker binding

bind srg_ldpc_sched srg_ldpc_chk #(
    .WORD_W(WORD_W),
    .QPTR_W(QPTR_W)
) u_ldpc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dec_start   (dec_start),
    .dec_abort   (dec_abort),
    .dec_done    (dec_done),
    .dec_busy    (dec_busy),
    .is_valid    (is_valid),
    .is_addr     (is_addr),
    .is_writes   (is_rebuild | is_iter),
    .is_qptr     (is_qptr),
    .rt_valid    (rt_valid),
    .rt_addr     (rt_addr),
    .wr_valid    (wr_valid),
    .wr_qptr     (wr_qptr),
    .wr_post_en  (wr_post_en),
    .wr_start    (gd_wr_valid),
    .wr_busy     (wr_count_reg > 1),
    .grp_expected(gd_out_valid),
    .grp_valid   (grp_valid)
);
