// Helper invariants of the hazard proof
//
// These assertions tie the scheduler, the datapath and the owed-write
// tracker together, so the induction starts only from states a run can
// reach. They fall in four groups: pass state (0), front end (1), blocks
// in flight (2) and owed writes (3), which holds the two checks of the
// harness. A task proves the groups set in HAZARD_PROVE and assumes the
// others held one cycle earlier. This is sound when every group is proved
// by some task: at the first cycle a group fails, all groups held before.
// HAZARD_CHECKS_ONLY leaves the invariants out and keeps the two checks.

`ifndef HAZARD_PROVE
`define HAZARD_PROVE 15
`endif

// Assert an invariant of a proved group, or fold it into OK
`define HAZARD_CHECK(OK, GROUP, EXPR) \
    if (PROVE[GROUP]) assert (EXPR); \
    else OK = OK & (EXPR);

    localparam [3:0] PROVE = `HAZARD_PROVE;
    localparam QBUF = 1 << QPTR_W;
    localparam DEG_MAX = ENTRIES;
    localparam QB_ADDR_LSB = `SRG_LANES * (`SRG_POST_W + 1);
    localparam QB_W = QB_ADDR_LSB + WORD_W + LANES_W + 1;
    localparam DEG_W = EDGE_W + 1;
    localparam FIFO_DEPTH = 8;

    // Block fields in the issue queue, as in the scheduler
    localparam BF_EDGE = WORD_W + LANES_W;
    localparam BF_SWEEP = BF_EDGE + EDGE_W;
    localparam BF_GFIRST = BF_SWEEP + 5;
    localparam BF_GLAST = BF_GFIRST + 1;

    // Group fields on the way to the write phase, as in the scheduler
    localparam GF_QPTR = 3;
    localparam GF_DEG = GF_QPTR + QPTR_W;

`ifndef HAZARD_CHECKS_ONLY

    integer n;
    integer j;
    integer q;
    integer a;

    // Count the ones of bits 0 to LAST of an issue history
    function automatic [QPTR_W-1:0] ones;
        input [11:0] bits;
        input integer last;
        integer b;
        begin
            ones = {QPTR_W{1'b0}};
            for (b = 0; b < 12; b = b + 1) begin
                if (b <= last && bits[b]) begin
                    ones = ones + 1'b1;
                end
            end
        end
    endfunction

    // Name the scheduler state
    wire              issue;
    wire [QPTR_W-1:0] qptr;
    wire [QPTR_W-1:0] group_qptr;
    wire [      11:0] issued;
    wire [       6:0] gd_valid;
    wire [ DEG_W-1:0] wr_count;
    wire [QPTR_W-1:0] wr_qptr_now;
    wire              wr_writes;
    wire [       2:0] sweep_close;
    wire [       2:0] sweep_final;
    wire              final_pass;
    wire [QPTR_W-1:0] recent;

    assign issue       = u_sched.issue;
    assign qptr        = u_sched.qptr_reg;
    assign group_qptr  = u_sched.group_qptr_reg;
    assign issued      = u_sched.issued_reg;
    assign gd_valid    = u_sched.gd_valid_reg;
    assign wr_count    = u_sched.wr_count_reg;
    assign wr_qptr_now = u_sched.wr_qptr_reg;
    assign sweep_close = u_sched.iters_reg + 3'd2;
    assign final_pass  = u_sched.final_reg;
    assign wr_writes   = !(final_pass && u_sched.wr_sweep_reg == sweep_close);
    assign sweep_final = final_pass ? sweep_close : u_sched.iters_reg + 3'd1;
    assign recent      = ones(issued, 4);

    // Name the read phase stages: the issued block, then i1 to i4
    wire [       4:0] stage_valid;
    wire [       4:0] stage_writes;
    wire [       4:0] stage_glast;
    wire [WORD_W-1:0] stage_addr  [0:4];
    wire [QPTR_W-1:0] stage_qptr  [0:4];

    assign stage_valid[0]  = u_sched.is_valid_reg;
    assign stage_writes[0] = u_sched.is_rebuild_reg | u_sched.is_iter_reg;
    assign stage_glast[0]  = u_sched.is_group_last_reg;
    assign stage_addr[0]   = u_sched.is_addr_reg;
    assign stage_qptr[0]   = u_sched.is_qptr_reg;
    assign stage_valid[1]  = u_dp.i1_valid_reg;
    assign stage_writes[1] = u_dp.i1_rebuild_reg | u_dp.i1_iter_reg;
    assign stage_glast[1]  = u_dp.i1_group_last_reg;
    assign stage_addr[1]   = u_dp.i1_addr_reg;
    assign stage_qptr[1]   = u_dp.i1_qptr_reg;
    assign stage_valid[2]  = u_dp.i2_valid_reg;
    assign stage_writes[2] = u_dp.i2_rebuild_reg | u_dp.i2_iter_reg;
    assign stage_glast[2]  = u_dp.i2_group_last_reg;
    assign stage_addr[2]   = u_dp.i2_addr_reg;
    assign stage_qptr[2]   = u_dp.i2_qptr_reg;
    assign stage_valid[3]  = u_dp.i3_valid_reg;
    assign stage_writes[3] = u_dp.i3_rebuild_reg | u_dp.i3_iter_reg;
    assign stage_glast[3]  = u_dp.i3_group_last_reg;
    assign stage_addr[3]   = u_dp.i3_addr_reg;
    assign stage_qptr[3]   = u_dp.i3_qptr_reg;
    assign stage_valid[4]  = u_dp.i4_valid_reg;
    assign stage_writes[4] = u_dp.i4_rebuild_reg | u_dp.i4_iter_reg;
    assign stage_glast[4]  = u_dp.i4_group_last_reg;
    assign stage_addr[4]   = u_dp.i4_addr_reg;
    assign stage_qptr[4]   = u_dp.i4_qptr_reg;

    // Name the groups on their way to the write phase
    wire [QPTR_W-1:0] gd_qptr  [0:5];
    wire [ DEG_W-1:0] gd_deg   [0:5];
    wire [       5:0] gd_writes;

    genvar stage;
    generate
        for (stage = 0; stage < 6; stage = stage + 1) begin : g_gd
            assign gd_qptr[stage]   = u_sched.gd_data_reg[stage][GF_QPTR+:QPTR_W];
            assign gd_deg[stage]    = u_sched.gd_data_reg[stage][GF_DEG+:DEG_W];
            assign gd_writes[stage] = !(final_pass && u_sched.gd_data_reg[stage][2:0] == sweep_close);
        end
    endgenerate

    // Name the Q-buffer entries and the write phase stages
    wire [QBUF*QB_W-1:0] qbuf_mem;
    wire [  WORD_W-1:0] w1_addr;
    wire                w1_holds;
    wire                w2_holds;
    wire                w3_holds;

    assign qbuf_mem = u_dp.u_qbuf.g_keep.mem;
    assign w1_addr  = u_dp.u_qbuf.g_keep.rd_data_reg[QB_ADDR_LSB+:WORD_W];
    assign w1_holds = u_dp.w1_valid_reg && u_dp.w1_post_en_reg && w1_addr == watch;
    assign w2_holds = u_dp.w2_valid_reg && u_dp.w2_post_en_reg && u_dp.w2_addr_reg == watch;
    assign w3_holds = u_dp.w3_valid_reg && u_dp.w3_post_en_reg && u_dp.w3_addr_reg == watch;

    // Follow the open group: edge and sweep of the last block issued
    reg              open_reg;
    reg [EDGE_W-1:0] open_edge_reg;
    reg [       2:0] open_sweep_reg;
    wire             open_writes;

    assign open_writes = !(final_pass && open_sweep_reg == sweep_close);

    always @(posedge clk) begin
        if (state == ST_PREP) begin
            open_reg       <= 1'b0;
            open_sweep_reg <= 3'd0;
        end else if (issue) begin
            open_reg       <= !u_sched.head_glast;
            open_edge_reg  <= u_sched.head_edge;
            open_sweep_reg <= u_sched.head_sweep;
        end
    end

    // Follow the owed write-back: its slot, and whether its beat has come
    reg [QPTR_W-1:0] owed_qptr_reg;
    reg              owed_beaten_reg;

    always @(posedge clk) begin
        if (owe_load || owe_back) begin
            owed_qptr_reg   <= is_qptr;
            owed_beaten_reg <= 1'b0;
        end else if (wr_valid && wr_qptr == owed_qptr_reg) begin
            owed_beaten_reg <= 1'b1;
        end
    end

    // Groups in flight form one run of slots that ends at the issue
    // pointer: the group in its write phase, the delayed groups from oldest
    // to newest, then the open group. Counted back from the issue pointer,
    // SPAN slots are in flight, and the CLOSING newest of them belong to
    // close sweeps, which write nothing back.
    reg [QPTR_W-1:0] chain_ptr;
    reg              chain_have;
    reg              chain_ok;
    reg              chain_closing;
    reg [       2:0] chain_sweep;
    reg [QPTR_W-1:0] span;
    reg [QPTR_W-1:0] closing;
    integer          youngest;

    always @* begin
        chain_ok      = 1'b1;
        chain_have    = 1'b0;
        chain_closing = 1'b0;
        chain_sweep   = 3'd0;
        chain_ptr     = {QPTR_W{1'b0}};
        span          = {QPTR_W{1'b0}};
        closing       = {QPTR_W{1'b0}};
        if (wr_count != 0) begin
            chain_ptr     = wr_qptr_now + wr_count[QPTR_W-1:0];
            chain_have    = 1'b1;
            chain_closing = !wr_writes;
            chain_sweep   = u_sched.wr_sweep_reg;
            span          = wr_count[QPTR_W-1:0];
            closing       = wr_writes ? 0 : wr_count[QPTR_W-1:0];
        end
        for (j = 5; j >= 0; j = j - 1) begin
            if (gd_valid[j]) begin
                if (chain_have && gd_qptr[j] != chain_ptr) begin
                    chain_ok = 1'b0;
                end
                if (chain_closing && gd_writes[j]) begin
                    chain_ok = 1'b0;
                end
                chain_ptr     = gd_qptr[j] + gd_deg[j][QPTR_W-1:0];
                chain_have    = 1'b1;
                chain_closing = !gd_writes[j];
                chain_sweep   = u_sched.gd_data_reg[j][2:0];
                span          = span + gd_deg[j][QPTR_W-1:0];
                closing       = gd_writes[j] ? 0 : closing + gd_deg[j][QPTR_W-1:0];
            end
        end
        if (open_reg) begin
            if (chain_have && group_qptr != chain_ptr) begin
                chain_ok = 1'b0;
            end
            if (chain_closing && open_writes) begin
                chain_ok = 1'b0;
            end
            chain_ptr   = qptr;
            chain_have  = 1'b1;
            chain_sweep = open_sweep_reg;
            span = span + (qptr - group_qptr);
            closing = open_writes ? 0 : closing + (qptr - group_qptr);
        end
        if (chain_have && (chain_ptr != qptr || chain_sweep != open_sweep_reg)) begin
            chain_ok = 1'b0;
        end
    end

    always @* begin
        youngest = 7;
        for (j = 5; j >= 0; j = j - 1) begin
            if (gd_valid[j]) begin
                youngest = j;
            end
        end
    end

    // Pass state: parameters match the profile of the pass, units stay
    // empty outside their pass states, load beats come in address order,
    // and the scan leaves every layer 1 to DEG_MAX blocks long
    wire [HDR_W-1:0] pass_hdr;

    assign pass_hdr = hdr_reg[pass_ctx_reg];

    reg ok_params;
    reg ok_empty;
    reg ok_load;
    reg ok_scan;

    always @* begin
        ok_params = 1'b1;
        if (rst_n) begin
            for (n = 0; n < 2; n = n + 1) begin
                if (loaded_reg[n] || (dec_busy && pass_ctx_reg == n)) begin
                    `HAZARD_CHECK(ok_params, 0, legal_profile(hdr_reg[n], ent_reg[n]) && small_profile(hdr_reg[n]))
                end
            end
            if (dec_busy) begin
                `HAZARD_CHECK(ok_params, 0, u_sched.ctx_reg == pass_ctx_reg && u_sched.first_reg == pass_first_reg)
                `HAZARD_CHECK(ok_params, 0, u_sched.zdiv_reg == pass_hdr[`SRG_HDR_ZDIV])
                `HAZARD_CHECK(ok_params, 0, u_sched.nb_reg == pass_hdr[`SRG_HDR_NB])
                `HAZARD_CHECK(ok_params, 0, u_sched.mb_reg == pass_hdr[`SRG_HDR_MB])
                `HAZARD_CHECK(ok_params, 0, u_sched.nent_reg == pass_hdr[`SRG_HDR_NENT])
                `HAZARD_CHECK(ok_params, 0, u_sched.iters_reg <= 3'd3)
                `HAZARD_CHECK(ok_params, 0, pass_first_reg || loaded_reg[pass_ctx_reg])
            end
            if (state != ST_IDLE && state != ST_PREP) begin
                `HAZARD_CHECK(ok_params, 0, u_sched.k_reg == 4 && u_sched.words_reg == 4 * u_sched.nb_reg)
            end
            `HAZARD_CHECK(ok_params, 0, state <= 3'd5)
            `HAZARD_CHECK(ok_params, 0, dec_done == (state == 3'd5))
        end
    end

    always @* begin
        ok_empty = 1'b1;
        if (rst_n) begin
            if (state != ST_RUN) begin
                `HAZARD_CHECK(ok_empty, 0, stage_valid == 5'd0 && issued == 12'd0 && gd_valid == 7'd0)
                `HAZARD_CHECK(ok_empty, 0, wr_count == 0 && u_sched.wr_tail_reg == 0)
                `HAZARD_CHECK(ok_empty, 0, u_sched.fifo_count_reg == 0 && !u_sched.fe_active_reg)
                `HAZARD_CHECK(ok_empty, 0, u_sched.fifo_wr_ptr_reg == u_sched.fifo_rd_ptr_reg)
                `HAZARD_CHECK(ok_empty, 0, !u_sched.f1_valid_reg && !u_sched.f2_valid_reg && !u_sched.f3_valid_reg)
            end
            if (state != ST_LOAD) begin
                `HAZARD_CHECK(ok_empty, 0, !u_sched.ld_active_reg && u_sched.ld_tail_reg == 0)
                `HAZARD_CHECK(ok_empty, 0, !u_sched.sc_active_reg && !u_sched.sc1_valid_reg)
            end
            if (state != ST_COPY) begin
                `HAZARD_CHECK(ok_empty, 0, !u_sched.cp_active_reg && u_sched.cp_tail_reg == 0)
            end
            if (state == ST_LOAD) begin
                `HAZARD_CHECK(ok_empty, 0, !u_sched.halt_reg && u_sched.gap_reg == 0 && !open_reg && open_sweep_reg == 0)
            end
            `HAZARD_CHECK(ok_empty, 0, u_dp.w1_valid_reg == u_sched.wr_tail_reg[0])
            `HAZARD_CHECK(ok_empty, 0, u_dp.w2_valid_reg == u_sched.wr_tail_reg[1])
            `HAZARD_CHECK(ok_empty, 0, u_dp.w3_valid_reg == u_sched.wr_tail_reg[2])
            `HAZARD_CHECK(ok_empty, 0, u_dp.ld1_valid_reg == u_sched.ld_tail_reg[0])
            `HAZARD_CHECK(ok_empty, 0, u_dp.ld2_valid_reg == u_sched.ld_tail_reg[1])
            `HAZARD_CHECK(ok_empty, 0, u_dp.cp1_valid_reg == u_sched.cp_tail_reg[0])
            `HAZARD_CHECK(ok_empty, 0, (stage_valid & stage_glast) == gd_valid[4:0])
            `HAZARD_CHECK(ok_empty, 0, u_dp.lat_valid_reg == gd_valid[5] && u_dp.grp_valid_reg == gd_valid[6])
            for (n = 0; n < 5; n = n + 1) begin
                `HAZARD_CHECK(ok_empty, 0, stage_valid[n] == issued[n])
            end
        end
    end

    always @* begin
        ok_load = 1'b1;
        if (rst_n) begin
            if (u_sched.ld_active_reg) begin
                `HAZARD_CHECK(ok_load, 0, u_sched.ld_count_reg < u_sched.words_reg)
            end
            if (u_dp.ld1_valid_reg) begin
                `HAZARD_CHECK(ok_load, 0, u_sched.ld_count_reg[WORD_W-1:0] == u_dp.ld1_addr_reg + 1'b1)
                `HAZARD_CHECK(ok_load, 0, u_sched.ld_count_reg <= u_sched.words_reg)
            end
            if (u_dp.ld2_valid_reg) begin
                if (u_dp.ld1_valid_reg) begin
                    `HAZARD_CHECK(ok_load, 0, u_dp.ld1_addr_reg == u_dp.ld2_addr_reg + 1'b1)
                end else begin
                    `HAZARD_CHECK(ok_load, 0, u_sched.ld_count_reg[WORD_W-1:0] == u_dp.ld2_addr_reg + 1'b1)
                end
            end
        end
    end

    // Count the layer marks of entries BELOW + 1 to COUNT - 2, and the
    // length of the layer that starts at entry BELOW + 1
    function automatic [3:0] marks_above;
        input [ENT_ALL_W-1:0] ent;
        input integer below;
        input integer count;
        integer e;
        begin
            marks_above = 4'd0;
            for (e = 0; e < 8; e = e + 1) begin
                if (e > below && e < count - 1 && ent[e*ENT_W+14]) begin
                    marks_above = marks_above + 1'b1;
                end
            end
        end
    endfunction

    function automatic [DEG_W-1:0] layer_run;
        input [ENT_ALL_W-1:0] ent;
        input integer below;
        input integer count;
        integer e;
        reg stop;
        begin
            layer_run = {DEG_W{1'b0}};
            stop      = 1'b0;
            for (e = 0; e < 8; e = e + 1) begin
                if (e > below && e < count && !stop) begin
                    layer_run = layer_run + 1'b1;
                    stop      = ent[e*ENT_W+14];
                end
            end
        end
    endfunction

    // The scan walks the entries down from NENT - 1; CUR is the entry below
    // every entry it has taken
    wire [ENT_ALL_W-1:0] ctx_ent;
    integer              cur;
    integer              nent_now;
    integer              mb_now;

    assign ctx_ent = ent_reg[pass_ctx_reg];

    always @* begin
        nent_now = pass_hdr[`SRG_HDR_NENT];
        mb_now   = pass_hdr[`SRG_HDR_MB];
        if (u_sched.sc1_valid_reg) begin
            cur = u_sched.sc1_addr_reg;
        end else if (u_sched.sc_active_reg) begin
            cur = u_sched.sc_addr_reg;
        end else begin
            cur = -1;
        end
    end

    always @* begin
        ok_scan = 1'b1;
        if (rst_n) begin
            for (n = 0; n < 2; n = n + 1) begin
                if (loaded_reg[n] || (dec_busy && pass_ctx_reg == n && state != ST_PREP && state != ST_LOAD)) begin
                    for (a = 0; a < MB_MAX; a = a + 1) begin
                        if (a < hdr_reg[n][`SRG_HDR_MB]) begin
                            `HAZARD_CHECK(ok_scan, 0, u_sched.deg_reg[n*16+a] >= 1 && u_sched.deg_reg[n*16+a] <= DEG_MAX)
                        end
                    end
                end
            end
            if (state == ST_PREP && pass_first_reg) begin
                `HAZARD_CHECK(ok_scan, 0, !u_sched.sc_active_reg && !u_sched.sc1_valid_reg)
            end
            if (state == ST_LOAD) begin
                `HAZARD_CHECK(ok_scan, 0, pass_first_reg)
                if (u_sched.sc_active_reg) begin
                    `HAZARD_CHECK(ok_scan, 0, u_sched.sc_addr_reg < nent_now)
                    if (u_sched.sc1_valid_reg) begin
                        `HAZARD_CHECK(ok_scan, 0, u_sched.sc1_addr_reg == u_sched.sc_addr_reg + 1'b1)
                    end else begin
                        `HAZARD_CHECK(ok_scan, 0, u_sched.sc_addr_reg == nent_now - 1)
                    end
                end else if (u_sched.sc1_valid_reg) begin
                    `HAZARD_CHECK(ok_scan, 0, u_sched.sc1_addr_reg == 0)
                end
                if (u_sched.sc1_valid_reg) begin
                    `HAZARD_CHECK(ok_scan, 0, u_sched.sc1_addr_reg < nent_now)
                    `HAZARD_CHECK(ok_scan, 0, snap_rd_data == ctx_ent[u_sched.sc1_addr_reg[2:0]*ENT_W+:ENT_W])
                end
                if (cur == nent_now - 1) begin
                    `HAZARD_CHECK(ok_scan, 0, u_sched.sc1_first_reg && u_sched.sc_count_reg == 0)
                    `HAZARD_CHECK(ok_scan, 0, u_sched.sc_layer_reg == mb_now - 1)
                end else begin
                    `HAZARD_CHECK(ok_scan, 0, !u_sched.sc1_first_reg)
                    `HAZARD_CHECK(ok_scan, 0, u_sched.sc_layer_reg == mb_now - 1 - marks_above(ctx_ent, cur, nent_now))
                    `HAZARD_CHECK(ok_scan, 0, u_sched.sc_count_reg == layer_run(ctx_ent, cur, nent_now))
                    `HAZARD_CHECK(ok_scan, 0, u_sched.deg_reg[{pass_ctx_reg, u_sched.sc_layer_reg}] == u_sched.sc_count_reg)
                    for (a = 0; a < MB_MAX; a = a + 1) begin
                        if (a > u_sched.sc_layer_reg && a < mb_now) begin
                            `HAZARD_CHECK(ok_scan, 0, u_sched.deg_reg[pass_ctx_reg*16+a] >= 1 && u_sched.deg_reg[pass_ctx_reg*16+a] <= DEG_MAX)
                        end
                    end
                end
            end
        end
    end

    // Front end: the issue queue, the address stages and the walk hold one
    // stream of blocks, in which a block opens a group after a closing
    // block and otherwise takes the next edge of the same sweep
    reg              stream_ok;
    reg              prev_glast;
    reg [EDGE_W-1:0] prev_edge;
    reg [       2:0] prev_sweep;
    reg [BF_GLAST:0] item_block;
    integer          item;

    task automatic stream_step;
        input [EDGE_W-1:0] edge_value;
        input [2:0] sweep_value;
        input gfirst_value;
        input glast_value;
        begin
            if (gfirst_value != prev_glast || gfirst_value != (edge_value == 0) || edge_value >= DEG_MAX ||
                (edge_value == DEG_MAX - 1 && !glast_value)) begin
                stream_ok = 1'b0;
            end
            if (!gfirst_value && (edge_value != prev_edge + 1'b1 || sweep_value != prev_sweep)) begin
                stream_ok = 1'b0;
            end
            if (sweep_value < prev_sweep || sweep_value > sweep_final) begin
                stream_ok = 1'b0;
            end
            prev_glast = glast_value;
            prev_edge  = edge_value;
            prev_sweep = sweep_value;
        end
    endtask

    always @* begin
        stream_ok  = 1'b1;
        prev_glast = !open_reg;
        prev_edge  = open_edge_reg;
        prev_sweep = open_sweep_reg;
        for (item = 0; item < FIFO_DEPTH; item = item + 1) begin
            item_block = u_sched.fifo_reg[(u_sched.fifo_rd_ptr_reg + item) % FIFO_DEPTH];
            if (item < u_sched.fifo_count_reg) begin
                stream_step(item_block[BF_EDGE+:EDGE_W], item_block[BF_SWEEP+:3], item_block[BF_GFIRST],
                            item_block[BF_GLAST]);
            end
        end
        if (u_sched.f3_valid_reg) begin
            stream_step(u_sched.f3_edge_reg, u_sched.f3_sweep_reg, u_sched.f3_gfirst_reg, u_sched.f3_glast_reg);
        end
        if (u_sched.f2_valid_reg) begin
            stream_step(u_sched.f2_edge_reg, u_sched.f2_sweep_reg, u_sched.f2_gfirst_reg, u_sched.f2_glast_reg);
        end
        if (u_sched.f1_valid_reg) begin
            stream_step(u_sched.f1_edge_reg, u_sched.f1_sweep_reg, u_sched.f1_gfirst_reg, u_sched.f1_glast_reg);
        end
        if (u_sched.fe_active_reg) begin
            stream_step(u_sched.fe_edge_reg, u_sched.fe_sweep_reg, u_sched.fe_edge_reg == 0,
                        {1'b0, u_sched.fe_edge_reg} == u_sched.fe_deg_reg - 1'b1);
        end
    end

    reg ok_front;

    always @* begin
        ok_front = 1'b1;
        if (rst_n && state == ST_RUN && !u_sched.halt_reg) begin
            `HAZARD_CHECK(ok_front, 1, stream_ok)
            `HAZARD_CHECK(ok_front, 1, u_sched.fifo_count_reg + u_sched.f1_valid_reg + u_sched.f2_valid_reg +
                                       u_sched.f3_valid_reg <= FIFO_DEPTH)
            `HAZARD_CHECK(ok_front, 1, u_sched.fifo_wr_ptr_reg == u_sched.fifo_rd_ptr_reg + u_sched.fifo_count_reg[2:0])
            if (u_sched.fe_active_reg) begin
                `HAZARD_CHECK(ok_front, 1, u_sched.fe_deg_reg >= 1 && u_sched.fe_deg_reg <= DEG_MAX)
                `HAZARD_CHECK(ok_front, 1, u_sched.fe_edge_reg < u_sched.fe_deg_reg)
                `HAZARD_CHECK(ok_front, 1, u_sched.fe_layer_reg < u_sched.mb_reg)
                `HAZARD_CHECK(ok_front, 1, u_sched.fe_deg_reg == u_sched.deg_reg[{u_sched.ctx_reg, u_sched.fe_layer_reg}])
            end
        end
    end

    // Blocks in flight: read phase stages follow the issue history, groups
    // chain from the write phase to the issue pointer, and write phases
    // never overlap
    reg ok_flight;

    always @* begin
        ok_flight = 1'b1;
        if (rst_n && state == ST_RUN) begin
            for (n = 0; n < 5; n = n + 1) begin
                if (stage_valid[n]) begin
                    `HAZARD_CHECK(ok_flight, 2, stage_qptr[n] == qptr - ones(issued, n))
                    `HAZARD_CHECK(ok_flight, 2, stage_writes[n] == (ones(issued, n) > closing))
                end
            end
            `HAZARD_CHECK(ok_flight, 2, chain_ok)
            `HAZARD_CHECK(ok_flight, 2, recent <= span && closing <= span)
            `HAZARD_CHECK(ok_flight, 2, wr_count <= DEG_MAX)
            if (wr_count != 0) begin
                `HAZARD_CHECK(ok_flight, 2, qptr - wr_qptr_now - wr_count[QPTR_W-1:0] >= ones(issued, 5))
            end
            for (j = 0; j < 6; j = j + 1) begin
                if (gd_valid[j]) begin
                    `HAZARD_CHECK(ok_flight, 2, gd_deg[j] >= 1 && gd_deg[j] <= DEG_MAX)
                    `HAZARD_CHECK(ok_flight, 2, issued[j])
                    `HAZARD_CHECK(ok_flight, 2, qptr - gd_qptr[j] - gd_deg[j][QPTR_W-1:0] + 1'b1 == ones(issued, j))
                    `HAZARD_CHECK(ok_flight, 2, {1'b0, wr_count} <= 6 - j)
                end
            end
            if (open_reg) begin
                `HAZARD_CHECK(ok_flight, 2, qptr - group_qptr == open_edge_reg + 1'b1)
                `HAZARD_CHECK(ok_flight, 2, open_edge_reg < DEG_MAX - 1)
            end
            for (j = 0; j < 6; j = j + 1) begin
                for (n = j + 1; n < 6; n = n + 1) begin
                    if (gd_valid[j] && gd_valid[n] && (gd_valid & ((7'd1 << n) - (7'd2 << j))) == 0) begin
                        `HAZARD_CHECK(ok_flight, 2, n - j >= gd_deg[n])
                    end
                end
            end
            if (youngest < 6) begin
                `HAZARD_CHECK(ok_flight, 2, u_sched.gap_reg == ((gd_deg[youngest] > youngest + 1) ?
                                                              gd_deg[youngest] - 1 - youngest : 0))
            end else begin
                `HAZARD_CHECK(ok_flight, 2, u_sched.gap_reg == 0)
            end
        end
    end

    // Owed writes: an owed write sits in exactly one place, and a Q-buffer
    // slot that holds a write-back (in flight, out of the read stages, not
    // of a close sweep) holds the watched word only for the owed write
    wire ld1_holds;
    wire ld2_holds;

    assign ld1_holds = u_dp.ld1_valid_reg && u_dp.ld1_addr_reg == watch;
    assign ld2_holds = u_dp.ld2_valid_reg && u_dp.ld2_addr_reg == watch;

    reg              ok_owed;
    reg [QPTR_W-1:0] age;

    always @* begin
        ok_owed = 1'b1;
        age     = {QPTR_W{1'b0}};
        if (rst_n) begin
            if (owed_reg) begin
                `HAZARD_CHECK(ok_owed, 3, owed_load_reg ? state == ST_LOAD : state == ST_RUN)
            end
            if (owed_reg && owed_load_reg) begin
                `HAZARD_CHECK(ok_owed, 3, ld1_holds != ld2_holds)
            end
            if (ld1_holds || ld2_holds) begin
                `HAZARD_CHECK(ok_owed, 3, owed_reg && owed_load_reg)
            end
            if (state == ST_RUN && owed_reg) begin
                `HAZARD_CHECK(ok_owed, 3, u_sched.sb_reg[watch])
            end
            if (stage_valid[0] && stage_writes[0] && stage_addr[0] == watch) begin
                `HAZARD_CHECK(ok_owed, 3, u_sched.sb_reg[watch])
            end
            for (n = 1; n < 5; n = n + 1) begin
                if (stage_valid[n] && stage_writes[n] && stage_addr[n] == watch) begin
                    `HAZARD_CHECK(ok_owed, 3, owed_reg && !owed_load_reg && !owed_beaten_reg &&
                                              owed_qptr_reg == stage_qptr[n])
                end
            end
            if (state == ST_RUN) begin
                for (q = 0; q < QBUF; q = q + 1) begin
                    age = qptr - q;
                    if (age > recent && age > closing && age <= span &&
                        qbuf_mem[q*QB_W+QB_ADDR_LSB+:WORD_W] == watch) begin
                        `HAZARD_CHECK(ok_owed, 3, owed_reg && !owed_load_reg && !owed_beaten_reg && owed_qptr_reg == q)
                    end
                end
            end
            if (w1_holds || w2_holds || w3_holds) begin
                `HAZARD_CHECK(ok_owed, 3, owed_reg && !owed_load_reg && owed_beaten_reg)
            end
            `HAZARD_CHECK(ok_owed, 3, {1'b0, w1_holds} + w2_holds + w3_holds <= 2'd1)
        end
    end

    // Assume the groups proved elsewhere held a cycle earlier
    reg held_reg;

    always @(posedge clk) begin
        held_reg <= ok_params && ok_empty && ok_load && ok_scan && ok_front && ok_flight && ok_owed;
    end

    always @* begin
        assume (held_reg);
    end

`endif
