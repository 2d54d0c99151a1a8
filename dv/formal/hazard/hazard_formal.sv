// Posterior hazard proof harness

`include "srg_defs.vh"

module hazard_formal #(
    parameter LAYOUT = 1
) (
    input wire clk,

    input wire                  env_start,
    input wire                  env_ctx,
    input wire                  env_first_pass,
    input wire                  env_final_pass,
    input wire [           2:0] env_iters,
    input wire                  env_abort,
    input wire [`SRG_LANES*`SRG_LLR_W-1:0] env_llr
);

    localparam LANES_W = `SRG_LANES_LOG2;
    localparam WORD_W = `SRG_DM_ADDR_W;
    localparam EDGE_W = `SRG_EDGE_IDX_W;
    localparam QPTR_W = $clog2(2 * `SRG_ROW_BLOCKS_MAX);
    localparam ROW_ADDR_W = 8;
    localparam ESIGN_ADDR_W = 12;
    localparam LLR_DW = `SRG_LANES * `SRG_LLR_W;
    localparam ENT_W = `SRG_ENT_W;
    localparam ENTRIES = 6;
    localparam NB_MAX = 4;
    localparam MB_MAX = 2;
    localparam GROUPS = 32 / `SRG_LANES;
    localparam COUNT_W = 6;

    // One reset cycle at the start
    reg  started = 1'b0;
    wire rst_n;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    assign rst_n = started;

    // Profiles of the two contexts, constant for the whole trace
    //
    // Both contexts take layout LAYOUT of four fixed layouts, with a free
    // scale each. Layout 0 has one layer, and layouts 1 to 3 have two layers
    // that share columns, so the second layer reads words that the first
    // still has to write. The shifts place a block's words at every offset
    // modulo Z / lanes, and shifts of 28 and above wrap past Z.
    wire [              1:0] layout0;
    wire [              1:0] layout1;
    wire [              4:0] scale0;
    wire [              4:0] scale1;
    wire [   `SRG_HDR_W-1:0] env_hdr0;
    wire [   `SRG_HDR_W-1:0] env_hdr1;
    wire [ENTRIES*ENT_W-1:0] env_ent0;
    wire [ENTRIES*ENT_W-1:0] env_ent1;

    // Build a header: NENT, SCALE, ILV code 0 (m = 1), MB, NB, ZDIV of 1
    function automatic [`SRG_HDR_W-1:0] layout_hdr;
        input [1:0] layout;
        input [4:0] scale;
        begin
            case (layout)
                2'd0:    layout_hdr = {9'd2, scale, 2'd0, 5'd1, 7'd2, 4'd1};
                2'd1:    layout_hdr = {9'd5, scale, 2'd0, 5'd2, 7'd3, 4'd1};
                2'd2:    layout_hdr = {9'd6, scale, 2'd0, 5'd2, 7'd4, 4'd1};
                default: layout_hdr = {9'd6, scale, 2'd0, 5'd2, 7'd4, 4'd1};
            endcase
        end
    endfunction

    // Build an entry: last mark, shift, column
    function automatic [ENT_W-1:0] entry;
        input       last;
        input [7:0] shift;
        input [5:0] column;
        begin
            entry = {last, shift, column};
        end
    endfunction

    // Build the entries, entry 0 rightmost
    function automatic [ENTRIES*ENT_W-1:0] layout_ent;
        input [1:0] layout;
        begin
            case (layout)
                2'd0: layout_ent = {{(4 * ENT_W) {1'b0}}, entry(1, 30, 1), entry(0, 0, 0)};
                2'd1: layout_ent = {{ENT_W{1'b0}}, entry(1, 29, 2), entry(0, 3, 0),
                                    entry(1, 2, 2), entry(0, 1, 1), entry(0, 0, 0)};
                2'd2: layout_ent = {entry(1, 2, 3), entry(0, 0, 2), entry(0, 31, 1),
                                    entry(1, 3, 3), entry(0, 2, 1), entry(0, 1, 0)};
                default: layout_ent = {entry(1, 3, 2), entry(0, 28, 0), entry(0, 2, 1),
                                       entry(0, 1, 3), entry(1, 5, 0), entry(0, 0, 2)};
            endcase
        end
    endfunction

    assign layout0  = LAYOUT;
    assign layout1  = LAYOUT;
    assign env_hdr0 = layout_hdr(layout0, scale0);
    assign env_hdr1 = layout_hdr(layout1, scale1);
    assign env_ent0 = layout_ent(layout0);
    assign env_ent1 = layout_ent(layout1);

    // Check a small profile against every rule of the profile checks
    function automatic legal_profile;
        input [`SRG_HDR_W-1:0] hdr;
        input [ENTRIES*ENT_W-1:0] ent;
        reg [3:0] zdiv;
        reg [6:0] nb;
        reg [4:0] mb;
        reg [1:0] ilv;
        reg [4:0] scale;
        reg [8:0] nent;
        reg [3:0] layer [0:ENTRIES-1];
        reg [3:0] layers;
        reg [5:0] col;
        reg [NB_MAX-1:0] used;
        reg ok;
        integer e;
        integer f;
        begin
            zdiv  = hdr[`SRG_HDR_ZDIV];
            nb    = hdr[`SRG_HDR_NB];
            mb    = hdr[`SRG_HDR_MB];
            ilv   = hdr[`SRG_HDR_ILV];
            scale = hdr[`SRG_HDR_SCALE];
            nent  = hdr[`SRG_HDR_NENT];

            // Header fields, Z = 32
            ok = zdiv == 4'd1 && nb >= 7'd2 && nb <= NB_MAX && mb >= 5'd1 && mb <= MB_MAX &&
                 {2'd0, mb} < nb && nent >= 9'd1 && nent <= ENTRIES && scale >= 5'd1 && scale <= 5'd16;
            ok = ok && (ilv == `SRG_ILV_M1 || (ilv == `SRG_ILV_M2 && !nb[0]) ||
                        (ilv == `SRG_ILV_M4 && nb[1:0] == 2'd0));

            // Entries: column, shift, layer of each
            layers = 4'd0;
            used   = {NB_MAX{1'b0}};
            for (e = 0; e < ENTRIES; e = e + 1) begin
                layer[e] = layers;
                col      = ent[e*ENT_W+:6];
                if (e < nent) begin
                    ok = ok && {1'b0, col} < nb && ent[e*ENT_W+6+:8] < 8'd32;
                    if (col < NB_MAX) begin
                        used[col] = 1'b1;
                    end
                    if (ent[e*ENT_W+14]) begin
                        layers = layers + 1'b1;
                    end
                end
            end

            // Layer count, last mark, no column twice in a layer, every column used
            ok = ok && {1'b0, layers} == mb && ent[(nent-1)*ENT_W+14];
            for (e = 0; e < ENTRIES; e = e + 1) begin
                for (f = e + 1; f < ENTRIES; f = f + 1) begin
                    if (f < nent && layer[e] == layer[f] && ent[e*ENT_W+:6] == ent[f*ENT_W+:6]) begin
                        ok = 1'b0;
                    end
                end
            end
            for (e = 0; e < NB_MAX; e = e + 1) begin
                if (e < nb && !used[e]) begin
                    ok = 1'b0;
                end
            end
            legal_profile = ok;
        end
    endfunction

    // Check the layouts pass the profile checks with a scale in range
    always @* begin
        assume (scale0 >= 5'd1 && scale0 <= 5'd16);
        assume (scale1 >= 5'd1 && scale1 <= 5'd16);
        assert (legal_profile(env_hdr0, env_ent0));
        assert (legal_profile(env_hdr1, env_ent1));
    end

    // Pass control from the loop's side
    wire                     dec_done;
    wire                     dec_busy;
    reg                      pass_ctx_reg;
    reg                      pass_first_reg;
    reg  [              1:0] loaded_reg;
    wire                     dec_ctx_now;
    wire [ `SRG_HDR_W-1:0]   dec_hdr;

    always @(posedge clk) begin
        if (!rst_n) begin
            loaded_reg <= 2'b00;
        end else if (env_abort) begin
            loaded_reg <= 2'b00;
        end else begin
            if (env_start && env_first_pass) begin
                loaded_reg[env_ctx] <= 1'b0;
            end
            if (dec_done && pass_first_reg) begin
                loaded_reg[pass_ctx_reg] <= 1'b1;
            end
        end
        if (env_start) begin
            pass_ctx_reg   <= env_ctx;
            pass_first_reg <= env_first_pass;
        end
    end

    // Start a pass only when idle, and a later pass only on a loaded context
    always @* begin
        if (!rst_n) begin
            assume (!env_start && !env_abort);
        end
        if (env_start) begin
            assume (!dec_busy);
            assume (env_first_pass || loaded_reg[env_ctx]);
            assume (env_iters <= 3'd3);
        end
    end

    assign dec_ctx_now = env_start ? env_ctx : pass_ctx_reg;
    assign dec_hdr     = dec_ctx_now ? env_hdr1 : env_hdr0;

    // Profile snapshot port, one cycle of read latency
    wire                       snap_rd_en;
    wire [`SRG_ENT_ADDR_W-1:0] snap_rd_addr;
    reg  [          ENT_W-1:0] snap_rd_data;
    wire [    ENTRIES*ENT_W-1:0] snap_ent;

    assign snap_ent = pass_ctx_reg ? env_ent1 : env_ent0;

    always @(posedge clk) begin
        if (snap_rd_en) begin
            snap_rd_data <= (snap_rd_addr < ENTRIES) ? snap_ent[snap_rd_addr[2:0]*ENT_W+:ENT_W] : {ENT_W{1'b0}};
        end
    end

    // Scheduler and datapath wired as in srg_dec of the reduced build, with
    // free channel LLRs in place of the interleaver
    wire                      dec_stop;
    wire                      dec_stop_prev;
    wire [               2:0] dec_stop_iter;
    wire [ `SRG_UNSAT_W-1:0]  dec_unsat;
    wire                      dp_flush;
    wire                      dp_ctx;
    wire [               4:0] dp_alpha;
    wire                      is_valid;
    wire [        WORD_W-1:0] is_addr;
    wire [       LANES_W-1:0] is_rot;
    wire [        EDGE_W-1:0] is_edge;
    wire                      is_first_use;
    wire                      is_last_use;
    wire                      is_group_first;
    wire                      is_group_last;
    wire                      is_rebuild;
    wire                      is_iter;
    wire                      is_fresh;
    wire [        QPTR_W-1:0] is_qptr;
    wire [  ESIGN_ADDR_W-1:0] is_esign_addr;
    wire [    ROW_ADDR_W-1:0] is_row_addr;
    wire                      grp_valid;
    wire                      grp_zero;
    wire [         LANES_W:0] grp_unsat;
    wire                      wr_valid;
    wire [        QPTR_W-1:0] wr_qptr;
    wire [        EDGE_W-1:0] wr_edge;
    wire                      wr_post_en;
    wire                      wr_ext_en;
    wire                      wr_msg_en;
    wire                      rt_valid;
    wire [        WORD_W-1:0] rt_addr;
    wire                      ld_valid;
    wire [        WORD_W-1:0] ld_addr;
    wire                      cp_valid;
    wire [        WORD_W-1:0] cp_addr;
    wire                      xd_rd_en;
    wire [        WORD_W-1:0] xd_rd_addr;
    wire                      xd_wr_en;
    wire [        WORD_W-1:0] xd_wr_addr;
    wire [        LLR_DW-1:0] xd_wr_data;
    wire [    `SRG_LANES-1:0] eg_dm_rd_data;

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
        .dec_start     (env_start),
        .dec_ctx       (env_ctx),
        .dec_first_pass(env_first_pass),
        .dec_final_pass(env_final_pass),
        .dec_iters     (env_iters),
        .dec_abort     (env_abort),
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
        .LANES       (`SRG_LANES),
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
        .xd_rd_data    (env_llr),
        .xd_wr_en      (xd_wr_en),
        .xd_wr_addr    (xd_wr_addr),
        .xd_wr_data    (xd_wr_data),
        .eg_dm_rd_en   (1'b0),
        .eg_dm_rd_ctx  (1'b0),
        .eg_dm_rd_addr ({WORD_W{1'b0}}),
        .eg_dm_rd_data (eg_dm_rd_data)
    );

    // Posterior memory ports and the block issue
    wire              post_rd_en;
    wire [WORD_W-1:0] post_rd_addr;
    wire              post_wr_en;
    wire [WORD_W-1:0] post_wr_addr;
    wire              copy_read;
    wire              is_writes;

    assign post_rd_en   = u_dp.post_rd_en;
    assign post_rd_addr = u_dp.post_rd_addr;
    assign post_wr_en   = u_dp.post_wr_en;
    assign post_wr_addr = u_dp.post_wr_addr;
    assign copy_read    = cp_valid;
    assign is_writes    = is_rebuild | is_iter;

    // Watch one word, any word, for the whole trace
    wire [WORD_W-1:0] watch;

    // Record the outstanding write of the watched word from the port activity
    //
    // A read of the read phase in a sweep that writes back opens a write,
    // and a write at the port closes it. The copy reads are left out,
    // because they come after the pass has drained and the writes that the
    // stop dropped stay open until the next pass.
    wire phase_read;
    wire watch_read;
    wire watch_write;
    reg  open_reg;

    assign phase_read  = post_rd_en && !copy_read;
    assign watch_read  = phase_read && post_rd_addr == watch;
    assign watch_write = post_wr_en && post_wr_addr == watch;

    always @(posedge clk) begin
        if (!rst_n || env_start || env_abort) begin
            open_reg <= 1'b0;
        end else if (watch_read && is_writes) begin
            open_reg <= 1'b1;
        end else if (watch_write) begin
            open_reg <= 1'b0;
        end
    end

    // Mirror the checker's pending flag of the watched word
    reg pending_reg;

    always @(posedge clk) begin
        if (!rst_n || env_start || env_abort) begin
            pending_reg <= 1'b0;
        end else if (is_valid && is_writes && is_addr == watch) begin
            pending_reg <= 1'b1;
        end else if (rt_valid && rt_addr == watch) begin
            pending_reg <= 1'b0;
        end
    end

    // Check no read hits an outstanding write
    always @* begin
        if (rst_n) begin
            assert (!(watch_read && open_reg));
            assert (!(rst_n && is_valid && is_addr == watch && pending_reg));
        end
    end

    // Count the first layer's write-backs and its overlap with later reads
    //
    // A read belongs to a later layer (or, for layout 0, to the next sweep)
    // once GROUPS groups before its own have been issued in the pass.
    localparam DEG0 = (LAYOUT == 3) ? 2 : (LAYOUT == 0) ? 2 : 3;

    reg [COUNT_W-1:0] issued_reg;
    reg [COUNT_W-1:0] written_reg;
    reg               overlap_reg;

    always @(posedge clk) begin
        if (!rst_n || env_start || env_abort) begin
            issued_reg  <= {COUNT_W{1'b0}};
            written_reg <= {COUNT_W{1'b0}};
            overlap_reg <= 1'b0;
        end else begin
            if (u_sched.issue && u_sched.head_glast && issued_reg != {COUNT_W{1'b1}}) begin
                issued_reg <= issued_reg + 1'b1;
            end
            if (rt_valid && written_reg != {COUNT_W{1'b1}}) begin
                written_reg <= written_reg + 1'b1;
            end
            if (rt_valid && phase_read && issued_reg - is_group_last >= GROUPS) begin
                overlap_reg <= 1'b1;
            end
        end
    end

`ifdef HAZARD_WITNESS
    // Show the bound reaches two whole groups written back while a later
    // layer reads, by failing once it does
    always @* begin
        if (rst_n) begin
            assert (!(overlap_reg && written_reg >= 2 * DEG0));
        end
    end
`endif

endmodule
