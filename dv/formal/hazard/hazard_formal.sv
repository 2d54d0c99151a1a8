// Posterior hazard proof harness

`include "srg_defs.vh"

module hazard_formal (
    input wire clk,

    input wire                               env_start,
    input wire                               env_ctx,
    input wire                               env_first_pass,
    input wire                               env_final_pass,
    input wire [                        2:0] env_iters,
    input wire                               env_abort,
    input wire [             `SRG_HDR_W-1:0] env_hdr,
    input wire [           8*`SRG_ENT_W-1:0] env_ent,
    input wire [             `SRG_ENT_W-1:0] env_ent_far,
    input wire [`SRG_LANES*`SRG_XCODE_W-1:0] env_code
);

    localparam LANES_W = `SRG_LANES_LOG2;
    localparam WORD_W = `SRG_DM_ADDR_W;
    localparam EDGE_W = `SRG_EDGE_IDX_W;
    localparam QPTR_W = $clog2(2 * `SRG_ROW_BLOCKS_MAX);
    localparam ROW_ADDR_W = 8;
    localparam ESIGN_ADDR_W = 12;
    localparam CODE_DW = `SRG_LANES * `SRG_XCODE_W;
    localparam ENT_W = `SRG_ENT_W;
    localparam HDR_W = `SRG_HDR_W;

    // Small size: Z = 32, up to 4 block columns, 3 layers and 7 entries.
    // The helper invariants need layers of at most 7 blocks.
    localparam ENTRIES = 7;
    localparam NB_MAX = 4;
    localparam MB_MAX = 3;
    localparam ENT_ALL_W = 8 * ENT_W;

    // One reset cycle at the start
    reg  started = 1'b0;
    wire rst_n;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    assign rst_n = started;

    // Check a profile against the profile checks of the register map
    function automatic legal_profile;
        input [HDR_W-1:0] hdr;
        input [ENT_ALL_W-1:0] ent;
        reg [3:0] zdiv;
        reg [6:0] nb;
        reg [4:0] mb;
        reg [1:0] ilv;
        reg [4:0] scale;
        reg [8:0] nent;
        reg [5:0] col;
        reg [7:0] shift;
        reg [3:0] layers;
        reg [3:0] layer[0:7];
        reg [63:0] used;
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

            // Header checks, bits 0 to 6
            ok = zdiv >= 4'd1 && zdiv <= `SRG_ZDIV_MAX;
            ok = ok && nb >= 7'd2 && nb <= `SRG_NB_MAX;
            ok = ok && mb >= 5'd1 && mb <= `SRG_MB_MAX && {2'd0, mb} < nb;
            ok = ok && {4'd0, nb} * {7'd0, zdiv} * 11'd32 <= `SRG_NMAX;
            ok = ok && nent >= 9'd1 && nent <= `SRG_NENT_MAX;
            ok = ok && (ilv == `SRG_ILV_M1 || (ilv == `SRG_ILV_M2 && !nb[0]) ||
                        (ilv == `SRG_ILV_M4 && nb[1:0] == 2'd0));
            ok = ok && scale >= 5'd1 && scale <= 5'd16;

            // Entry checks, bits 7 to 9; layer sizes stay below 32 here
            layers = 4'd0;
            used   = 64'd0;
            for (e = 0; e < 8; e = e + 1) begin
                layer[e] = layers;
                col      = ent[e*ENT_W+:6];
                shift    = ent[e*ENT_W+6+:8];
                if (e < nent) begin
                    ok = ok && {1'b0, col} < nb && {1'b0, shift} < {zdiv, 5'd0};
                    used[col] = 1'b1;
                    if (ent[e*ENT_W+14]) begin
                        layers = layers + 1'b1;
                    end
                end
            end

            // Layer count and last mark, bit 10
            ok = ok && {1'b0, layers} == mb && nent <= 9'd8 && ent[(nent[2:0]-3'd1)*ENT_W+14];

            // No column twice in a layer, bit 11
            for (e = 0; e < 8; e = e + 1) begin
                for (f = e + 1; f < 8; f = f + 1) begin
                    if (f < nent && layer[e] == layer[f] && ent[e*ENT_W+:6] == ent[f*ENT_W+:6]) begin
                        ok = 1'b0;
                    end
                end
            end

            // Every column used, bit 12
            for (e = 0; e < 64; e = e + 1) begin
                if (e < nb && !used[e]) begin
                    ok = 1'b0;
                end
            end
            legal_profile = ok;
        end
    endfunction

    // Keep a profile to the small size
    function automatic small_profile;
        input [HDR_W-1:0] hdr;
        begin
            small_profile = hdr[`SRG_HDR_ZDIV] == 4'd1 && hdr[`SRG_HDR_NB] <= NB_MAX &&
                            hdr[`SRG_HDR_MB] <= MB_MAX && hdr[`SRG_HDR_NENT] <= ENTRIES;
        end
    endfunction

    // Frame profile of each context, taken at the start of a first pass
    reg  [    HDR_W-1:0] hdr_reg[0:1];
    reg  [ENT_ALL_W-1:0] ent_reg[0:1];
    wire                 take_profile;

    assign take_profile = env_start && env_first_pass;

    always @(posedge clk) begin
        if (take_profile) begin
            hdr_reg[env_ctx] <= env_hdr;
            ent_reg[env_ctx] <= env_ent;
        end
    end

    always @* begin
        if (take_profile) begin
            assume (legal_profile(env_hdr, env_ent) && small_profile(env_hdr));
        end
    end

    // Pass control from the loop's side
    wire       dec_done;
    wire       dec_busy;
    wire       dec_stop;
    reg        pass_ctx_reg;
    reg        pass_first_reg;
    reg  [1:0] loaded_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            loaded_reg <= 2'b00;
        end else begin
            if (take_profile) begin
                loaded_reg[env_ctx] <= 1'b0;
            end
            if (dec_done && pass_first_reg) begin
                loaded_reg[pass_ctx_reg] <= 1'b1;
            end
            if (env_abort && dec_busy) begin
                loaded_reg[pass_ctx_reg] <= 1'b0;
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

    // Header at the start, entries for the pass
    wire [    HDR_W-1:0] dec_hdr;
    wire [ENT_ALL_W-1:0] pass_ent;

    assign dec_hdr  = take_profile ? env_hdr : hdr_reg[env_start ? env_ctx : pass_ctx_reg];
    assign pass_ent = ent_reg[pass_ctx_reg];

    // Profile snapshot port, one cycle of read latency
    wire                       snap_rd_en;
    wire [`SRG_ENT_ADDR_W-1:0] snap_rd_addr;
    reg  [          ENT_W-1:0] snap_rd_data;

    always @(posedge clk) begin
        if (snap_rd_en) begin
            snap_rd_data <= (snap_rd_addr < 8) ? pass_ent[snap_rd_addr[2:0]*ENT_W+:ENT_W] : env_ent_far;
        end
    end

    // Scheduler and datapath wired as in srg_dec of the reduced build, with
    // free channel codes in place of the interleaver
    wire                     dec_stop_prev;
    wire [              2:0] dec_stop_iter;
    wire [`SRG_UNSAT_W-1:0]  dec_unsat;
    wire                     dp_flush;
    wire                     dp_ctx;
    wire [              4:0] dp_alpha;
    wire                     is_valid;
    wire [       WORD_W-1:0] is_addr;
    wire [      LANES_W-1:0] is_rot;
    wire [       EDGE_W-1:0] is_edge;
    wire                     is_first_use;
    wire                     is_last_use;
    wire                     is_group_first;
    wire                     is_group_last;
    wire                     is_rebuild;
    wire                     is_iter;
    wire                     is_fresh;
    wire [       QPTR_W-1:0] is_qptr;
    wire [ ESIGN_ADDR_W-1:0] is_esign_addr;
    wire [   ROW_ADDR_W-1:0] is_row_addr;
    wire                     grp_valid;
    wire                     grp_zero;
    wire [        LANES_W:0] grp_unsat;
    wire                     wr_valid;
    wire [       QPTR_W-1:0] wr_qptr;
    wire [       EDGE_W-1:0] wr_edge;
    wire                     wr_post_en;
    wire                     wr_ext_en;
    wire                     wr_msg_en;
    wire                     rt_valid;
    wire [       WORD_W-1:0] rt_addr;
    wire                     ld_valid;
    wire [       WORD_W-1:0] ld_addr;
    wire                     cp_valid;
    wire [       WORD_W-1:0] cp_addr;
    wire                     xd_rd_en;
    wire [       WORD_W-1:0] xd_rd_addr;
    wire                     xd_wr_en;
    wire [       WORD_W-1:0] xd_wr_addr;
    wire [      CODE_DW-1:0] xd_wr_data;
    wire [   `SRG_LANES-1:0] eg_dm_rd_data;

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
        .xd_rd_data    (env_code),
        .xd_wr_en      (xd_wr_en),
        .xd_wr_addr    (xd_wr_addr),
        .xd_wr_data    (xd_wr_data),
        .eg_dm_rd_en   (1'b0),
        .eg_dm_rd_ctx  (1'b0),
        .eg_dm_rd_addr ({WORD_W{1'b0}}),
        .eg_dm_rd_data (eg_dm_rd_data)
    );

    // Posterior memory ports
    wire              post_rd_en;
    wire [WORD_W-1:0] post_rd_addr;
    wire              post_wr_en;
    wire [WORD_W-1:0] post_wr_addr;

    assign post_rd_en   = u_dp.post_rd_en;
    assign post_rd_addr = u_dp.post_rd_addr;
    assign post_wr_en   = u_dp.post_wr_en;
    assign post_wr_addr = u_dp.post_wr_addr;

    // Watch one word, any word, for the whole trace
    wire [WORD_W-1:0] watch;

    // Track the write owed to the watched word from the port activity
    //
    // A load beat or a read of a sweep that writes back owes a write, and a
    // write at the port pays it. Writes still owed when the pass has drained
    // belong to groups cut short by a stop and are never made, so they are
    // dropped there, and an abort drops them all. A dropped write that is
    // made after all fails the second check below.
    localparam ST_IDLE = 3'd0;
    localparam ST_PREP = 3'd1;
    localparam ST_LOAD = 3'd2;
    localparam ST_RUN = 3'd3;
    localparam ST_COPY = 3'd4;

    wire [2:0] state;
    wire [2:0] state_next;
    wire       owe_load;
    wire       owe_back;
    wire       pay;
    reg        owed_reg;
    reg        owed_load_reg;

    assign state      = u_sched.state_reg;
    assign state_next = u_sched.state_next;
    assign owe_load   = ld_valid && ld_addr == watch;
    assign owe_back   = is_valid && (is_rebuild || is_iter) && is_addr == watch;
    assign pay        = post_wr_en && post_wr_addr == watch;

    always @(posedge clk) begin
        if (!rst_n || env_abort) begin
            owed_reg <= 1'b0;
        end else if (owe_load || owe_back) begin
            owed_reg <= 1'b1;
        end else if (pay || (state == ST_RUN && state_next != ST_RUN)) begin
            owed_reg <= 1'b0;
        end
        if (owe_load || owe_back) begin
            owed_load_reg <= owe_load;
        end
    end

`include "hazard_invariants.svh"

    // Check no read of a word while a write to it is owed, and no write to
    // a word that is owed none
    reg check_ok;
    reg check_held_reg;

    always @* begin
        check_ok = 1'b1;
        if (rst_n) begin
            `HAZARD_CHECK(check_ok, 3, !(post_rd_en && post_rd_addr == watch && owed_reg))
            `HAZARD_CHECK(check_ok, 3, !(pay && !owed_reg))
        end
    end

    always @(posedge clk) begin
        check_held_reg <= check_ok;
    end

    always @* begin
        assume (check_held_reg);
    end

`ifdef HAZARD_COVER
    // Show the runs reach a read held by the scoreboard, and the first block
    // of a later iteration held by a write of the iteration before (the wrap)
    always @* begin
        if (rst_n && state == ST_RUN && u_sched.fifo_count_reg != 0 && !u_sched.halt_reg) begin
            cover (u_sched.stall_sb);
            cover (u_sched.stall_sb && u_sched.head_sfirst && u_sched.head_sweep >= 3'd2);
        end
    end
`endif

endmodule
