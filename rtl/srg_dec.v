// LDPC decoder group

`include "srg_defs.vh"

module srg_dec (
    input wire clk,
    input wire rst_n,

    input  wire                    dec_start,
    input  wire                    dec_ctx,
    input  wire                    dec_first_pass,
    input  wire                    dec_final_pass,
    input  wire [             2:0] dec_iters,
    input  wire                    dec_abort,
    output wire                    dec_done,
    output wire                    dec_busy,
    output wire                    dec_stop,
    output wire                    dec_stop_prev,
    output wire [             2:0] dec_stop_iter,
    output wire [`SRG_UNSAT_W-1:0] dec_unsat,
    input  wire [  `SRG_HDR_W-1:0] dec_hdr,

    output wire                       snap_rd_en,
    output wire [`SRG_ENT_ADDR_W-1:0] snap_rd_addr,
    input  wire [     `SRG_ENT_W-1:0] snap_rd_data,

    input  wire                      eq_ctx,
    input  wire [    `SRG_HDR_W-1:0] eq_hdr,
    input  wire                      xe_rd_en,
    input  wire [`SRG_XC_ADDR_W-1:0] xe_rd_addr,
    output wire [`SRG_XC_DATA_W-1:0] xe_rd_data,
    input  wire                      xe_wr_en,
    input  wire [`SRG_XC_ADDR_W-1:0] xe_wr_addr,
    input  wire [`SRG_XC_DATA_W-1:0] xe_wr_data,

    input  wire                      eg_dm_rd_en,
    input  wire                      eg_dm_rd_ctx,
    input  wire [`SRG_DM_ADDR_W-1:0] eg_dm_rd_addr,
    output wire [    `SRG_LANES-1:0] eg_dm_rd_data
);

    localparam LANES = `SRG_LANES;
    localparam LANES_W = `SRG_LANES_LOG2;
    localparam WORD_W = `SRG_DM_ADDR_W;
    localparam EDGE_W = `SRG_EDGE_IDX_W;
    localparam CODE_DW = `SRG_LANES * `SRG_XCODE_W;
    localparam ZMAX = 32 * `SRG_ZDIV_MAX;
    localparam QPTR_W = $clog2(2 * `SRG_ROW_BLOCKS_MAX);

    // Check rows and edge signs of one context, in words of LANES checks
    localparam CHECKS_MAX = (`SRG_MB_MAX * ZMAX < `SRG_NMAX) ? `SRG_MB_MAX * ZMAX : `SRG_NMAX;
    localparam EDGES_MAX    = (`SRG_NENT_MAX * ZMAX < `SRG_MB_MAX * `SRG_NMAX) ?
                              `SRG_NENT_MAX * ZMAX : `SRG_MB_MAX * `SRG_NMAX;
    localparam ROW_ADDR_W = $clog2(CHECKS_MAX / LANES);
    localparam ESIGN_ADDR_W = $clog2(EDGES_MAX / LANES);

    wire                    dp_flush;
    wire                    dp_ctx;
    wire [             4:0] dp_alpha;
    wire                    is_valid;
    wire [      WORD_W-1:0] is_addr;
    wire [     LANES_W-1:0] is_rot;
    wire [      EDGE_W-1:0] is_edge;
    wire                    is_first_use;
    wire                    is_last_use;
    wire                    is_group_first;
    wire                    is_group_last;
    wire                    is_rebuild;
    wire                    is_iter;
    wire                    is_fresh;
    wire [      QPTR_W-1:0] is_qptr;
    wire [ESIGN_ADDR_W-1:0] is_esign_addr;
    wire [  ROW_ADDR_W-1:0] is_row_addr;
    wire                    grp_valid;
    wire                    grp_zero;
    wire [       LANES_W:0] grp_unsat;
    wire                    wr_valid;
    wire [      QPTR_W-1:0] wr_qptr;
    wire [      EDGE_W-1:0] wr_edge;
    wire                    wr_post_en;
    wire                    wr_ext_en;
    wire                    wr_msg_en;
    wire                    rt_valid;
    wire [      WORD_W-1:0] rt_addr;
    wire                    ld_valid;
    wire [      WORD_W-1:0] ld_addr;
    wire                    cp_valid;
    wire [      WORD_W-1:0] cp_addr;
    wire                    xd_rd_en;
    wire [      WORD_W-1:0] xd_rd_addr;
    wire [     CODE_DW-1:0] xd_rd_data;
    wire                    xd_wr_en;
    wire [      WORD_W-1:0] xd_wr_addr;
    wire [     CODE_DW-1:0] xd_wr_data;

    srg_ileave u_ileave (
        .clk       (clk),
        .rst_n     (rst_n),
        .eq_ctx    (eq_ctx),
        .eq_hdr    (eq_hdr),
        .xe_rd_en  (xe_rd_en),
        .xe_rd_addr(xe_rd_addr),
        .xe_rd_data(xe_rd_data),
        .xe_wr_en  (xe_wr_en),
        .xe_wr_addr(xe_wr_addr),
        .xe_wr_data(xe_wr_data),
        .dec_ctx   (dp_ctx),
        .dec_hdr   (dec_hdr),
        .dec_abort (dec_abort),
        .xd_rd_en  (xd_rd_en),
        .xd_rd_addr(xd_rd_addr),
        .xd_rd_data(xd_rd_data),
        .xd_wr_en  (xd_wr_en),
        .xd_wr_addr(xd_wr_addr),
        .xd_wr_data(xd_wr_data)
    );

    srg_ldpc_sched #(
        .LANES_W     (LANES_W),
        .WORD_W      (WORD_W),
        .EDGE_W      (EDGE_W),
        .QPTR_W      (QPTR_W),
        .ROW_ADDR_W  (ROW_ADDR_W),
        .ESIGN_ADDR_W(ESIGN_ADDR_W)
    ) u_sched (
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
        .hdr_zdiv      (dec_hdr[`SRG_HDR_ZDIV]),
        .hdr_nb        (dec_hdr[`SRG_HDR_NB]),
        .hdr_mb        (dec_hdr[`SRG_HDR_MB]),
        .hdr_scale     (dec_hdr[`SRG_HDR_SCALE]),
        .hdr_nent      (dec_hdr[`SRG_HDR_NENT]),
        .snap_rd_en    (snap_rd_en),
        .snap_rd_addr  (snap_rd_addr),
        .snap_rd_data  (snap_rd_data),
        .dp_flush      (dp_flush),
        .dp_ctx        (dp_ctx),
        .dp_alpha      (dp_alpha),
        .is_valid      (is_valid),
        .is_addr       (is_addr),
        .is_rot        (is_rot),
        .is_edge       (is_edge),
        .is_first_use  (is_first_use),
        .is_last_use   (is_last_use),
        .is_group_first(is_group_first),
        .is_group_last (is_group_last),
        .is_rebuild    (is_rebuild),
        .is_iter       (is_iter),
        .is_fresh      (is_fresh),
        .is_qptr       (is_qptr),
        .is_esign_addr (is_esign_addr),
        .is_row_addr   (is_row_addr),
        .grp_valid     (grp_valid),
        .grp_zero      (grp_zero),
        .grp_unsat     (grp_unsat),
        .wr_valid      (wr_valid),
        .wr_qptr       (wr_qptr),
        .wr_edge       (wr_edge),
        .wr_post_en    (wr_post_en),
        .wr_ext_en     (wr_ext_en),
        .wr_msg_en     (wr_msg_en),
        .rt_valid      (rt_valid),
        .rt_addr       (rt_addr),
        .ld_valid      (ld_valid),
        .ld_addr       (ld_addr),
        .cp_valid      (cp_valid),
        .cp_addr       (cp_addr)
    );

    srg_ldpc_dp #(
        .LANES       (LANES),
        .LANES_W     (LANES_W),
        .WORD_W      (WORD_W),
        .EDGE_W      (EDGE_W),
        .QPTR_W      (QPTR_W),
        .ROW_ADDR_W  (ROW_ADDR_W),
        .ESIGN_ADDR_W(ESIGN_ADDR_W)
    ) u_dp (
        .clk           (clk),
        .rst_n         (rst_n),
        .flush         (dp_flush),
        .ctx           (dp_ctx),
        .alpha         (dp_alpha),
        .is_valid      (is_valid),
        .is_addr       (is_addr),
        .is_rot        (is_rot),
        .is_edge       (is_edge),
        .is_first_use  (is_first_use),
        .is_last_use   (is_last_use),
        .is_group_first(is_group_first),
        .is_group_last (is_group_last),
        .is_rebuild    (is_rebuild),
        .is_iter       (is_iter),
        .is_fresh      (is_fresh),
        .is_qptr       (is_qptr),
        .is_esign_addr (is_esign_addr),
        .is_row_addr   (is_row_addr),
        .grp_valid     (grp_valid),
        .grp_zero      (grp_zero),
        .grp_unsat     (grp_unsat),
        .wr_valid      (wr_valid),
        .wr_qptr       (wr_qptr),
        .wr_edge       (wr_edge),
        .wr_post_en    (wr_post_en),
        .wr_ext_en     (wr_ext_en),
        .wr_msg_en     (wr_msg_en),
        .rt_valid      (rt_valid),
        .rt_addr       (rt_addr),
        .ld_valid      (ld_valid),
        .ld_addr       (ld_addr),
        .cp_valid      (cp_valid),
        .cp_addr       (cp_addr),
        .xd_rd_en      (xd_rd_en),
        .xd_rd_addr    (xd_rd_addr),
        .xd_rd_data    (xd_rd_data),
        .xd_wr_en      (xd_wr_en),
        .xd_wr_addr    (xd_wr_addr),
        .xd_wr_data    (xd_wr_data),
        .eg_dm_rd_en   (eg_dm_rd_en),
        .eg_dm_rd_ctx  (eg_dm_rd_ctx),
        .eg_dm_rd_addr (eg_dm_rd_addr),
        .eg_dm_rd_data (eg_dm_rd_data)
    );

endmodule
