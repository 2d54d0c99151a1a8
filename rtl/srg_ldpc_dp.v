// LDPC decoder datapath

`include "srg_defs.vh"

module srg_ldpc_dp #(
    parameter LANES        = `SRG_LANES,
    parameter LANES_W      = `SRG_LANES_LOG2,
    parameter WORD_W       = `SRG_DM_ADDR_W,
    parameter EDGE_W       = `SRG_EDGE_IDX_W,
    parameter QPTR_W       = 6,
    parameter ROW_ADDR_W   = 7,
    parameter ESIGN_ADDR_W = 11
) (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire       ctx,
    input wire [4:0] alpha,

    // Block issue
    input wire                    is_valid,
    input wire [      WORD_W-1:0] is_addr,
    input wire [     LANES_W-1:0] is_rot,
    input wire [      EDGE_W-1:0] is_edge,
    input wire                    is_first_use,
    input wire                    is_last_use,
    input wire                    is_group_first,
    input wire                    is_group_last,
    input wire                    is_rebuild,
    input wire                    is_iter,
    input wire                    is_fresh,
    input wire [      QPTR_W-1:0] is_qptr,
    input wire [ESIGN_ADDR_W-1:0] is_esign_addr,
    input wire [  ROW_ADDR_W-1:0] is_row_addr,

    // Group syndrome
    output wire             grp_valid,
    output wire             grp_zero,
    output wire [LANES_W:0] grp_unsat,

    // Write phase
    input  wire              wr_valid,
    input  wire [QPTR_W-1:0] wr_qptr,
    input  wire [EDGE_W-1:0] wr_edge,
    input  wire              wr_post_en,
    input  wire              wr_ext_en,
    input  wire              wr_msg_en,
    output wire              rt_valid,
    output wire [WORD_W-1:0] rt_addr,

    // Load and copy
    input wire              ld_valid,
    input wire [WORD_W-1:0] ld_addr,
    input wire              cp_valid,
    input wire [WORD_W-1:0] cp_addr,

    // Exchange context, decoder side
    output wire                          xd_rd_en,
    output wire [            WORD_W-1:0] xd_rd_addr,
    input  wire [LANES*`SRG_XCODE_W-1:0] xd_rd_data,
    output wire                          xd_wr_en,
    output wire [            WORD_W-1:0] xd_wr_addr,
    output wire [LANES*`SRG_XCODE_W-1:0] xd_wr_data,

    // Decision memory, egress side
    input  wire              eg_dm_rd_en,
    input  wire              eg_dm_rd_ctx,
    input  wire [WORD_W-1:0] eg_dm_rd_addr,
    output wire [ LANES-1:0] eg_dm_rd_data
);

    localparam LLR_W = `SRG_LLR_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam POST_W = `SRG_POST_W;
    localparam POST_MAX = `SRG_POST_MAX;
    localparam MIN_W = `SRG_MIN_W;
    localparam MIN_MAX = `SRG_MIN_MAX;
    localparam ROW_W = `SRG_CHK_ROW_W;
    localparam ENTRY_W = POST_W + 1;
    localparam MSG_W = MIN_W + 1;
    localparam SUM_W = POST_W + 2;
    localparam SCALE_W = MIN_W + 5;
    localparam WORDS = 1 << WORD_W;
    localparam POST_DW = LANES * ENTRY_W;
    localparam ROW_DW = LANES * ROW_W;
    localparam LLR_DW = LANES * LLR_W;
    localparam CODE_DW = LANES * CODE_W;
    localparam QBUF_DW = POST_DW + WORD_W + LANES_W + 1;
    localparam QBUF_DEPTH = 1 << QPTR_W;

    // Check row fields within a lane
    localparam ROW_M1_LSB = 0;
    localparam ROW_M2_LSB = MIN_W;
    localparam ROW_IDX_LSB = 2 * MIN_W;
    localparam ROW_P_BIT = 2 * MIN_W + EDGE_W;

    // Q buffer fields above the lane entries
    localparam QB_ADDR_LSB = POST_DW;
    localparam QB_ROT_LSB = POST_DW + WORD_W;
    localparam QB_LAST_BIT = POST_DW + WORD_W + LANES_W;

    genvar lane;

    // Scale a minimum by alpha in sixteenths
    //
    // The product keeps its fraction bits only to drop them.
    /* verilator lint_off UNUSEDSIGNAL */
    function [MIN_W-1:0] scale_min;
        input [MIN_W-1:0] value;
        input [4:0] factor;
        reg [SCALE_W-1:0] product;
        begin
            product   = value * factor;
            scale_min = product[4+:MIN_W];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Memory ports
    wire                    post_rd_en;
    wire [      WORD_W-1:0] post_rd_addr;
    wire [     POST_DW-1:0] post_rd_data;
    wire                    post_wr_en;
    wire [      WORD_W-1:0] post_wr_addr;
    wire [     POST_DW-1:0] post_wr_data;
    wire                    row_rd_en;
    wire [    ROW_ADDR_W:0] row_rd_addr;
    wire [      ROW_DW-1:0] row_rd_data;
    wire                    row_wr_en;
    wire [    ROW_ADDR_W:0] row_wr_addr;
    wire [      ROW_DW-1:0] row_wr_data;
    wire                    esign_rd_en;
    wire [  ESIGN_ADDR_W:0] esign_rd_addr;
    wire [       LANES-1:0] esign_rd_data;
    wire                    esign_wr_en;
    wire [  ESIGN_ADDR_W:0] esign_wr_addr;
    wire [       LANES-1:0] esign_wr_data;
    wire                    qbuf_wr_en;
    wire [      QPTR_W-1:0] qbuf_wr_addr;
    wire [     QBUF_DW-1:0] qbuf_wr_data;
    wire [     QBUF_DW-1:0] qbuf_rd_data;
    wire [             1:0] dm_rd_en;
    wire [    2*WORD_W-1:0] dm_rd_addr;
    wire [     2*LANES-1:0] dm_rd_data;
    wire                    dm_wr_en;
    wire [      WORD_W-1:0] dm_wr_addr;
    wire [       LANES-1:0] dm_wr_data;

    // Read phase, stage 1
    reg                     i1_valid_reg;
    wire                    i1_valid_next;
    reg  [      WORD_W-1:0] i1_addr_reg;
    reg  [     LANES_W-1:0] i1_rot_reg;
    reg  [      EDGE_W-1:0] i1_edge_reg;
    reg                     i1_first_use_reg;
    reg                     i1_last_use_reg;
    reg                     i1_group_first_reg;
    reg                     i1_group_last_reg;
    reg                     i1_rebuild_reg;
    reg                     i1_iter_reg;
    reg                     i1_fresh_reg;
    reg  [      QPTR_W-1:0] i1_qptr_reg;
    reg  [ESIGN_ADDR_W-1:0] i1_esign_addr_reg;
    reg  [  ROW_ADDR_W-1:0] i1_row_addr_reg;

    // Read phase, stage 2
    reg                     i2_valid_reg;
    wire                    i2_valid_next;
    reg  [      WORD_W-1:0] i2_addr_reg;
    reg  [     LANES_W-1:0] i2_rot_reg;
    reg  [      EDGE_W-1:0] i2_edge_reg;
    reg                     i2_first_use_reg;
    reg                     i2_last_use_reg;
    reg                     i2_group_first_reg;
    reg                     i2_group_last_reg;
    reg                     i2_rebuild_reg;
    reg                     i2_iter_reg;
    reg                     i2_fresh_reg;
    reg  [      QPTR_W-1:0] i2_qptr_reg;
    reg  [ESIGN_ADDR_W-1:0] i2_esign_addr_reg;
    reg  [  ROW_ADDR_W-1:0] i2_row_addr_reg;
    reg  [     POST_DW-1:0] i2_post_reg;
    reg  [       LANES-1:0] i2_esign_reg;
    reg  [       LANES-1:0] i2_dm_reg;
    reg  [      ROW_DW-1:0] row_reg;
    wire [      ROW_DW-1:0] row_next;

    // Read phase, stage 3
    reg                     i3_valid_reg;
    wire                    i3_valid_next;
    reg  [      WORD_W-1:0] i3_addr_reg;
    reg  [     LANES_W-1:0] i3_rot_reg;
    reg  [      EDGE_W-1:0] i3_edge_reg;
    reg                     i3_first_use_reg;
    reg                     i3_last_use_reg;
    reg                     i3_group_first_reg;
    reg                     i3_group_last_reg;
    reg                     i3_rebuild_reg;
    reg                     i3_iter_reg;
    reg  [      QPTR_W-1:0] i3_qptr_reg;
    reg  [ESIGN_ADDR_W-1:0] i3_esign_addr_reg;
    reg  [  ROW_ADDR_W-1:0] i3_row_addr_reg;
    reg  [     POST_DW-1:0] i3_post_reg;
    wire [     POST_DW-1:0] i3_post_next;
    reg  [       LANES-1:0] i3_dm_reg;
    wire [       LANES-1:0] i3_dm_next;
    reg  [ LANES*MSG_W-1:0] i3_msg_reg;
    wire [ LANES*MSG_W-1:0] i3_msg_next;

    // Read phase, stage 4
    reg                     i4_valid_reg;
    wire                    i4_valid_next;
    reg  [      WORD_W-1:0] i4_addr_reg;
    reg  [     LANES_W-1:0] i4_rot_reg;
    reg  [      EDGE_W-1:0] i4_edge_reg;
    reg                     i4_last_use_reg;
    reg                     i4_group_first_reg;
    reg                     i4_group_last_reg;
    reg                     i4_rebuild_reg;
    reg                     i4_iter_reg;
    reg  [      QPTR_W-1:0] i4_qptr_reg;
    reg  [ESIGN_ADDR_W-1:0] i4_esign_addr_reg;
    reg  [  ROW_ADDR_W-1:0] i4_row_addr_reg;
    reg  [     POST_DW-1:0] i4_var_reg;
    reg  [ LANES*MIN_W-1:0] i4_mag_reg;

    // Check node state of the group in its read phase
    reg  [ LANES*MIN_W-1:0] min1_reg;
    wire [ LANES*MIN_W-1:0] min1_next;
    reg  [ LANES*MIN_W-1:0] min2_reg;
    wire [ LANES*MIN_W-1:0] min2_next;
    reg  [LANES*EDGE_W-1:0] idx_reg;
    wire [LANES*EDGE_W-1:0] idx_next;
    reg  [       LANES-1:0] prod_reg;
    wire [       LANES-1:0] prod_next;
    reg  [       LANES-1:0] parity_reg;
    wire [       LANES-1:0] parity_next;

    // Group close and the message of the group in its write phase
    reg                     lat_valid_reg;
    wire                    lat_valid_next;
    reg                     lat_iter_reg;
    reg  [  ROW_ADDR_W-1:0] lat_row_addr_reg;
    reg  [      ROW_DW-1:0] pend_reg;
    wire [      ROW_DW-1:0] pend_next;
    reg                     grp_valid_reg;
    wire                    grp_valid_next;
    reg                     grp_zero_reg;
    wire                    grp_zero_next;
    reg  [       LANES_W:0] grp_unsat_reg;
    reg  [       LANES_W:0] grp_unsat_next;

    // Write phase, stage 1
    reg                     w1_valid_reg;
    wire                    w1_valid_next;
    reg                     w1_post_en_reg;
    reg                     w1_ext_en_reg;
    reg                     w1_msg_en_reg;
    reg  [ LANES*MIN_W-1:0] w1_mag_reg;
    wire [ LANES*MIN_W-1:0] w1_mag_next;
    reg  [       LANES-1:0] w1_prod_reg;

    // Write phase, stage 2
    reg                     w2_valid_reg;
    wire                    w2_valid_next;
    reg                     w2_post_en_reg;
    reg                     w2_ext_reg;
    wire                    w2_ext_next;
    reg  [      WORD_W-1:0] w2_addr_reg;
    reg  [     LANES_W-1:0] w2_rot_reg;
    reg  [     POST_DW-1:0] w2_post_reg;
    wire [     POST_DW-1:0] w2_post_next;

    // Write phase, stage 3
    reg                     w3_valid_reg;
    wire                    w3_valid_next;
    reg                     w3_post_en_reg;
    reg                     w3_ext_reg;
    reg  [      WORD_W-1:0] w3_addr_reg;
    reg  [     POST_DW-1:0] w3_post_reg;
    wire [     POST_DW-1:0] w3_post_next;

    // Write phase, stage 4
    reg                     w4_valid_reg;
    wire                    w4_valid_next;
    reg                     w4_ext_reg;
    reg  [      WORD_W-1:0] w4_addr_reg;
    reg  [LANES*POST_W-1:0] w4_post_reg;
    wire [LANES*POST_W-1:0] w4_post_next;
    wire [       LANES-1:0] w4_decision;

    // Load and copy
    reg                     ld1_valid_reg;
    wire                    ld1_valid_next;
    reg  [      WORD_W-1:0] ld1_addr_reg;
    reg                     ld2_valid_reg;
    wire                    ld2_valid_next;
    reg  [      WORD_W-1:0] ld2_addr_reg;
    wire [     POST_DW-1:0] ld2_post;
    reg                     cp1_valid_reg;
    wire                    cp1_valid_next;
    reg  [      WORD_W-1:0] cp1_addr_reg;
    wire [       LANES-1:0] cp1_prev;

    // Egress read
    reg                     eg_ctx_reg;
    wire                    eg_ctx_next;
    reg  [       LANES-1:0] eg_data_reg;
    wire [       LANES-1:0] eg_data_next;

    // Valid flags
    assign i1_valid_next  = is_valid & ~flush;
    assign i2_valid_next  = i1_valid_reg & ~flush;
    assign i3_valid_next  = i2_valid_reg & ~flush;
    assign i4_valid_next  = i3_valid_reg & ~flush;
    assign lat_valid_next = i4_valid_reg & i4_group_last_reg & ~flush;
    assign grp_valid_next = lat_valid_reg & ~flush;
    assign w1_valid_next  = wr_valid & ~flush;
    assign w2_valid_next  = w1_valid_reg & ~flush;
    assign w3_valid_next  = w2_valid_reg & ~flush;
    assign w4_valid_next  = w3_valid_reg & ~flush;
    assign ld1_valid_next = ld_valid & ~flush;
    assign ld2_valid_next = ld1_valid_reg & ~flush;
    assign cp1_valid_next = cp_valid & ~flush;

    always @(posedge clk) begin
        if (!rst_n) begin
            i1_valid_reg  <= 1'b0;
            i2_valid_reg  <= 1'b0;
            i3_valid_reg  <= 1'b0;
            i4_valid_reg  <= 1'b0;
            lat_valid_reg <= 1'b0;
            grp_valid_reg <= 1'b0;
            w1_valid_reg  <= 1'b0;
            w2_valid_reg  <= 1'b0;
            w3_valid_reg  <= 1'b0;
            w4_valid_reg  <= 1'b0;
            ld1_valid_reg <= 1'b0;
            ld2_valid_reg <= 1'b0;
            cp1_valid_reg <= 1'b0;
        end else begin
            i1_valid_reg  <= i1_valid_next;
            i2_valid_reg  <= i2_valid_next;
            i3_valid_reg  <= i3_valid_next;
            i4_valid_reg  <= i4_valid_next;
            lat_valid_reg <= lat_valid_next;
            grp_valid_reg <= grp_valid_next;
            w1_valid_reg  <= w1_valid_next;
            w2_valid_reg  <= w2_valid_next;
            w3_valid_reg  <= w3_valid_next;
            w4_valid_reg  <= w4_valid_next;
            ld1_valid_reg <= ld1_valid_next;
            ld2_valid_reg <= ld2_valid_next;
            cp1_valid_reg <= cp1_valid_next;
        end
    end

    // Issue the reads of a block
    assign post_rd_en    = is_valid | cp_valid;
    assign post_rd_addr  = cp_valid ? cp_addr : is_addr;
    assign row_rd_en     = is_valid & is_group_first;
    assign row_rd_addr   = {ctx, is_row_addr};
    assign esign_rd_en   = is_valid;
    assign esign_rd_addr = {ctx, is_esign_addr};

    always @(posedge clk) begin
        i1_addr_reg        <= is_addr;
        i1_rot_reg         <= is_rot;
        i1_edge_reg        <= is_edge;
        i1_first_use_reg   <= is_first_use;
        i1_last_use_reg    <= is_last_use;
        i1_group_first_reg <= is_group_first;
        i1_group_last_reg  <= is_group_last;
        i1_rebuild_reg     <= is_rebuild;
        i1_iter_reg        <= is_iter;
        i1_fresh_reg       <= is_fresh;
        i1_qptr_reg        <= is_qptr;
        i1_esign_addr_reg  <= is_esign_addr;
        i1_row_addr_reg    <= is_row_addr;
    end

    // Hold the read data and the check row of the group
    assign row_next = (i1_valid_reg & i1_group_first_reg) ? row_rd_data : row_reg;

    always @(posedge clk) begin
        i2_addr_reg        <= i1_addr_reg;
        i2_rot_reg         <= i1_rot_reg;
        i2_edge_reg        <= i1_edge_reg;
        i2_first_use_reg   <= i1_first_use_reg;
        i2_last_use_reg    <= i1_last_use_reg;
        i2_group_first_reg <= i1_group_first_reg;
        i2_group_last_reg  <= i1_group_last_reg;
        i2_rebuild_reg     <= i1_rebuild_reg;
        i2_iter_reg        <= i1_iter_reg;
        i2_fresh_reg       <= i1_fresh_reg;
        i2_qptr_reg        <= i1_qptr_reg;
        i2_esign_addr_reg  <= i1_esign_addr_reg;
        i2_row_addr_reg    <= i1_row_addr_reg;
        i2_post_reg        <= post_rd_data;
        i2_esign_reg       <= esign_rd_data;
        i2_dm_reg          <= ctx ? dm_rd_data[LANES+:LANES] : dm_rd_data[0+:LANES];
        row_reg            <= row_next;
    end

    // Expand channel codes and code extrinsic values
    //
    // Neither has a register of its own, so the exchange latency is
    // unchanged. The coder lengthens the write path into the interleaver's
    // write data register, which now holds codes.
    wire [ LLR_DW-1:0] channel;
    wire [ LLR_DW-1:0] w4_ext_data;
    wire [CODE_DW-1:0] w4_ext_code;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            srg_xc_expander #(
                .LEVELS(`SRG_LAMBDA_E)
            ) u_expand (
                .code (xd_rd_data[lane*CODE_W+:CODE_W]),
                .value(channel[lane*LLR_W+:LLR_W])
            );

            srg_xc_coder #(
                .LEVELS(`SRG_LAMBDA_D)
            ) u_code (
                .value(w4_ext_data[lane*LLR_W+:LLR_W]),
                .code (w4_ext_code[lane*CODE_W+:CODE_W])
            );
        end
    endgenerate

    // Pick the source, rotate into check order and form the old messages
    wire [POST_DW-1:0] i2_source;
    wire               i2_use_lambda;

    assign i2_use_lambda = i2_rebuild_reg & i2_first_use_reg;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_source
            wire [LLR_W-1:0] lambda;

            assign lambda = channel[lane*LLR_W+:LLR_W];
            assign i2_source[lane*ENTRY_W+:ENTRY_W] = i2_use_lambda ?
                {1'b0, {(POST_W - LLR_W) {lambda[LLR_W-1]}}, lambda} :
                i2_post_reg[lane*ENTRY_W+:ENTRY_W];
        end
    endgenerate

    srg_ldpc_rot #(
        .LANES  (LANES),
        .LANES_W(LANES_W),
        .LANE_W (ENTRY_W),
        .INVERSE(0)
    ) u_rot_post (
        .data_in (i2_source),
        .rot     (i2_rot_reg),
        .data_out(i3_post_next)
    );

    srg_ldpc_rot #(
        .LANES  (LANES),
        .LANES_W(LANES_W),
        .LANE_W (1),
        .INVERSE(0)
    ) u_rot_dm (
        .data_in (i2_dm_reg),
        .rot     (i2_rot_reg),
        .data_out(i3_dm_next)
    );

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_old_msg
            wire [ROW_W-1:0] row;
            wire [MIN_W-1:0] mag;
            wire             negative;

            assign row = row_reg[lane*ROW_W+:ROW_W];
            assign mag = (i2_edge_reg == row[ROW_IDX_LSB+:EDGE_W]) ? row[ROW_M2_LSB+:MIN_W] : row[ROW_M1_LSB+:MIN_W];
            assign negative = row[ROW_P_BIT] ^ i2_esign_reg[lane];

            // Rebuilding adds the old message, so it is stored negated
            assign i3_msg_next[lane*MSG_W+:MSG_W] = i2_fresh_reg ? {MSG_W{1'b0}} :
                                                    (i2_rebuild_reg ^ negative) ? -{1'b0, mag} : {1'b0, mag};
        end
    endgenerate

    always @(posedge clk) begin
        i3_addr_reg        <= i2_addr_reg;
        i3_rot_reg         <= i2_rot_reg;
        i3_edge_reg        <= i2_edge_reg;
        i3_first_use_reg   <= i2_first_use_reg;
        i3_last_use_reg    <= i2_last_use_reg;
        i3_group_first_reg <= i2_group_first_reg;
        i3_group_last_reg  <= i2_group_last_reg;
        i3_rebuild_reg     <= i2_rebuild_reg;
        i3_iter_reg        <= i2_iter_reg;
        i3_qptr_reg        <= i2_qptr_reg;
        i3_esign_addr_reg  <= i2_esign_addr_reg;
        i3_row_addr_reg    <= i2_row_addr_reg;
        i3_post_reg        <= i3_post_next;
        i3_dm_reg          <= i3_dm_next;
        i3_msg_reg         <= i3_msg_next;
    end

    // Form the variable messages and the decisions under check
    wire [POST_DW-1:0] i4_var_next;
    wire [LANES*MIN_W-1:0] i4_mag_next;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_var
            wire signed [POST_W-1:0] post;
            wire                     prev;
            wire signed [ MSG_W-1:0] msg;
            wire signed [ SUM_W-1:0] post_wide;
            wire signed [ SUM_W-1:0] msg_wide;
            wire signed [ SUM_W-1:0] sum;
            wire signed [POST_W-1:0] q;
            wire        [POST_W-1:0] q_abs;
            wire                     decision;

            assign post = i3_post_reg[lane*ENTRY_W+:POST_W];
            assign prev = i3_post_reg[lane*ENTRY_W+POST_W];
            assign msg = i3_msg_reg[lane*MSG_W+:MSG_W];

            assign post_wide = {{(SUM_W - POST_W) {post[POST_W-1]}}, post};
            assign msg_wide = {{(SUM_W - MSG_W) {msg[MSG_W-1]}}, msg};
            assign sum = post_wide - msg_wide;
            assign q   = (sum > POST_MAX) ? POST_MAX[POST_W-1:0] :
                         (sum < -POST_MAX) ? -POST_MAX[POST_W-1:0] : sum[POST_W-1:0];
            assign q_abs = q[POST_W-1] ? -q : q;

            assign decision = i3_rebuild_reg ? i3_dm_reg[lane] :
                              (i3_iter_reg & ~i3_first_use_reg) ? prev : post[POST_W-1];

            assign i4_var_next[lane*ENTRY_W+:ENTRY_W] = {decision, q};
            assign i4_mag_next[lane*MIN_W+:MIN_W] = (q_abs > MIN_MAX) ? MIN_MAX[MIN_W-1:0] : q_abs[MIN_W-1:0];
        end
    endgenerate

    always @(posedge clk) begin
        i4_addr_reg        <= i3_addr_reg;
        i4_rot_reg         <= i3_rot_reg;
        i4_edge_reg        <= i3_edge_reg;
        i4_last_use_reg    <= i3_last_use_reg;
        i4_group_first_reg <= i3_group_first_reg;
        i4_group_last_reg  <= i3_group_last_reg;
        i4_rebuild_reg     <= i3_rebuild_reg;
        i4_iter_reg        <= i3_iter_reg;
        i4_qptr_reg        <= i3_qptr_reg;
        i4_esign_addr_reg  <= i3_esign_addr_reg;
        i4_row_addr_reg    <= i3_row_addr_reg;
        i4_var_reg         <= i4_var_next;
        i4_mag_reg         <= i4_mag_next;
    end

    // Update the check nodes and the syndrome
    wire [LANES-1:0] q_sign;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_cnu
            wire [ MIN_W-1:0] q_mag;
            wire              q_negative;
            wire              decision;
            wire [ MIN_W-1:0] base_min1;
            wire [ MIN_W-1:0] base_min2;
            wire [EDGE_W-1:0] base_idx;
            wire              base_prod;
            wire              base_parity;
            wire              below_min1;
            wire              below_min2;

            assign q_mag = i4_mag_reg[lane*MIN_W+:MIN_W];
            assign q_negative = i4_var_reg[lane*ENTRY_W+POST_W-1];
            assign decision = i4_var_reg[lane*ENTRY_W+POST_W];

            assign base_min1 = i4_group_first_reg ? MIN_MAX[MIN_W-1:0] : min1_reg[lane*MIN_W+:MIN_W];
            assign base_min2 = i4_group_first_reg ? MIN_MAX[MIN_W-1:0] : min2_reg[lane*MIN_W+:MIN_W];
            assign base_idx = i4_group_first_reg ? {EDGE_W{1'b0}} : idx_reg[lane*EDGE_W+:EDGE_W];
            assign base_prod = i4_group_first_reg ? 1'b0 : prod_reg[lane];
            assign base_parity = i4_group_first_reg ? 1'b0 : parity_reg[lane];
            assign below_min1 = q_mag < base_min1;
            assign below_min2 = q_mag < base_min2;

            assign min1_next[lane*MIN_W+:MIN_W] = ~i4_valid_reg ? min1_reg[lane*MIN_W+:MIN_W] :
                                                  below_min1 ? q_mag : base_min1;
            assign min2_next[lane*MIN_W+:MIN_W] = ~i4_valid_reg ? min2_reg[lane*MIN_W+:MIN_W] :
                                                  below_min1 ? base_min1 :
                                                  below_min2 ? q_mag : base_min2;
            assign idx_next[lane*EDGE_W+:EDGE_W] = ~i4_valid_reg ? idx_reg[lane*EDGE_W+:EDGE_W] :
                                                   below_min1 ? i4_edge_reg : base_idx;
            assign prod_next[lane] = ~i4_valid_reg ? prod_reg[lane] : base_prod ^ q_negative;
            assign parity_next[lane] = ~i4_valid_reg ? parity_reg[lane] : base_parity ^ decision;

            assign q_sign[lane] = q_negative;
        end
    endgenerate

    always @(posedge clk) begin
        min1_reg   <= min1_next;
        min2_reg   <= min2_next;
        idx_reg    <= idx_next;
        prod_reg   <= prod_next;
        parity_reg <= parity_next;
    end

    // Keep the variable messages for the write phase
    assign qbuf_wr_en = i4_valid_reg & (i4_rebuild_reg | i4_iter_reg);
    assign qbuf_wr_addr = i4_qptr_reg;
    assign qbuf_wr_data = {i4_last_use_reg, i4_rot_reg, i4_addr_reg, i4_var_reg};

    // Store the new edge signs
    assign esign_wr_en = i4_valid_reg & i4_iter_reg;
    assign esign_wr_addr = {ctx, i4_esign_addr_reg};
    assign esign_wr_data = q_sign;

    // Close the group: scale the minima and store the check row
    always @(posedge clk) begin
        lat_iter_reg     <= i4_iter_reg;
        lat_row_addr_reg <= i4_row_addr_reg;
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_scale
            wire [MIN_W-1:0] scaled1;
            wire [MIN_W-1:0] scaled2;

            assign scaled1 = scale_min(min1_reg[lane*MIN_W+:MIN_W], alpha);
            assign scaled2 = scale_min(min2_reg[lane*MIN_W+:MIN_W], alpha);

            assign pend_next[lane*ROW_W+ROW_M1_LSB+:MIN_W]   = lat_valid_reg ? scaled1 : pend_reg[lane*ROW_W+ROW_M1_LSB+:MIN_W];
            assign pend_next[lane*ROW_W+ROW_M2_LSB+:MIN_W]   = lat_valid_reg ? scaled2 : pend_reg[lane*ROW_W+ROW_M2_LSB+:MIN_W];
            assign pend_next[lane*ROW_W+ROW_IDX_LSB+:EDGE_W] = lat_valid_reg ? idx_reg[lane*EDGE_W+:EDGE_W] : pend_reg[lane*ROW_W+ROW_IDX_LSB+:EDGE_W];
            assign pend_next[lane*ROW_W+ROW_P_BIT] = lat_valid_reg ? prod_reg[lane] : pend_reg[lane*ROW_W+ROW_P_BIT];
        end
    endgenerate

    assign row_wr_en   = lat_valid_reg & lat_iter_reg;
    assign row_wr_addr = {ctx, lat_row_addr_reg};
    assign row_wr_data = pend_next;

    // Count the unsatisfied checks of the group
    integer count_lane;

    always @* begin
        grp_unsat_next = {(LANES_W + 1) {1'b0}};
        for (count_lane = 0; count_lane < LANES; count_lane = count_lane + 1) begin
            grp_unsat_next = grp_unsat_next + parity_reg[count_lane];
        end
    end

    assign grp_zero_next = ~|parity_reg;

    always @(posedge clk) begin
        pend_reg      <= pend_next;
        grp_zero_reg  <= grp_zero_next;
        grp_unsat_reg <= grp_unsat_next;
    end

    assign grp_valid = grp_valid_reg;
    assign grp_zero  = grp_zero_reg;
    assign grp_unsat = grp_unsat_reg;

    // Write phase: pick each lane's new message magnitude
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_new_mag
            wire [EDGE_W-1:0] pend_idx;
            wire [ MIN_W-1:0] pend_m1;
            wire [ MIN_W-1:0] pend_m2;

            assign pend_idx = pend_reg[lane*ROW_W+ROW_IDX_LSB+:EDGE_W];
            assign pend_m1 = pend_reg[lane*ROW_W+ROW_M1_LSB+:MIN_W];
            assign pend_m2 = pend_reg[lane*ROW_W+ROW_M2_LSB+:MIN_W];
            assign w1_mag_next[lane*MIN_W+:MIN_W] = (wr_edge == pend_idx) ? pend_m2 : pend_m1;
        end
    endgenerate

    always @(posedge clk) begin
        w1_post_en_reg <= wr_post_en;
        w1_ext_en_reg  <= wr_ext_en;
        w1_msg_en_reg  <= wr_msg_en;
        w1_mag_reg     <= w1_mag_next;
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_prod
            always @(posedge clk) begin
                w1_prod_reg[lane] <= pend_reg[lane*ROW_W+ROW_P_BIT];
            end
        end
    endgenerate

    // Add the new message
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_post
            wire signed [POST_W-1:0] q;
            wire                     prev;
            wire        [ MIN_W-1:0] mag;
            wire                     negative;
            wire signed [ MSG_W-1:0] msg;
            wire signed [ SUM_W-1:0] sum;
            wire signed [POST_W-1:0] post;

            assign q = qbuf_rd_data[lane*ENTRY_W+:POST_W];
            assign prev = qbuf_rd_data[lane*ENTRY_W+POST_W];
            assign mag = w1_msg_en_reg ? w1_mag_reg[lane*MIN_W+:MIN_W] : {MIN_W{1'b0}};
            assign negative = w1_prod_reg[lane] ^ q[POST_W-1];
            assign msg = negative ? -{1'b0, mag} : {1'b0, mag};
            assign sum = {{(SUM_W - POST_W) {q[POST_W-1]}}, q} + {{(SUM_W - MSG_W) {msg[MSG_W-1]}}, msg};
            assign post     = (sum > POST_MAX) ? POST_MAX[POST_W-1:0] :
                              (sum < -POST_MAX) ? -POST_MAX[POST_W-1:0] : sum[POST_W-1:0];

            assign w2_post_next[lane*ENTRY_W+:ENTRY_W] = {prev, post};
        end
    endgenerate

    assign w2_ext_next = w1_ext_en_reg & qbuf_rd_data[QB_LAST_BIT];

    always @(posedge clk) begin
        w2_post_en_reg <= w1_post_en_reg;
        w2_ext_reg     <= w2_ext_next;
        w2_addr_reg    <= qbuf_rd_data[QB_ADDR_LSB+:WORD_W];
        w2_rot_reg     <= qbuf_rd_data[QB_ROT_LSB+:LANES_W];
        w2_post_reg    <= w2_post_next;
    end

    // Rotate back into posterior word order
    srg_ldpc_rot #(
        .LANES  (LANES),
        .LANES_W(LANES_W),
        .LANE_W (ENTRY_W),
        .INVERSE(1)
    ) u_rot_back (
        .data_in (w2_post_reg),
        .rot     (w2_rot_reg),
        .data_out(w3_post_next)
    );

    always @(posedge clk) begin
        w3_post_en_reg <= w2_post_en_reg;
        w3_ext_reg     <= w2_ext_reg;
        w3_addr_reg    <= w2_addr_reg;
        w3_post_reg    <= w3_post_next;
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_w4_post
            assign w4_post_next[lane*POST_W+:POST_W] = w3_post_reg[lane*ENTRY_W+:POST_W];
        end
    endgenerate

    always @(posedge clk) begin
        w4_ext_reg  <= w3_ext_reg;
        w4_addr_reg <= w3_addr_reg;
        w4_post_reg <= w4_post_next;
    end

    // Extrinsic LLRs and decisions of the last use, one cycle after the
    // posterior write because the channel LLR is read from a registered address
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ext
            wire signed [POST_W-1:0] post;
            wire signed [ LLR_W-1:0] lambda;
            wire signed [ SUM_W-1:0] diff;

            assign post = w4_post_reg[lane*POST_W+:POST_W];
            assign lambda = channel[lane*LLR_W+:LLR_W];
            assign diff = {{(SUM_W - POST_W) {post[POST_W-1]}}, post} - {{(SUM_W - LLR_W) {lambda[LLR_W-1]}}, lambda};

            assign w4_ext_data[lane*LLR_W+:LLR_W] = (diff > MIN_MAX) ? MIN_MAX[LLR_W-1:0] :
                                                    (diff < -MIN_MAX) ? -MIN_MAX[LLR_W-1:0] : diff[LLR_W-1:0];
            assign w4_decision[lane] = post[POST_W-1];
        end
    endgenerate

    assign rt_valid = w3_valid_reg & w3_post_en_reg;
    assign rt_addr  = w3_addr_reg;

    // Load sweep
    always @(posedge clk) begin
        ld1_addr_reg <= ld_addr;
        ld2_addr_reg <= ld1_addr_reg;
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_load
            wire [LLR_W-1:0] lambda;

            assign lambda = channel[lane*LLR_W+:LLR_W];
            assign ld2_post[lane*ENTRY_W+:ENTRY_W] = {
                1'b0, {(POST_W - LLR_W) {lambda[LLR_W-1]}}, lambda
            };
        end
    endgenerate

    // Copy of the stored decisions
    always @(posedge clk) begin
        cp1_addr_reg <= cp_addr;
    end

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_copy
            assign cp1_prev[lane] = post_rd_data[lane*ENTRY_W+POST_W];
        end
    endgenerate

    // Posterior write port
    assign post_wr_en   = (w3_valid_reg & w3_post_en_reg) | ld2_valid_reg;
    assign post_wr_addr = ld2_valid_reg ? ld2_addr_reg : w3_addr_reg;
    assign post_wr_data = ld2_valid_reg ? ld2_post : w3_post_reg;

    // Exchange context port
    wire xd_rd_issue;
    wire xd_rd_ext;

    assign xd_rd_issue = is_valid & is_rebuild & is_first_use;
    assign xd_rd_ext   = w2_valid_reg & w2_ext_reg;
    assign xd_rd_en    = xd_rd_issue | xd_rd_ext | ld_valid;
    assign xd_rd_addr  = ld_valid ? ld_addr : xd_rd_ext ? w2_addr_reg : is_addr;
    assign xd_wr_en    = w4_valid_reg & w4_ext_reg;
    assign xd_wr_addr  = w4_addr_reg;
    assign xd_wr_data  = w4_ext_code;

    // Decision memory ports
    wire       dec_dm_rd;
    wire [1:0] eg_sel;

    assign dec_dm_rd = is_valid & is_rebuild;
    assign eg_sel[0] = eg_dm_rd_en & ~eg_dm_rd_ctx;
    assign eg_sel[1] = eg_dm_rd_en & eg_dm_rd_ctx;
    assign dm_rd_en[0] = eg_sel[0] | (dec_dm_rd & ~ctx);
    assign dm_rd_en[1] = eg_sel[1] | (dec_dm_rd & ctx);
    assign dm_rd_addr[0+:WORD_W] = eg_sel[0] ? eg_dm_rd_addr : is_addr;
    assign dm_rd_addr[WORD_W+:WORD_W] = eg_sel[1] ? eg_dm_rd_addr : is_addr;
    assign dm_wr_en = (w4_valid_reg & w4_ext_reg) | cp1_valid_reg;
    assign dm_wr_addr = cp1_valid_reg ? cp1_addr_reg : w4_addr_reg;
    assign dm_wr_data = cp1_valid_reg ? cp1_prev : w4_decision;

    assign eg_ctx_next = eg_dm_rd_ctx;
    assign eg_data_next = eg_ctx_reg ? dm_rd_data[LANES+:LANES] : dm_rd_data[0+:LANES];

    always @(posedge clk) begin
        eg_ctx_reg  <= eg_ctx_next;
        eg_data_reg <= eg_data_next;
    end

    assign eg_dm_rd_data = eg_data_reg;

    // Memories
    srg_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(POST_DW)
    ) u_post (
        .clk    (clk),
        .rd_en  (post_rd_en),
        .rd_addr(post_rd_addr),
        .rd_data(post_rd_data),
        .wr_en  (post_wr_en),
        .wr_addr(post_wr_addr),
        .wr_data(post_wr_data)
    );

    srg_ram_1r1w #(
        .DEPTH(2 << ROW_ADDR_W),
        .WIDTH(ROW_DW)
    ) u_row (
        .clk    (clk),
        .rd_en  (row_rd_en),
        .rd_addr(row_rd_addr),
        .rd_data(row_rd_data),
        .wr_en  (row_wr_en),
        .wr_addr(row_wr_addr),
        .wr_data(row_wr_data)
    );

    srg_ram_1r1w #(
        .DEPTH(2 << ESIGN_ADDR_W),
        .WIDTH(LANES)
    ) u_esign (
        .clk    (clk),
        .rd_en  (esign_rd_en),
        .rd_addr(esign_rd_addr),
        .rd_data(esign_rd_data),
        .wr_en  (esign_wr_en),
        .wr_addr(esign_wr_addr),
        .wr_data(esign_wr_data)
    );

    srg_ram_1r1w #(
        .DEPTH(QBUF_DEPTH),
        .WIDTH(QBUF_DW)
    ) u_qbuf (
        .clk    (clk),
        .rd_en  (wr_valid),
        .rd_addr(wr_qptr),
        .rd_data(qbuf_rd_data),
        .wr_en  (qbuf_wr_en),
        .wr_addr(qbuf_wr_addr),
        .wr_data(qbuf_wr_data)
    );

    srg_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(LANES)
    ) u_dm0 (
        .clk    (clk),
        .rd_en  (dm_rd_en[0]),
        .rd_addr(dm_rd_addr[0+:WORD_W]),
        .rd_data(dm_rd_data[0+:LANES]),
        .wr_en  (dm_wr_en & ~ctx),
        .wr_addr(dm_wr_addr),
        .wr_data(dm_wr_data)
    );

    srg_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(LANES)
    ) u_dm1 (
        .clk    (clk),
        .rd_en  (dm_rd_en[1]),
        .rd_addr(dm_rd_addr[WORD_W+:WORD_W]),
        .rd_data(dm_rd_data[LANES+:LANES]),
        .wr_en  (dm_wr_en & ctx),
        .wr_addr(dm_wr_addr),
        .wr_data(dm_wr_data)
    );

endmodule
