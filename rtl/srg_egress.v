// Frame egress

`include "srg_defs.vh"

module srg_egress (
    input wire clk,
    input wire rst_n,

    output wire        m_axis_bits_tvalid,
    input  wire        m_axis_bits_tready,
    output wire [31:0] m_axis_bits_tdata,
    output wire        m_axis_bits_tlast,

    output wire                   m_axis_stat_tvalid,
    input  wire                   m_axis_stat_tready,
    output wire [`SRG_STAT_W-1:0] m_axis_stat_tdata,

    input wire                              ctrl_abort,
    input wire [`SRG_SLOTS*`SRG_DESC_W-1:0] slot_desc_flat,
    input wire [ `SRG_SLOTS*`SRG_HDR_W-1:0] slot_hdr_flat,

    input wire                      in_admit_valid,
    input wire [`SRG_SLOT_ID_W-1:0] in_admit_slot,
    input wire                      in_rej_valid,
    input wire [`SRG_SLOT_ID_W-1:0] in_rej_slot,
    input wire [    `SRG_RES_W-1:0] in_rej_result,
    input wire                      lp_done_valid,
    input wire [`SRG_SLOT_ID_W-1:0] lp_done_slot,
    input wire                      lp_done_ctx,
    input wire                      lp_done_converged,
    input wire [               3:0] lp_done_outer,
    input wire [               2:0] lp_done_inner,
    input wire [  `SRG_UNSAT_W-1:0] lp_done_unsat,

    output wire                      eg_ctx_release_valid,
    output wire                      eg_ctx_release_ctx,
    output wire                      eg_release_valid,
    output wire [`SRG_SLOT_ID_W-1:0] eg_release_slot,

    output wire [  `SRG_SLOT_ID_W-1:0] eg_wr_slot,
    output wire [  `SRG_SLOT_ID_W-1:0] eg_rd_slot,
    output wire                        eg_slot_wr_en,
    output wire [`SRG_SLOT_ADDR_W-1:0] eg_slot_wr_addr,
    output wire [`SRG_SLOT_DATA_W-1:0] eg_slot_wr_data,
    output wire                        eg_slot_rd_en,
    output wire [`SRG_SLOT_ADDR_W-1:0] eg_slot_rd_addr,
    input  wire [`SRG_SLOT_DATA_W-1:0] eg_slot_rd_data,

    output wire                      eg_dm_rd_en,
    output wire                      eg_dm_rd_ctx,
    output wire [`SRG_DM_ADDR_W-1:0] eg_dm_rd_addr,
    input  wire [    `SRG_LANES-1:0] eg_dm_rd_data,

    output wire                  ev_stat_valid,
    output wire [`SRG_RES_W-1:0] ev_stat_result,
    output wire                  ev_stat_converged,
    output wire [           5:0] ev_stat_iters
);

    localparam SLOTS = `SRG_SLOTS;
    localparam SLOT_W = `SRG_SLOT_ID_W;
    localparam ADDR_W = `SRG_SLOT_ADDR_W;
    localparam DATA_W = `SRG_SLOT_DATA_W;
    localparam LANES = `SRG_LANES;
    localparam DM_ADDR_W = `SRG_DM_ADDR_W;
    localparam DM_LAT = `SRG_DM_RD_LAT;
    localparam RD_LAT = `SRG_SLOT_RD_LAT;
    localparam UNSAT_W = `SRG_UNSAT_W;
    localparam CHUNK_W = 32;
    localparam CHUNK_IX_W = 3;
    localparam INDEX_W = ADDR_W + CHUNK_IX_W;
    localparam BLOCK_W = 32 * `SRG_ZDIV_MAX;
    localparam ZDIV_MAX = `SRG_ZDIV_MAX;
    localparam Q_W = 8 - `SRG_LANES_LOG2;
    localparam Q_MAX = 1 << Q_W;
    localparam K_SHIFT = 5 - `SRG_LANES_LOG2;
    localparam BLK_W = 6;

    `include "srg_slot_entry.vh"

    // Slot states
    localparam [1:0] SLOT_FREE = 2'd0;
    localparam [1:0] SLOT_WAIT = 2'd1;
    localparam [1:0] SLOT_COPY = 2'd2;
    localparam [1:0] SLOT_READY = 2'd3;

    // Output phases
    localparam [1:0] OUT_IDLE = 2'd0;
    localparam [1:0] OUT_BITS = 2'd1;
    localparam [1:0] OUT_LOAD = 2'd2;
    localparam [1:0] OUT_STAT = 2'd3;

    // Copy phases
    localparam [2:0] COPY_IDLE = 3'd0;
    localparam [2:0] COPY_ISSUE = 3'd1;
    localparam [2:0] COPY_DRAIN = 3'd2;
    localparam [2:0] COPY_EMIT = 3'd3;
    localparam [2:0] COPY_FINISH = 3'd4;

    integer i;
    genvar r;
    genvar z;

    // Per-slot results
    reg  [            1:0] slot_state_reg      [ 0:SLOTS-1];
    reg  [            1:0] slot_state_next     [ 0:SLOTS-1];
    reg  [ `SRG_RES_W-1:0] slot_res_reg        [ 0:SLOTS-1];
    reg  [ `SRG_RES_W-1:0] slot_res_next       [ 0:SLOTS-1];
    reg  [      SLOTS-1:0] slot_conv_reg;
    reg  [      SLOTS-1:0] slot_conv_next;
    reg  [            3:0] slot_outer_reg      [ 0:SLOTS-1];
    reg  [            3:0] slot_outer_next     [ 0:SLOTS-1];
    reg  [            2:0] slot_inner_reg      [ 0:SLOTS-1];
    reg  [            2:0] slot_inner_next     [ 0:SLOTS-1];
    reg  [    UNSAT_W-1:0] slot_unsat_reg      [ 0:SLOTS-1];
    reg  [    UNSAT_W-1:0] slot_unsat_next     [ 0:SLOTS-1];

    // Output side
    reg  [     SLOT_W-1:0] head_reg;
    reg  [     SLOT_W-1:0] head_next;
    reg  [            1:0] out_phase_reg;
    reg  [            1:0] out_phase_next;
    reg                    commit_reg;
    reg                    commit_next;
    reg                    bits_valid_reg;
    reg                    bits_valid_next;
    reg  [    CHUNK_W-1:0] bits_data_reg;
    reg  [    CHUNK_W-1:0] bits_data_next;
    reg                    bits_last_reg;
    reg                    bits_last_next;
    reg                    stat_valid_reg;
    reg                    stat_valid_next;
    reg  [`SRG_STAT_W-1:0] stat_data_reg;
    reg  [`SRG_STAT_W-1:0] stat_data_next;
    reg  [            5:0] stat_iters_reg;
    reg  [            5:0] stat_iters_next;
    reg                    rd_en_reg;
    reg                    rd_en_next;
    reg  [     ADDR_W-1:0] rd_addr_reg;
    reg  [     ADDR_W-1:0] rd_addr_next;
    reg  [     RD_LAT-1:0] rd_pipe_reg;
    reg  [     RD_LAT-1:0] rd_pipe_next;
    reg                    data_ok_reg;
    reg                    data_ok_next;
    reg                    loaded_reg;
    reg                    loaded_next;
    reg  [    INDEX_W-1:0] load_ix_reg;
    reg  [    INDEX_W-1:0] load_ix_next;
    reg  [    INDEX_W-1:0] last_ix_reg;
    reg  [    INDEX_W-1:0] last_ix_next;
    reg                    release_reg;
    reg                    release_next;
    reg  [     SLOT_W-1:0] release_slot_reg;
    reg  [     SLOT_W-1:0] release_slot_next;
    reg                    ev_valid_reg;
    reg                    ev_valid_next;
    reg  [ `SRG_RES_W-1:0] ev_result_reg;
    reg  [ `SRG_RES_W-1:0] ev_result_next;
    reg                    ev_conv_reg;
    reg                    ev_conv_next;
    reg  [            5:0] ev_iters_reg;
    reg  [            5:0] ev_iters_next;

    // Decision copy
    reg  [            2:0] copy_phase_reg;
    reg  [            2:0] copy_phase_next;
    reg                    copy_pend_reg;
    reg                    copy_pend_next;
    reg  [     SLOT_W-1:0] copy_pend_slot_reg;
    reg  [     SLOT_W-1:0] copy_pend_slot_next;
    reg                    copy_pend_ctx_reg;
    reg                    copy_pend_ctx_next;
    reg  [     SLOT_W-1:0] copy_slot_reg;
    reg  [     SLOT_W-1:0] copy_slot_next;
    reg                    copy_ctx_reg;
    reg                    copy_ctx_next;
    reg  [            3:0] copy_zdiv_reg;
    reg  [            3:0] copy_zdiv_next;
    reg  [        Q_W-1:0] copy_qlast_reg;
    reg  [        Q_W-1:0] copy_qlast_next;
    reg  [      BLK_W-1:0] copy_blast_reg;
    reg  [      BLK_W-1:0] copy_blast_next;
    reg  [      BLK_W-1:0] copy_blk_reg;
    reg  [      BLK_W-1:0] copy_blk_next;
    reg  [        Q_W-1:0] copy_q_reg;
    reg  [        Q_W-1:0] copy_q_next;
    reg  [            2:0] copy_t_reg;
    reg  [            2:0] copy_t_next;
    reg  [  DM_ADDR_W-1:0] copy_addr_reg;
    reg  [  DM_ADDR_W-1:0] copy_addr_next;
    reg  [    INDEX_W-1:0] copy_chunk_reg;
    reg  [    INDEX_W-1:0] copy_chunk_next;
    reg  [     DM_LAT-1:0] arr_valid_reg;
    reg  [     DM_LAT-1:0] arr_valid_next;
    reg  [        Q_W-1:0] arr_q_reg           [0:DM_LAT-1];
    reg  [     DM_LAT-1:0] arr_last_reg;
    reg  [    BLOCK_W-1:0] block_reg;
    reg  [     DATA_W-1:0] word_reg;
    reg                    wr_en_reg;
    reg                    wr_en_next;
    reg  [     ADDR_W-1:0] wr_addr_reg;
    reg  [     ADDR_W-1:0] wr_addr_next;
    reg                    ctx_rel_reg;
    reg                    ctx_rel_next;
    reg                    ctx_rel_ctx_reg;
    reg                    ctx_rel_ctx_next;

    // Head frame
    wire [`SRG_DESC_W-1:0] head_desc;
    wire [ `SRG_HDR_W-1:0] head_hdr;
    wire [            6:0] head_blocks;
    wire [    INDEX_W-1:0] head_words;
    wire [    INDEX_W-1:0] head_last_ix;
    wire                   head_ready;
    wire [ `SRG_RES_W-1:0] head_res;
    wire                   head_decoded;
    wire [            2:0] head_outer_less;
    wire [            2:0] head_iters_per_pass;
    wire [            5:0] head_iters;
    wire [`SRG_STAT_W-1:0] head_stat;
    wire [            1:0] head_state;
    wire                   head_conv;
    wire [            3:0] head_outer;
    wire [            2:0] head_inner;
    wire [    UNSAT_W-1:0] head_unsat;
    wire                   committed;

    // Select the head slot's fields
    assign head_desc = slot_desc_flat[slot_entry(head_reg)*`SRG_DESC_W+:`SRG_DESC_W];
    assign head_hdr = slot_hdr_flat[slot_entry(head_reg)*`SRG_HDR_W+:`SRG_HDR_W];
    assign head_state = slot_state_reg[slot_entry(head_reg)];
    assign head_res = slot_res_reg[slot_entry(head_reg)];
    assign head_conv = slot_conv_reg[slot_entry(head_reg)];
    assign head_outer = slot_outer_reg[slot_entry(head_reg)];
    assign head_inner = slot_inner_reg[slot_entry(head_reg)];
    assign head_unsat = slot_unsat_reg[slot_entry(head_reg)];

    assign head_blocks = head_hdr[`SRG_HDR_NB] - {2'b00, head_hdr[`SRG_HDR_MB]};
    assign head_words = head_blocks * head_hdr[`SRG_HDR_ZDIV];
    assign head_last_ix = head_words[INDEX_W-1:0] - 1'b1;
    assign head_ready = (head_state == SLOT_READY);
    assign head_decoded = (head_res == `SRG_RES_DECODED);
    assign head_outer_less = head_outer[2:0] - 1'b1;
    assign head_iters_per_pass = {1'b0, head_desc[`SRG_DESC_INNER]} + 1'b1;
    assign head_iters = head_outer_less * head_iters_per_pass + {3'b000, head_inner};
    assign committed = commit_reg | bits_valid_reg | stat_valid_reg;

    assign head_stat = {
        {(`SRG_STAT_W - 45) {1'b0}},
        head_decoded ? head_unsat : {UNSAT_W{1'b0}},
        5'd0,
        head_decoded ? head_inner : 3'd0,
        head_decoded ? head_outer : 4'd0,
        head_decoded & head_conv,
        head_res,
        head_desc[`SRG_DESC_TAG]
    };

    // Stream handshakes
    wire               bits_fire;
    wire               stat_fire;
    wire               rd_back;
    wire [CHUNK_W-1:0] load_chunk;
    wire               can_load;

    assign bits_fire = bits_valid_reg & m_axis_bits_tready;
    assign stat_fire = stat_valid_reg & m_axis_stat_tready;
    assign rd_back = rd_pipe_reg[RD_LAT-1];
    assign load_chunk = eg_slot_rd_data[load_ix_reg[CHUNK_IX_W-1:0]*CHUNK_W+:CHUNK_W];
    assign can_load   = (out_phase_reg == OUT_BITS) & data_ok_reg & ~loaded_reg & (~bits_valid_reg | m_axis_bits_tready) & ~(ctrl_abort & ~committed);

    // Copy start
    wire [`SRG_HDR_W-1:0] pend_hdr;
    wire [           6:0] pend_blocks;
    wire [       Q_W+1:0] pend_k;
    wire                  copy_go;
    wire                  emit;
    wire                  emit_block_end;
    wire                  emit_frame_end;
    wire                  arr_now;

    assign pend_hdr       = slot_hdr_flat[slot_entry(copy_pend_slot_reg)*`SRG_HDR_W+:`SRG_HDR_W];
    assign pend_blocks    = pend_hdr[`SRG_HDR_NB] - {2'b00, pend_hdr[`SRG_HDR_MB]} - 1'b1;
    assign pend_k         = {pend_hdr[`SRG_HDR_ZDIV], {K_SHIFT{1'b0}}} - 1'b1;
    assign copy_go        = copy_pend_reg & (copy_phase_reg == COPY_IDLE) & ~ctrl_abort;
    assign emit           = (copy_phase_reg == COPY_EMIT);
    assign emit_block_end = ({1'b0, copy_t_reg} == copy_zdiv_reg - 1'b1);
    assign emit_frame_end = emit_block_end & (copy_blk_reg == copy_blast_reg);
    assign arr_now        = arr_valid_reg[DM_LAT-1];

    always @(*) begin
        head_next           = head_reg;
        out_phase_next      = out_phase_reg;
        commit_next         = committed;
        bits_valid_next     = bits_valid_reg;
        bits_data_next      = bits_data_reg;
        bits_last_next      = bits_last_reg;
        stat_valid_next     = stat_valid_reg;
        stat_data_next      = stat_data_reg;
        stat_iters_next     = stat_iters_reg;
        rd_en_next          = 1'b0;
        rd_addr_next        = rd_addr_reg;
        rd_pipe_next        = {rd_pipe_reg[RD_LAT-2:0], rd_en_reg};
        data_ok_next        = data_ok_reg | rd_back;
        loaded_next         = loaded_reg;
        load_ix_next        = load_ix_reg;
        last_ix_next        = last_ix_reg;
        release_next        = 1'b0;
        release_slot_next   = release_slot_reg;
        ev_valid_next       = 1'b0;
        ev_result_next      = ev_result_reg;
        ev_conv_next        = ev_conv_reg;
        ev_iters_next       = ev_iters_reg;
        slot_conv_next      = slot_conv_reg;
        copy_phase_next     = copy_phase_reg;
        copy_pend_next      = copy_pend_reg;
        copy_pend_slot_next = copy_pend_slot_reg;
        copy_pend_ctx_next  = copy_pend_ctx_reg;
        copy_slot_next      = copy_slot_reg;
        copy_ctx_next       = copy_ctx_reg;
        copy_zdiv_next      = copy_zdiv_reg;
        copy_qlast_next     = copy_qlast_reg;
        copy_blast_next     = copy_blast_reg;
        copy_blk_next       = copy_blk_reg;
        copy_q_next         = copy_q_reg;
        copy_t_next         = copy_t_reg;
        copy_addr_next      = copy_addr_reg;
        copy_chunk_next     = copy_chunk_reg;
        arr_valid_next      = {arr_valid_reg[DM_LAT-2:0], copy_phase_reg == COPY_ISSUE};
        wr_en_next          = 1'b0;
        wr_addr_next        = wr_addr_reg;
        ctx_rel_next        = 1'b0;
        ctx_rel_ctx_next    = ctx_rel_ctx_reg;
        for (i = 0; i < SLOTS; i = i + 1) begin
            slot_state_next[i] = slot_state_reg[i];
            slot_res_next[i]   = slot_res_reg[i];
            slot_outer_next[i] = slot_outer_reg[i];
            slot_inner_next[i] = slot_inner_reg[i];
            slot_unsat_next[i] = slot_unsat_reg[i];
        end

        // Take a rejection
        if (in_rej_valid) begin
            slot_state_next[in_rej_slot] = SLOT_READY;
            slot_res_next[in_rej_slot]   = in_rej_result;
        end

        // Take a decoded frame and queue its copy
        if (lp_done_valid) begin
            slot_state_next[lp_done_slot] = SLOT_COPY;
            slot_res_next[lp_done_slot]   = `SRG_RES_DECODED;
            slot_conv_next[lp_done_slot]  = lp_done_converged;
            slot_outer_next[lp_done_slot] = lp_done_outer;
            slot_inner_next[lp_done_slot] = lp_done_inner;
            slot_unsat_next[lp_done_slot] = lp_done_unsat;
            copy_pend_next                = 1'b1;
            copy_pend_slot_next           = lp_done_slot;
            copy_pend_ctx_next            = lp_done_ctx;
        end

        // Start the next copy
        if (copy_go) begin
            copy_pend_next  = lp_done_valid;
            copy_phase_next = COPY_ISSUE;
            copy_slot_next  = copy_pend_slot_reg;
            copy_ctx_next   = copy_pend_ctx_reg;
            copy_zdiv_next  = pend_hdr[`SRG_HDR_ZDIV];
            copy_qlast_next = pend_k[Q_W-1:0];
            copy_blast_next = pend_blocks[BLK_W-1:0];
            copy_blk_next   = {BLK_W{1'b0}};
            copy_q_next     = {Q_W{1'b0}};
            copy_t_next     = 3'd0;
            copy_addr_next  = {DM_ADDR_W{1'b0}};
            copy_chunk_next = {INDEX_W{1'b0}};
        end

        // Read the decision words of one block
        if (copy_phase_reg == COPY_ISSUE) begin
            copy_addr_next = copy_addr_reg + 1'b1;
            copy_q_next    = copy_q_reg + 1'b1;
            if (copy_q_reg == copy_qlast_reg) begin
                copy_q_next     = {Q_W{1'b0}};
                copy_phase_next = COPY_DRAIN;
            end
        end

        // Wait for the last word of the block
        if ((copy_phase_reg == COPY_DRAIN) & arr_now & arr_last_reg[DM_LAT-1]) begin
            copy_phase_next = COPY_EMIT;
        end

        // Move the block into slot words, 32 bits a cycle
        if (emit) begin
            copy_chunk_next = copy_chunk_reg + 1'b1;
            copy_t_next     = copy_t_reg + 1'b1;
            if ((&copy_chunk_reg[CHUNK_IX_W-1:0]) | emit_frame_end) begin
                wr_en_next   = 1'b1;
                wr_addr_next = copy_chunk_reg[INDEX_W-1:CHUNK_IX_W];
            end
            if (emit_block_end) begin
                copy_t_next   = 3'd0;
                copy_blk_next = copy_blk_reg + 1'b1;
                if (emit_frame_end) begin
                    copy_phase_next = COPY_FINISH;
                end else begin
                    copy_phase_next = COPY_ISSUE;
                end
            end
        end

        // Hand the frame to the output and free the context
        if (copy_phase_reg == COPY_FINISH) begin
            copy_phase_next                = COPY_IDLE;
            slot_state_next[copy_slot_reg] = SLOT_READY;
            ctx_rel_next                   = 1'b1;
            ctx_rel_ctx_next               = copy_ctx_reg;
        end

        // Start the head frame
        if ((out_phase_reg == OUT_IDLE) & head_ready & ~ctrl_abort) begin
            if (head_decoded) begin
                out_phase_next = OUT_BITS;
                rd_en_next     = 1'b1;
                rd_addr_next   = {ADDR_W{1'b0}};
                data_ok_next   = 1'b0;
                loaded_next    = 1'b0;
                load_ix_next   = {INDEX_W{1'b0}};
                last_ix_next   = head_last_ix;
            end else begin
                out_phase_next = OUT_LOAD;
            end
        end

        // Send the bits words
        if (bits_fire) begin
            bits_valid_next = 1'b0;
            if (bits_last_reg) begin
                out_phase_next = OUT_LOAD;
            end
        end
        if (can_load) begin
            bits_valid_next = 1'b1;
            bits_data_next  = load_chunk;
            bits_last_next  = (load_ix_reg == last_ix_reg);
            load_ix_next    = load_ix_reg + 1'b1;
            if (load_ix_reg == last_ix_reg) begin
                loaded_next = 1'b1;
            end else if (&load_ix_reg[CHUNK_IX_W-1:0]) begin
                rd_en_next   = 1'b1;
                rd_addr_next = load_ix_reg[INDEX_W-1:CHUNK_IX_W] + 1'b1;
                data_ok_next = 1'b0;
            end
        end

        // Present the status word
        if ((out_phase_reg == OUT_LOAD) & ~(ctrl_abort & ~committed)) begin
            out_phase_next  = OUT_STAT;
            stat_valid_next = 1'b1;
            stat_data_next  = head_stat;
            stat_iters_next = head_decoded ? head_iters : 6'd0;
        end

        // Retire the head frame
        if (stat_fire) begin
            stat_valid_next           = 1'b0;
            out_phase_next            = OUT_IDLE;
            commit_next               = 1'b0;
            slot_state_next[head_reg] = SLOT_FREE;
            head_next                 = (head_reg == SLOTS - 1) ? {SLOT_W{1'b0}} : head_reg + 1'b1;
            release_next              = 1'b1;
            release_slot_next         = head_reg;
            ev_valid_next             = 1'b1;
            ev_result_next            = stat_data_reg[`SRG_STAT_RESULT];
            ev_conv_next              = stat_data_reg[`SRG_STAT_CONVERGED];
            ev_iters_next             = stat_iters_reg;
        end

        // Abort every frame that is not committed
        //
        // A committed head frame finishes. Hand-offs that arrive with the
        // abort lose to it, and a copy in progress is dropped without
        // freeing its context, which the loop takes back itself.
        if (ctrl_abort) begin
            for (i = 0; i < SLOTS; i = i + 1) begin
                if ((slot_state_reg[i] != SLOT_FREE) & ~((i[SLOT_W-1:0] == head_reg) & committed)) begin
                    slot_state_next[i] = SLOT_READY;
                    slot_res_next[i]   = `SRG_RES_ABORTED;
                end
            end
            if (~committed) begin
                out_phase_next = OUT_IDLE;
                rd_en_next     = 1'b0;
                rd_pipe_next   = {RD_LAT{1'b0}};
                data_ok_next   = 1'b0;
            end
            copy_phase_next = COPY_IDLE;
            copy_pend_next  = 1'b0;
            arr_valid_next  = {DM_LAT{1'b0}};
            wr_en_next      = 1'b0;
            ctx_rel_next    = 1'b0;
        end

        // Take an admitted slot
        if (in_admit_valid) begin
            slot_state_next[in_admit_slot] = SLOT_WAIT;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            head_reg       <= {SLOT_W{1'b0}};
            out_phase_reg  <= OUT_IDLE;
            commit_reg     <= 1'b0;
            bits_valid_reg <= 1'b0;
            stat_valid_reg <= 1'b0;
            rd_en_reg      <= 1'b0;
            rd_pipe_reg    <= {RD_LAT{1'b0}};
            data_ok_reg    <= 1'b0;
            loaded_reg     <= 1'b0;
            release_reg    <= 1'b0;
            ev_valid_reg   <= 1'b0;
            copy_phase_reg <= COPY_IDLE;
            copy_pend_reg  <= 1'b0;
            arr_valid_reg  <= {DM_LAT{1'b0}};
            wr_en_reg      <= 1'b0;
            ctx_rel_reg    <= 1'b0;
            bits_last_reg  <= 1'b0;
            for (i = 0; i < SLOTS; i = i + 1) begin
                slot_state_reg[i] <= SLOT_FREE;
            end
        end else begin
            head_reg       <= head_next;
            out_phase_reg  <= out_phase_next;
            commit_reg     <= commit_next;
            bits_valid_reg <= bits_valid_next;
            stat_valid_reg <= stat_valid_next;
            rd_en_reg      <= rd_en_next;
            rd_pipe_reg    <= rd_pipe_next;
            data_ok_reg    <= data_ok_next;
            loaded_reg     <= loaded_next;
            release_reg    <= release_next;
            ev_valid_reg   <= ev_valid_next;
            copy_phase_reg <= copy_phase_next;
            copy_pend_reg  <= copy_pend_next;
            arr_valid_reg  <= arr_valid_next;
            wr_en_reg      <= wr_en_next;
            ctx_rel_reg    <= ctx_rel_next;
            bits_last_reg  <= bits_last_next;
            for (i = 0; i < SLOTS; i = i + 1) begin
                slot_state_reg[i] <= slot_state_next[i];
            end
        end
    end

    // Fields, counters and data need no reset
    always @(posedge clk) begin
        for (i = 0; i < SLOTS; i = i + 1) begin
            slot_res_reg[i]   <= slot_res_next[i];
            slot_outer_reg[i] <= slot_outer_next[i];
            slot_inner_reg[i] <= slot_inner_next[i];
            slot_unsat_reg[i] <= slot_unsat_next[i];
        end
        slot_conv_reg      <= slot_conv_next;
        bits_data_reg      <= bits_data_next;
        stat_data_reg      <= stat_data_next;
        stat_iters_reg     <= stat_iters_next;
        rd_addr_reg        <= rd_addr_next;
        load_ix_reg        <= load_ix_next;
        last_ix_reg        <= last_ix_next;
        release_slot_reg   <= release_slot_next;
        ev_result_reg      <= ev_result_next;
        ev_conv_reg        <= ev_conv_next;
        ev_iters_reg       <= ev_iters_next;
        copy_pend_slot_reg <= copy_pend_slot_next;
        copy_pend_ctx_reg  <= copy_pend_ctx_next;
        copy_slot_reg      <= copy_slot_next;
        copy_ctx_reg       <= copy_ctx_next;
        copy_zdiv_reg      <= copy_zdiv_next;
        copy_qlast_reg     <= copy_qlast_next;
        copy_blast_reg     <= copy_blast_next;
        copy_blk_reg       <= copy_blk_next;
        copy_q_reg         <= copy_q_next;
        copy_t_reg         <= copy_t_next;
        copy_addr_reg      <= copy_addr_next;
        copy_chunk_reg     <= copy_chunk_next;
        wr_addr_reg        <= wr_addr_next;
        ctx_rel_ctx_reg    <= ctx_rel_ctx_next;
        arr_q_reg[0]       <= copy_q_reg;
        arr_last_reg[0]    <= (copy_q_reg == copy_qlast_reg);
        for (i = 1; i < DM_LAT; i = i + 1) begin
            arr_q_reg[i]    <= arr_q_reg[i-1];
            arr_last_reg[i] <= arr_last_reg[i-1];
        end
    end

    // Scatter of decision words into the block
    //
    // Decision word q of a block holds block bit q + k p in lane p. For each
    // block bit and each Z / 32 the source lane and word are constants, so
    // the scatter is a fixed AND-OR per bit.
    wire [ ZDIV_MAX:1] zdiv_hot;
    wire [  Q_MAX-1:0] q_hot;
    wire [BLOCK_W-1:0] scatter_hit;
    wire [BLOCK_W-1:0] scatter_bit;

    generate
        for (z = 1; z <= ZDIV_MAX; z = z + 1) begin : g_zdiv_hot
            assign zdiv_hot[z] = (copy_zdiv_reg == z);
        end
        for (r = 0; r < Q_MAX; r = r + 1) begin : g_q_hot
            assign q_hot[r] = (arr_q_reg[DM_LAT-1] == r);
        end
        for (r = 0; r < BLOCK_W; r = r + 1) begin : g_bit
            wire [ZDIV_MAX:1] hit;
            wire [ZDIV_MAX:1] lane;

            for (z = 1; z <= ZDIV_MAX; z = z + 1) begin : g_zdiv
                localparam K = z * 32 / LANES;

                if (r < 32 * z) begin : g_used
                    assign hit[z]  = zdiv_hot[z] & q_hot[r%K];
                    assign lane[z] = eg_dm_rd_data[r/K];
                end else begin : g_unused
                    assign hit[z]  = 1'b0;
                    assign lane[z] = 1'b0;
                end
            end

            assign scatter_hit[r] = arr_now & (|hit);
            assign scatter_bit[r] = |(hit & lane);
        end
    endgenerate

    // Fill and shift the block
    always @(posedge clk) begin
        for (i = 0; i < BLOCK_W; i = i + 1) begin
            if (scatter_hit[i]) begin
                block_reg[i] <= scatter_bit[i];
            end else if (emit) begin
                block_reg[i] <= (i + CHUNK_W < BLOCK_W) ? block_reg[(i+CHUNK_W)%BLOCK_W] : 1'b0;
            end
        end
    end

    // Place the next 32 bits in the slot word
    always @(posedge clk) begin
        if (emit) begin
            word_reg[copy_chunk_reg[CHUNK_IX_W-1:0]*CHUNK_W+:CHUNK_W] <= block_reg[CHUNK_W-1:0];
        end
    end

    assign m_axis_bits_tvalid   = bits_valid_reg;
    assign m_axis_bits_tdata    = bits_data_reg;
    assign m_axis_bits_tlast    = bits_last_reg;
    assign m_axis_stat_tvalid   = stat_valid_reg;
    assign m_axis_stat_tdata    = stat_data_reg;

    assign eg_ctx_release_valid = ctx_rel_reg;
    assign eg_ctx_release_ctx   = ctx_rel_ctx_reg;
    assign eg_release_valid     = release_reg;
    assign eg_release_slot      = release_slot_reg;

    assign eg_wr_slot           = copy_slot_reg;
    assign eg_rd_slot           = head_reg;
    assign eg_slot_wr_en        = wr_en_reg;
    assign eg_slot_wr_addr      = wr_addr_reg;
    assign eg_slot_wr_data      = word_reg;
    assign eg_slot_rd_en        = rd_en_reg;
    assign eg_slot_rd_addr      = rd_addr_reg;

    assign eg_dm_rd_en          = (copy_phase_reg == COPY_ISSUE);
    assign eg_dm_rd_ctx         = copy_ctx_reg;
    assign eg_dm_rd_addr        = copy_addr_reg;

    assign ev_stat_valid        = ev_valid_reg;
    assign ev_stat_result       = ev_result_reg;
    assign ev_stat_converged    = ev_conv_reg;
    assign ev_stat_iters        = ev_iters_reg;

endmodule
