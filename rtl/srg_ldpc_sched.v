// LDPC decoder pass scheduler

`include "srg_defs.vh"

module srg_ldpc_sched #(
    parameter LANES_W      = `SRG_LANES_LOG2,
    parameter WORD_W       = `SRG_DM_ADDR_W,
    parameter EDGE_W       = `SRG_EDGE_IDX_W,
    parameter QPTR_W       = 6,
    parameter ROW_ADDR_W   = 7,
    parameter ESIGN_ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,

    // Pass control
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
    input  wire [             3:0] hdr_zdiv,
    input  wire [             6:0] hdr_nb,
    input  wire [             4:0] hdr_mb,
    input  wire [             4:0] hdr_scale,
    input  wire [             8:0] hdr_nent,

    // Profile snapshot
    output wire                       snap_rd_en,
    output wire [`SRG_ENT_ADDR_W-1:0] snap_rd_addr,
    input  wire [     `SRG_ENT_W-1:0] snap_rd_data,

    // Datapath control
    output wire                    dp_flush,
    output wire                    dp_ctx,
    output wire [             4:0] dp_alpha,
    output wire                    is_valid,
    output wire [      WORD_W-1:0] is_addr,
    output wire [     LANES_W-1:0] is_rot,
    output wire [      EDGE_W-1:0] is_edge,
    output wire                    is_first_use,
    output wire                    is_last_use,
    output wire                    is_group_first,
    output wire                    is_group_last,
    output wire                    is_rebuild,
    output wire                    is_iter,
    output wire                    is_fresh,
    output wire [      QPTR_W-1:0] is_qptr,
    output wire [ESIGN_ADDR_W-1:0] is_esign_addr,
    output wire [  ROW_ADDR_W-1:0] is_row_addr,
    input  wire                    grp_valid,
    input  wire                    grp_zero,
    input  wire [       LANES_W:0] grp_unsat,
    output wire                    wr_valid,
    output wire [      QPTR_W-1:0] wr_qptr,
    output wire [      EDGE_W-1:0] wr_edge,
    output wire                    wr_post_en,
    output wire                    wr_ext_en,
    output wire                    wr_msg_en,
    input  wire                    rt_valid,
    input  wire [      WORD_W-1:0] rt_addr,
    output wire                    ld_valid,
    output wire [      WORD_W-1:0] ld_addr,
    output wire                    cp_valid,
    output wire [      WORD_W-1:0] cp_addr
);

    localparam WORDS = 1 << WORD_W;
    localparam ENT_ADDR_W = `SRG_ENT_ADDR_W;
    localparam ENTRIES = `SRG_NENT_MAX;
    localparam LAYERS = `SRG_MB_MAX;
    localparam LAYER_W = 4;
    localparam COLS = `SRG_NB_MAX;
    localparam COL_W = 6;
    localparam SHIFT_W = 8;
    localparam DEG_W = EDGE_W + 1;
    localparam K_W = 10 - LANES_W;
    localparam COUNT_W = WORD_W + 1;
    localparam X_W = SHIFT_W + 2;
    localparam SWEEP_W = 3;
    localparam UNSAT_W = `SRG_UNSAT_W;
    localparam FIFO_DEPTH = 8;
    localparam FIFO_PTR_W = 3;
    localparam FIFO_CNT_W = 4;
    localparam GRP_DELAY = 7;
    localparam W_TAIL = 4;
    localparam LD_TAIL = 2;
    localparam CP_TAIL = 1;

    // Pass states
    localparam ST_IDLE = 3'd0;
    localparam ST_PREP = 3'd1;
    localparam ST_LOAD = 3'd2;
    localparam ST_RUN = 3'd3;
    localparam ST_COPY = 3'd4;
    localparam ST_DONE = 3'd5;
    localparam ST_W = 3;

    // Block fields in the issue queue
    localparam BF_ADDR = 0;
    localparam BF_ROT = BF_ADDR + WORD_W;
    localparam BF_EDGE = BF_ROT + LANES_W;
    localparam BF_SWEEP = BF_EDGE + EDGE_W;
    localparam BF_FIRST = BF_SWEEP + SWEEP_W;
    localparam BF_LAST = BF_FIRST + 1;
    localparam BF_GFIRST = BF_LAST + 1;
    localparam BF_GLAST = BF_GFIRST + 1;
    localparam BF_SFIRST = BF_GLAST + 1;
    localparam BF_SLAST = BF_SFIRST + 1;
    localparam BLOCK_W = BF_SLAST + 1;

    // Group fields between issue and the write phase
    localparam GF_SWEEP = 0;
    localparam GF_QPTR = GF_SWEEP + SWEEP_W;
    localparam GF_DEG = GF_QPTR + QPTR_W;
    localparam GF_SLAST = GF_DEG + DEG_W;
    localparam GROUP_W = GF_SLAST + 1;

    integer                      index;

    // Pass state and parameters
    reg     [          ST_W-1:0] state_reg;
    reg     [          ST_W-1:0] state_next;
    reg                          ctx_reg;
    reg                          first_reg;
    reg                          final_reg;
    reg     [               2:0] iters_reg;
    reg     [               3:0] zdiv_reg;
    reg     [               6:0] nb_reg;
    reg     [               4:0] mb_reg;
    reg     [               4:0] alpha_reg;
    reg     [      ENT_ADDR_W:0] nent_reg;
    reg     [           K_W-1:0] k_reg;
    reg     [       COUNT_W-1:0] words_reg;
    reg     [       COUNT_W-1:0] info_reg;
    wire    [           K_W-1:0] k_value;
    wire    [       COUNT_W-1:0] words_value;
    wire    [       COUNT_W-1:0] info_value;
    wire    [       SWEEP_W-1:0] sweep_first;
    wire    [       SWEEP_W-1:0] sweep_final;
    wire    [       SWEEP_W-1:0] sweep_close;
    wire    [       SWEEP_W-1:0] sweep_last_iter;

    // Result of the pass
    reg                          done_reg;
    reg                          stop_reg;
    reg                          stop_prev_reg;
    reg     [               2:0] stop_iter_reg;
    reg     [       UNSAT_W-1:0] unsat_reg;

    // Profile scan
    reg                          sc_active_reg;
    reg     [      ENT_ADDR_W:0] sc_addr_reg;
    reg                          sc1_valid_reg;
    reg     [    ENT_ADDR_W-1:0] sc1_addr_reg;
    reg                          sc1_first_reg;
    reg     [       LAYER_W-1:0] sc_layer_reg;
    reg     [         DEG_W-1:0] sc_count_reg;
    reg     [              63:0] seen_reg;
    reg     [              63:0] seen_next;
    reg     [         DEG_W-1:0] deg_reg          [  0:2*LAYERS-1];
    wire                         lf_wr_en;
    wire    [      ENT_ADDR_W:0] lf_wr_addr;
    wire                         lf_wr_data;
    wire                         lf_rd_en;
    wire    [      ENT_ADDR_W:0] lf_rd_addr;
    wire                         lf_rd_data;

    // Load and copy
    reg                          ld_active_reg;
    reg     [       COUNT_W-1:0] ld_count_reg;
    reg     [       LD_TAIL-1:0] ld_tail_reg;
    reg                          cp_active_reg;
    reg     [       COUNT_W-1:0] cp_count_reg;
    reg     [       CP_TAIL-1:0] cp_tail_reg;

    // Front end walk
    reg                          fe_active_reg;
    reg     [       SWEEP_W-1:0] fe_sweep_reg;
    reg     [       LAYER_W-1:0] fe_layer_reg;
    reg     [           K_W-1:0] fe_group_reg;
    reg     [        EDGE_W-1:0] fe_edge_reg;
    reg     [    ENT_ADDR_W-1:0] fe_base_reg;
    reg     [         DEG_W-1:0] fe_deg_reg;
    wire                         fe_emit;
    wire                         fe_group_last;
    wire                         fe_g_last;
    wire                         fe_layer_last;
    wire                         fe_sweep_end;
    wire    [    ENT_ADDR_W-1:0] fe_entry;

    // Front end stage 1: profile entry
    reg                          f1_valid_reg;
    reg     [       SWEEP_W-1:0] f1_sweep_reg;
    reg     [           K_W-1:0] f1_group_reg;
    reg     [        EDGE_W-1:0] f1_edge_reg;
    reg                          f1_gfirst_reg;
    reg                          f1_glast_reg;
    reg                          f1_sfirst_reg;
    reg                          f1_slast_reg;
    reg                          f1_layer0_reg;
    reg                          f1_g_last_reg;

    // Front end stage 2: split of g + s by k
    reg                          f2_valid_reg;
    reg     [       SWEEP_W-1:0] f2_sweep_reg;
    reg     [        EDGE_W-1:0] f2_edge_reg;
    reg                          f2_gfirst_reg;
    reg                          f2_glast_reg;
    reg                          f2_sfirst_reg;
    reg                          f2_slast_reg;
    reg                          f2_first_use_reg;
    reg                          f2_last_use_reg;
    reg     [         COL_W-1:0] f2_col_reg;
    reg     [           X_W-1:0] f2_x_reg;

    // Front end stage 3: word address
    reg                          f3_valid_reg;
    reg     [       SWEEP_W-1:0] f3_sweep_reg;
    reg     [        EDGE_W-1:0] f3_edge_reg;
    reg                          f3_gfirst_reg;
    reg                          f3_glast_reg;
    reg                          f3_sfirst_reg;
    reg                          f3_slast_reg;
    reg                          f3_first_use_reg;
    reg                          f3_last_use_reg;
    reg     [        WORD_W-1:0] f3_col_base_reg;
    reg     [           K_W-1:0] f3_rem_reg;
    reg     [       LANES_W-1:0] f3_rot_reg;

    // Issue queue
    reg     [       BLOCK_W-1:0] fifo_reg         [0:FIFO_DEPTH-1];
    reg     [    FIFO_PTR_W-1:0] fifo_wr_ptr_reg;
    reg     [    FIFO_PTR_W-1:0] fifo_rd_ptr_reg;
    reg     [    FIFO_CNT_W-1:0] fifo_count_reg;
    wire                         fifo_push;
    wire                         fifo_pop;
    wire    [       BLOCK_W-1:0] fifo_head;

    // Issue stage
    reg     [         WORDS-1:0] sb_reg;
    reg     [         WORDS-1:0] sb_next;
    reg     [  ESIGN_ADDR_W-1:0] esign_count_reg;
    reg     [    ROW_ADDR_W-1:0] row_count_reg;
    reg     [        QPTR_W-1:0] qptr_reg;
    reg     [        QPTR_W-1:0] group_qptr_reg;
    reg     [        EDGE_W-1:0] gap_reg;
    reg     [GRP_DELAY+W_TAIL:0] issued_reg;
    wire                         head_writes;
    wire                         stall_sb;
    wire                         stall_gap;
    wire                         issue;

    // Groups on their way to the write phase
    reg     [     GRP_DELAY-1:0] gd_valid_reg;
    reg     [       GROUP_W-1:0] gd_data_reg      [ 0:GRP_DELAY-1];
    wire    [       GROUP_W-1:0] gd_in;
    wire                         gd_wr_valid;
    wire    [        QPTR_W-1:0] gd_wr_qptr;
    wire    [         DEG_W-1:0] gd_wr_deg;
    wire    [       SWEEP_W-1:0] gd_wr_sweep;
    wire                         gd_out_valid;
    wire    [       GROUP_W-1:0] gd_out;
    wire    [       SWEEP_W-1:0] gd_out_sweep;

    // Write phase
    reg     [         DEG_W-1:0] wr_count_reg;
    reg     [        QPTR_W-1:0] wr_qptr_reg;
    reg     [        EDGE_W-1:0] wr_edge_reg;
    reg     [       SWEEP_W-1:0] wr_sweep_reg;
    reg     [        W_TAIL-1:0] wr_tail_reg;
    wire                         wr_squash;
    wire                         wr_sweep_rebuild;
    wire                         wr_sweep_iter;

    // Syndrome and stop
    reg                          sat_reg;
    reg     [       UNSAT_W-1:0] unsat_acc_reg;
    reg     [       UNSAT_W-1:0] unsat_close_reg;
    reg                          halt_reg;
    reg     [       SWEEP_W-1:0] halt_sweep_reg;
    wire                         check_sweep;
    wire                         sweep_sat;
    wire                         drained;

    // Pass parameters
    assign k_value = {{(K_W - 4) {1'b0}}, zdiv_reg} << (5 - LANES_W);
    assign words_value = nb_reg * k_value;
    assign info_value      = ({{(COUNT_W - 7) {1'b0}}, nb_reg} - {{(COUNT_W - 5) {1'b0}}, mb_reg}) * k_value;
    assign sweep_first = first_reg ? 3'd1 : 3'd0;
    assign sweep_last_iter = iters_reg + 3'd1;
    assign sweep_close = iters_reg + 3'd2;
    assign sweep_final = final_reg ? sweep_close : sweep_last_iter;

    always @(posedge clk) begin
        if (!rst_n) begin
            ctx_reg   <= 1'b0;
            first_reg <= 1'b0;
            final_reg <= 1'b0;
            iters_reg <= 3'd0;
            zdiv_reg  <= 4'd0;
            nb_reg    <= 7'd0;
            mb_reg    <= 5'd0;
            alpha_reg <= 5'd0;
            nent_reg  <= {(ENT_ADDR_W + 1) {1'b0}};
        end else if (state_reg == ST_IDLE && dec_start) begin
            ctx_reg   <= dec_ctx;
            first_reg <= dec_first_pass;
            final_reg <= dec_final_pass;
            iters_reg <= dec_iters;
            zdiv_reg  <= hdr_zdiv;
            nb_reg    <= hdr_nb;
            mb_reg    <= hdr_mb;
            alpha_reg <= hdr_scale;
            nent_reg  <= hdr_nent;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            k_reg     <= {K_W{1'b0}};
            words_reg <= {COUNT_W{1'b0}};
            info_reg  <= {COUNT_W{1'b0}};
        end else if (state_reg == ST_PREP) begin
            k_reg     <= k_value;
            words_reg <= words_value;
            info_reg  <= info_value;
        end
    end

    // Pass sequence
    wire scan_done;
    wire load_done;
    wire copy_done;

    assign scan_done = ~sc_active_reg & ~sc1_valid_reg;
    assign load_done = ~ld_active_reg & ~|ld_tail_reg;
    assign copy_done = ~cp_active_reg & ~|cp_tail_reg;

    always @* begin
        state_next = state_reg;
        case (state_reg)
            ST_IDLE: begin
                if (dec_start) begin
                    state_next = ST_PREP;
                end
            end
            ST_PREP: begin
                state_next = first_reg ? ST_LOAD : ST_RUN;
            end
            ST_LOAD: begin
                if (scan_done && load_done) begin
                    state_next = ST_RUN;
                end
            end
            ST_RUN: begin
                if (drained) begin
                    state_next = (halt_reg && halt_sweep_reg != 3'd0 && halt_sweep_reg != sweep_close) ? ST_COPY : ST_DONE;
                end
            end
            ST_COPY: begin
                if (copy_done) begin
                    state_next = ST_DONE;
                end
            end
            ST_DONE: begin
                state_next = ST_IDLE;
            end
            default: begin
                state_next = ST_IDLE;
            end
        endcase
        if (dec_abort) begin
            state_next = ST_IDLE;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= ST_IDLE;
        end else begin
            state_reg <= state_next;
        end
    end

    // Report the outcome with the done pulse
    always @(posedge clk) begin
        if (!rst_n) begin
            done_reg      <= 1'b0;
            stop_reg      <= 1'b0;
            stop_prev_reg <= 1'b0;
            stop_iter_reg <= 3'd0;
            unsat_reg     <= {UNSAT_W{1'b0}};
        end else begin
            done_reg <= (state_next == ST_DONE) && (state_reg != ST_DONE);
            if (state_reg == ST_RUN && drained) begin
                stop_reg      <= halt_reg;
                stop_prev_reg <= halt_reg && halt_sweep_reg == 3'd0;
                if (halt_reg && halt_sweep_reg != 3'd0 && halt_sweep_reg != sweep_close) begin
                    stop_iter_reg <= halt_sweep_reg - 3'd1;
                end else begin
                    stop_iter_reg <= sweep_last_iter;
                end
                unsat_reg <= (final_reg && !halt_reg) ? unsat_close_reg : {UNSAT_W{1'b0}};
            end
        end
    end

    assign dec_done      = done_reg;
    assign dec_busy      = state_reg != ST_IDLE;
    assign dec_stop      = stop_reg;
    assign dec_stop_prev = stop_prev_reg;
    assign dec_stop_iter = stop_iter_reg;
    assign dec_unsat     = unsat_reg;

    // Scan the profile backwards for each column's last entry and the layer sizes
    wire [  COL_W-1:0] snap_col;
    wire               snap_last;
    wire [SHIFT_W-1:0] snap_shift;

    assign snap_col   = snap_rd_data[`SRG_ENT_COL];
    assign snap_shift = snap_rd_data[`SRG_ENT_SHIFT];
    assign snap_last  = snap_rd_data[`SRG_ENT_LAST];

    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            sc_active_reg <= 1'b0;
            sc1_valid_reg <= 1'b0;
        end else begin
            if (state_reg == ST_PREP && first_reg) begin
                sc_active_reg <= 1'b1;
            end else if (sc_active_reg && sc_addr_reg == {(ENT_ADDR_W + 1) {1'b0}}) begin
                sc_active_reg <= 1'b0;
            end
            sc1_valid_reg <= sc_active_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sc_addr_reg <= {(ENT_ADDR_W + 1) {1'b0}};
        end else if (state_reg == ST_PREP) begin
            sc_addr_reg <= nent_reg - 1'b1;
        end else if (sc_active_reg) begin
            sc_addr_reg <= sc_addr_reg - 1'b1;
        end
        sc1_addr_reg  <= sc_addr_reg[ENT_ADDR_W-1:0];
        sc1_first_reg <= !rst_n || state_reg == ST_PREP || (sc1_first_reg && !sc1_valid_reg);
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sc_layer_reg <= {LAYER_W{1'b0}};
            sc_count_reg <= {DEG_W{1'b0}};
        end else if (state_reg == ST_PREP) begin
            sc_layer_reg <= mb_reg[LAYER_W-1:0] - 1'b1;
            sc_count_reg <= {DEG_W{1'b0}};
        end else if (sc1_valid_reg) begin
            if (snap_last && !sc1_first_reg) begin
                sc_layer_reg <= sc_layer_reg - 1'b1;
                sc_count_reg <= {{(DEG_W - 1) {1'b0}}, 1'b1};
            end else begin
                sc_count_reg <= sc_count_reg + 1'b1;
            end
        end
    end

    // Layer sizes of each context, written by the scan of the context's first
    // pass before any walk reads them
    always @(posedge clk) begin
        if (state_reg != ST_PREP && sc1_valid_reg) begin
            if (snap_last && !sc1_first_reg) begin
                deg_reg[{ctx_reg, sc_layer_reg-1'b1}] <= {{(DEG_W - 1) {1'b0}}, 1'b1};
            end else begin
                deg_reg[{ctx_reg, sc_layer_reg}] <= sc_count_reg + 1'b1;
            end
        end
    end

    assign lf_wr_en   = sc1_valid_reg;
    assign lf_wr_addr = {ctx_reg, sc1_addr_reg};
    assign lf_wr_data = ~seen_reg[snap_col];

    // Load the channel LLRs
    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            ld_active_reg <= 1'b0;
            ld_tail_reg   <= {LD_TAIL{1'b0}};
        end else begin
            if (state_reg == ST_PREP && first_reg) begin
                ld_active_reg <= 1'b1;
            end else if (ld_active_reg && ld_count_reg == words_reg - 1'b1) begin
                ld_active_reg <= 1'b0;
            end
            ld_tail_reg <= {ld_tail_reg[LD_TAIL-2:0], ld_active_reg};
        end
    end

    always @(posedge clk) begin
        if (!rst_n || state_reg == ST_PREP) begin
            ld_count_reg <= {COUNT_W{1'b0}};
        end else if (ld_active_reg) begin
            ld_count_reg <= ld_count_reg + 1'b1;
        end
    end

    assign ld_valid = ld_active_reg;
    assign ld_addr  = ld_count_reg[WORD_W-1:0];

    // Copy the stored decisions of the information columns
    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            cp_active_reg <= 1'b0;
            cp_tail_reg   <= {CP_TAIL{1'b0}};
        end else begin
            if (state_reg == ST_RUN && state_next == ST_COPY) begin
                cp_active_reg <= 1'b1;
            end else if (cp_active_reg && cp_count_reg == info_reg - 1'b1) begin
                cp_active_reg <= 1'b0;
            end
            cp_tail_reg <= cp_active_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || state_reg == ST_RUN) begin
            cp_count_reg <= {COUNT_W{1'b0}};
        end else if (cp_active_reg) begin
            cp_count_reg <= cp_count_reg + 1'b1;
        end
    end

    assign cp_valid = cp_active_reg;
    assign cp_addr  = cp_count_reg[WORD_W-1:0];

    // Walk the sweeps: layers, groups of each layer, entries of each layer
    wire [FIFO_CNT_W-1:0] fe_inflight;

    assign fe_inflight   = fifo_count_reg + f1_valid_reg + f2_valid_reg + f3_valid_reg;
    assign fe_emit       = fe_active_reg & ~halt_reg & (fe_inflight < FIFO_DEPTH);
    assign fe_group_last = {1'b0, fe_edge_reg} == fe_deg_reg - 1'b1;
    assign fe_g_last     = fe_group_reg == k_reg - 1'b1;
    assign fe_layer_last = {1'b0, fe_layer_reg} == mb_reg - 1'b1;
    assign fe_sweep_end  = fe_group_last & fe_g_last & fe_layer_last;
    assign fe_entry      = fe_base_reg + {{(ENT_ADDR_W - EDGE_W) {1'b0}}, fe_edge_reg};

    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            fe_active_reg <= 1'b0;
        end else if (state_reg != ST_RUN && state_next == ST_RUN) begin
            fe_active_reg <= 1'b1;
        end else if (fe_emit && fe_sweep_end && fe_sweep_reg == sweep_final) begin
            fe_active_reg <= 1'b0;
        end else if (halt_reg) begin
            fe_active_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            fe_sweep_reg <= {SWEEP_W{1'b0}};
            fe_layer_reg <= {LAYER_W{1'b0}};
            fe_group_reg <= {K_W{1'b0}};
            fe_edge_reg  <= {EDGE_W{1'b0}};
            fe_base_reg  <= {ENT_ADDR_W{1'b0}};
            fe_deg_reg   <= {DEG_W{1'b0}};
        end else if (state_reg != ST_RUN && state_next == ST_RUN) begin
            fe_sweep_reg <= sweep_first;
            fe_layer_reg <= {LAYER_W{1'b0}};
            fe_group_reg <= {K_W{1'b0}};
            fe_edge_reg  <= {EDGE_W{1'b0}};
            fe_base_reg  <= {ENT_ADDR_W{1'b0}};
            fe_deg_reg   <= deg_reg[{ctx_reg, {LAYER_W{1'b0}}}];
        end else if (fe_emit) begin
            if (!fe_group_last) begin
                fe_edge_reg <= fe_edge_reg + 1'b1;
            end else begin
                fe_edge_reg <= {EDGE_W{1'b0}};
                if (!fe_g_last) begin
                    fe_group_reg <= fe_group_reg + 1'b1;
                end else begin
                    fe_group_reg <= {K_W{1'b0}};
                    if (!fe_layer_last) begin
                        fe_layer_reg <= fe_layer_reg + 1'b1;
                        fe_base_reg  <= fe_base_reg + {{(ENT_ADDR_W - DEG_W) {1'b0}}, fe_deg_reg};
                        fe_deg_reg   <= deg_reg[{ctx_reg, fe_layer_reg+1'b1}];
                    end else begin
                        fe_layer_reg <= {LAYER_W{1'b0}};
                        fe_base_reg  <= {ENT_ADDR_W{1'b0}};
                        fe_deg_reg   <= deg_reg[{ctx_reg, {LAYER_W{1'b0}}}];
                        fe_sweep_reg <= fe_sweep_reg + 1'b1;
                    end
                end
            end
        end
    end

    assign snap_rd_en   = fe_emit | sc_active_reg;
    assign snap_rd_addr = sc_active_reg ? sc_addr_reg[ENT_ADDR_W-1:0] : fe_entry;
    assign lf_rd_en     = fe_emit;
    assign lf_rd_addr   = {ctx_reg, fe_entry};

    // Stage 1: take the entry and mark the first use of its column
    wire           f1_first_use;
    wire [X_W-1:0] f1_x;

    assign f1_first_use = f1_layer0_reg | ~seen_reg[snap_col];
    assign f1_x = {{(X_W - K_W) {1'b0}}, f1_group_reg} + {{(X_W - SHIFT_W) {1'b0}}, snap_shift};

    // Columns seen in earlier layers of the sweep; every entry of layer 0 is a
    // first use, so the set restarts there
    always @* begin
        seen_next = seen_reg;
        if (state_reg == ST_PREP) begin
            seen_next = {COLS{1'b0}};
        end else if (sc1_valid_reg) begin
            seen_next[snap_col] = 1'b1;
        end else if (f1_valid_reg && f1_g_last_reg) begin
            if (f1_layer0_reg && f1_edge_reg == {EDGE_W{1'b0}}) begin
                seen_next = {COLS{1'b0}};
            end
            seen_next[snap_col] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            seen_reg <= {COLS{1'b0}};
        end else begin
            seen_reg <= seen_next;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || dec_abort || halt_reg) begin
            f1_valid_reg <= 1'b0;
            f2_valid_reg <= 1'b0;
            f3_valid_reg <= 1'b0;
        end else begin
            f1_valid_reg <= fe_emit;
            f2_valid_reg <= f1_valid_reg;
            f3_valid_reg <= f2_valid_reg;
        end
    end

    always @(posedge clk) begin
        f1_sweep_reg <= fe_sweep_reg;
        f1_group_reg <= fe_group_reg;
        f1_edge_reg <= fe_edge_reg;
        f1_gfirst_reg <= fe_edge_reg == {EDGE_W{1'b0}};
        f1_glast_reg <= fe_group_last;
        f1_sfirst_reg <= fe_edge_reg == {EDGE_W{1'b0}} && fe_group_reg == {K_W{1'b0}} && fe_layer_reg == {LAYER_W{1'b0}};
        f1_slast_reg <= fe_sweep_end;
        f1_layer0_reg <= fe_layer_reg == {LAYER_W{1'b0}};
        f1_g_last_reg <= fe_g_last;
    end

    always @(posedge clk) begin
        f2_sweep_reg     <= f1_sweep_reg;
        f2_edge_reg      <= f1_edge_reg;
        f2_gfirst_reg    <= f1_gfirst_reg;
        f2_glast_reg     <= f1_glast_reg;
        f2_sfirst_reg    <= f1_sfirst_reg;
        f2_slast_reg     <= f1_slast_reg;
        f2_first_use_reg <= f1_first_use;
        f2_last_use_reg  <= lf_rd_data;
        f2_col_reg       <= snap_col;
        f2_x_reg         <= f1_x;
    end

    // Stage 2: (g + s) div k and mod k by restoring division
    reg     [    X_W-1:0] div_rem;
    reg     [LANES_W-1:0] div_quot;
    wire    [ WORD_W-1:0] col_base;
    integer               bit_index;

    always @* begin
        div_rem  = f2_x_reg;
        div_quot = {LANES_W{1'b0}};

        // Drop a whole turn, which leaves the rotation unchanged
        if (div_rem >= ({{(X_W - K_W) {1'b0}}, k_reg} << LANES_W)) begin
            div_rem = div_rem - ({{(X_W - K_W) {1'b0}}, k_reg} << LANES_W);
        end
        for (bit_index = LANES_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
            if (div_rem >= ({{(X_W - K_W) {1'b0}}, k_reg} << bit_index)) begin
                div_rem             = div_rem - ({{(X_W - K_W) {1'b0}}, k_reg} << bit_index);
                div_quot[bit_index] = 1'b1;
            end
        end
    end

    assign col_base = f2_col_reg * k_reg;

    always @(posedge clk) begin
        f3_sweep_reg     <= f2_sweep_reg;
        f3_edge_reg      <= f2_edge_reg;
        f3_gfirst_reg    <= f2_gfirst_reg;
        f3_glast_reg     <= f2_glast_reg;
        f3_sfirst_reg    <= f2_sfirst_reg;
        f3_slast_reg     <= f2_slast_reg;
        f3_first_use_reg <= f2_first_use_reg;
        f3_last_use_reg  <= f2_last_use_reg;
        f3_col_base_reg  <= col_base;
        f3_rem_reg       <= div_rem[K_W-1:0];
        f3_rot_reg       <= div_quot;
    end

    // Stage 3: word address into the issue queue
    wire [BLOCK_W-1:0] f3_block;

    assign f3_block[BF_ADDR+:WORD_W]   = f3_col_base_reg + {{(WORD_W - K_W) {1'b0}}, f3_rem_reg};
    assign f3_block[BF_ROT+:LANES_W]   = f3_rot_reg;
    assign f3_block[BF_EDGE+:EDGE_W]   = f3_edge_reg;
    assign f3_block[BF_SWEEP+:SWEEP_W] = f3_sweep_reg;
    assign f3_block[BF_FIRST]          = f3_first_use_reg;
    assign f3_block[BF_LAST]           = f3_last_use_reg;
    assign f3_block[BF_GFIRST]         = f3_gfirst_reg;
    assign f3_block[BF_GLAST]          = f3_glast_reg;
    assign f3_block[BF_SFIRST]         = f3_sfirst_reg;
    assign f3_block[BF_SLAST]          = f3_slast_reg;

    assign fifo_push                   = f3_valid_reg & ~halt_reg;
    assign fifo_head                   = fifo_reg[fifo_rd_ptr_reg];

    always @(posedge clk) begin
        if (fifo_push) begin
            fifo_reg[fifo_wr_ptr_reg] <= f3_block;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || dec_abort || halt_reg || state_reg == ST_PREP) begin
            fifo_wr_ptr_reg <= {FIFO_PTR_W{1'b0}};
            fifo_rd_ptr_reg <= {FIFO_PTR_W{1'b0}};
            fifo_count_reg  <= {FIFO_CNT_W{1'b0}};
        end else begin
            if (fifo_push) begin
                fifo_wr_ptr_reg <= fifo_wr_ptr_reg + 1'b1;
            end
            if (fifo_pop) begin
                fifo_rd_ptr_reg <= fifo_rd_ptr_reg + 1'b1;
            end
            fifo_count_reg <= fifo_count_reg + fifo_push - fifo_pop;
        end
    end

    // Issue: hold a block while its word has a write pending, and hold the
    // last block of a group until the message register is free in time
    wire [SWEEP_W-1:0] head_sweep;
    wire               head_rebuild;
    wire               head_close;
    wire               head_gfirst;
    wire               head_glast;
    wire               head_sfirst;
    wire [ WORD_W-1:0] head_addr;
    wire [ EDGE_W-1:0] head_edge;

    assign head_sweep = fifo_head[BF_SWEEP+:SWEEP_W];
    assign head_addr = fifo_head[BF_ADDR+:WORD_W];
    assign head_edge = fifo_head[BF_EDGE+:EDGE_W];
    assign head_gfirst = fifo_head[BF_GFIRST];
    assign head_glast = fifo_head[BF_GLAST];
    assign head_sfirst = fifo_head[BF_SFIRST];
    assign head_rebuild = head_sweep == 3'd0;
    assign head_close = final_reg && head_sweep == sweep_close;
    assign head_writes = ~head_close;
    assign stall_sb = sb_reg[head_addr];
    assign stall_gap = head_glast & (gap_reg != {EDGE_W{1'b0}});
    assign issue = (state_reg == ST_RUN) & ~halt_reg & (fifo_count_reg != {FIFO_CNT_W{1'b0}}) & ~stall_sb & ~stall_gap;
    assign fifo_pop = issue;

    wire [ESIGN_ADDR_W-1:0] issue_esign;
    wire [  ROW_ADDR_W-1:0] issue_row;
    wire [      QPTR_W-1:0] issue_group_qptr;

    assign issue_esign      = head_sfirst ? {ESIGN_ADDR_W{1'b0}} : esign_count_reg;
    assign issue_row        = head_sfirst ? {ROW_ADDR_W{1'b0}} : row_count_reg;
    assign issue_group_qptr = head_gfirst ? qptr_reg : group_qptr_reg;

    always @(posedge clk) begin
        if (issue) begin
            esign_count_reg <= issue_esign + 1'b1;
            row_count_reg   <= head_glast ? issue_row + 1'b1 : issue_row;
            group_qptr_reg  <= issue_group_qptr;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || state_reg == ST_PREP) begin
            qptr_reg <= {QPTR_W{1'b0}};
        end else if (issue) begin
            qptr_reg <= qptr_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || state_reg == ST_PREP) begin
            gap_reg <= {EDGE_W{1'b0}};
        end else if (issue && head_glast) begin
            gap_reg <= head_edge;
        end else if (gap_reg != {EDGE_W{1'b0}}) begin
            gap_reg <= gap_reg - 1'b1;
        end
    end

    // Register the issued block, so every datapath address leaves a flop
    reg                    is_valid_reg;
    reg [      WORD_W-1:0] is_addr_reg;
    reg [     LANES_W-1:0] is_rot_reg;
    reg [      EDGE_W-1:0] is_edge_reg;
    reg                    is_first_use_reg;
    reg                    is_last_use_reg;
    reg                    is_group_first_reg;
    reg                    is_group_last_reg;
    reg                    is_rebuild_reg;
    reg                    is_iter_reg;
    reg                    is_fresh_reg;
    reg [      QPTR_W-1:0] is_qptr_reg;
    reg [ESIGN_ADDR_W-1:0] is_esign_addr_reg;
    reg [  ROW_ADDR_W-1:0] is_row_addr_reg;

    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            is_valid_reg <= 1'b0;
        end else begin
            is_valid_reg <= issue;
        end
    end

    always @(posedge clk) begin
        is_addr_reg        <= head_addr;
        is_rot_reg         <= fifo_head[BF_ROT+:LANES_W];
        is_edge_reg        <= head_edge;
        is_first_use_reg   <= fifo_head[BF_FIRST];
        is_last_use_reg    <= fifo_head[BF_LAST];
        is_group_first_reg <= head_gfirst;
        is_group_last_reg  <= head_glast;
        is_rebuild_reg     <= head_rebuild;
        is_iter_reg        <= ~head_rebuild & ~head_close;
        is_fresh_reg       <= first_reg && head_sweep == 3'd1;
        is_qptr_reg        <= qptr_reg;
        is_esign_addr_reg  <= issue_esign;
        is_row_addr_reg    <= issue_row;
    end

    assign is_valid       = is_valid_reg;
    assign is_addr        = is_addr_reg;
    assign is_rot         = is_rot_reg;
    assign is_edge        = is_edge_reg;
    assign is_first_use   = is_first_use_reg;
    assign is_last_use    = is_last_use_reg;
    assign is_group_first = is_group_first_reg;
    assign is_group_last  = is_group_last_reg;
    assign is_rebuild     = is_rebuild_reg;
    assign is_iter        = is_iter_reg;
    assign is_fresh       = is_fresh_reg;
    assign is_qptr        = is_qptr_reg;
    assign is_esign_addr  = is_esign_addr_reg;
    assign is_row_addr    = is_row_addr_reg;

    // Scoreboard of posterior words with a write pending
    always @* begin
        sb_next = sb_reg;
        if (state_reg == ST_PREP) begin
            sb_next = {WORDS{1'b0}};
        end else begin
            if (rt_valid) begin
                sb_next[rt_addr] = 1'b0;
            end
            if (issue && head_writes) begin
                sb_next[head_addr] = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sb_reg <= {WORDS{1'b0}};
        end else begin
            sb_reg <= sb_next;
        end
    end

    // Delay each group by its read phase and close
    assign gd_in[GF_SWEEP+:SWEEP_W] = head_sweep;
    assign gd_in[GF_QPTR+:QPTR_W]   = issue_group_qptr;
    assign gd_in[GF_DEG+:DEG_W]     = {1'b0, head_edge} + 1'b1;
    assign gd_in[GF_SLAST]          = fifo_head[BF_SLAST];

    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            gd_valid_reg <= {GRP_DELAY{1'b0}};
        end else begin
            gd_valid_reg <= {gd_valid_reg[GRP_DELAY-2:0], issue & head_glast};
        end
    end

    always @(posedge clk) begin
        gd_data_reg[0] <= gd_in;
        for (index = 1; index < GRP_DELAY; index = index + 1) begin
            gd_data_reg[index] <= gd_data_reg[index-1];
        end
    end

    assign gd_wr_valid  = gd_valid_reg[GRP_DELAY-2];
    assign gd_wr_qptr   = gd_data_reg[GRP_DELAY-2][GF_QPTR+:QPTR_W];
    assign gd_wr_deg    = gd_data_reg[GRP_DELAY-2][GF_DEG+:DEG_W];
    assign gd_wr_sweep  = gd_data_reg[GRP_DELAY-2][GF_SWEEP+:SWEEP_W];
    assign gd_out_valid = gd_valid_reg[GRP_DELAY-1];
    assign gd_out       = gd_data_reg[GRP_DELAY-1];
    assign gd_out_sweep = gd_out[GF_SWEEP+:SWEEP_W];

    // Write phase of one group at a time
    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            wr_count_reg <= {DEG_W{1'b0}};
            wr_tail_reg  <= {W_TAIL{1'b0}};
        end else begin
            if (gd_wr_valid) begin
                wr_count_reg <= gd_wr_deg;
            end else if (wr_count_reg != {DEG_W{1'b0}}) begin
                wr_count_reg <= wr_count_reg - 1'b1;
            end
            wr_tail_reg <= {wr_tail_reg[W_TAIL-2:0], wr_count_reg != {DEG_W{1'b0}}};
        end
    end

    always @(posedge clk) begin
        if (gd_wr_valid) begin
            wr_qptr_reg  <= gd_wr_qptr;
            wr_edge_reg  <= {EDGE_W{1'b0}};
            wr_sweep_reg <= gd_wr_sweep;
        end else if (wr_count_reg != {DEG_W{1'b0}}) begin
            wr_qptr_reg <= wr_qptr_reg + 1'b1;
            wr_edge_reg <= wr_edge_reg + 1'b1;
        end
    end

    // Drop the writes of sweeps issued after the satisfied one, so the stored
    // decisions and the decision memory keep the stopping iteration
    assign wr_squash = halt_reg && wr_sweep_reg > halt_sweep_reg;
    assign wr_sweep_rebuild = wr_sweep_reg == 3'd0;
    assign wr_sweep_iter = ~wr_sweep_rebuild & ~(final_reg && wr_sweep_reg == sweep_close);
    assign wr_valid = wr_count_reg != {DEG_W{1'b0}};
    assign wr_qptr = wr_qptr_reg;
    assign wr_edge = wr_edge_reg;
    assign wr_post_en = (wr_sweep_rebuild | wr_sweep_iter) & ~wr_squash;
    assign wr_ext_en = wr_sweep_iter & (wr_sweep_reg == sweep_last_iter) & ~wr_squash;
    assign wr_msg_en = wr_sweep_iter;

    // Check each sweep's syndrome; a satisfied one ends the pass
    //
    // The rebuild checks the previous pass's last decisions in the decision
    // memory. The first iteration cannot do it, because with one iteration a
    // pass it overwrites that memory with its own decisions.
    assign check_sweep = (gd_out_sweep == 3'd0) ? ~first_reg :
                         (gd_out_sweep == sweep_close && final_reg) ? 1'b1 :
                         (gd_out_sweep >= 3'd2);
    assign sweep_sat = sat_reg & grp_zero;

    always @(posedge clk) begin
        if (!rst_n || state_reg == ST_PREP) begin
            sat_reg         <= 1'b1;
            unsat_acc_reg   <= {UNSAT_W{1'b0}};
            unsat_close_reg <= {UNSAT_W{1'b0}};
            halt_reg        <= 1'b0;
            halt_sweep_reg  <= {SWEEP_W{1'b0}};
        end else if (gd_out_valid && !halt_reg) begin
            if (gd_out[GF_SLAST]) begin
                sat_reg         <= 1'b1;
                unsat_acc_reg   <= {UNSAT_W{1'b0}};
                unsat_close_reg <= unsat_acc_reg + {{(UNSAT_W - LANES_W - 1) {1'b0}}, grp_unsat};
                if (check_sweep && sweep_sat) begin
                    halt_reg       <= 1'b1;
                    halt_sweep_reg <= gd_out_sweep;
                end
            end else begin
                sat_reg       <= sweep_sat;
                unsat_acc_reg <= unsat_acc_reg + {{(UNSAT_W - LANES_W - 1) {1'b0}}, grp_unsat};
            end
        end
    end

    // Everything issued has left the pipeline
    always @(posedge clk) begin
        if (!rst_n || dec_abort) begin
            issued_reg <= {(GRP_DELAY + W_TAIL + 1) {1'b0}};
        end else begin
            issued_reg <= {issued_reg[GRP_DELAY+W_TAIL-1:0], issue};
        end
    end

    assign drained = (halt_reg | (~fe_active_reg & ~f1_valid_reg & ~f2_valid_reg & ~f3_valid_reg &
                     (fifo_count_reg == {FIFO_CNT_W{1'b0}}))) &
                     ~issue & ~|issued_reg & ~|gd_valid_reg &
                     (wr_count_reg == {DEG_W{1'b0}}) & ~|wr_tail_reg & ~rt_valid & ~grp_valid;

    // Per-context last-use flags of the profile entries
    srg_ram_1r1w #(
        .DEPTH(2 * ENTRIES),
        .WIDTH(1)
    ) u_last_use (
        .clk    (clk),
        .rd_en  (lf_rd_en),
        .rd_addr(lf_rd_addr),
        .rd_data(lf_rd_data),
        .wr_en  (lf_wr_en),
        .wr_addr(lf_wr_addr),
        .wr_data(lf_wr_data)
    );

    assign dp_flush = dec_abort;
    assign dp_ctx   = ctx_reg;
    assign dp_alpha = alpha_reg;

endmodule
