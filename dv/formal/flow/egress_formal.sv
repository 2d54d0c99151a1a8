// Egress proof harness

`include "srg_defs.vh"

module egress_formal (
    input wire                    clk,

    input wire                    env_admit,
    input wire [15:0]             env_tag,
    input wire                    env_fill,
    input wire [`SRG_SLOT_ID_W-1:0] env_fill_slot,
    input wire                    env_rej,
    input wire [`SRG_SLOT_ID_W-1:0] env_rej_slot,
    input wire [`SRG_RES_W-1:0]   env_rej_result,
    input wire                    env_done,
    input wire [`SRG_SLOT_ID_W-1:0] env_done_slot,
    input wire                    env_done_ctx,
    input wire                    lp_done_converged,
    input wire [3:0]              lp_done_outer,
    input wire [2:0]              lp_done_inner,
    input wire [`SRG_UNSAT_W-1:0] lp_done_unsat,
    input wire                    ctrl_abort,
    input wire                    bits_tready,
    input wire                    stat_tready,
    input wire [`SRG_SLOT_DATA_W-1:0] eg_slot_rd_data,
    input wire [`SRG_LANES-1:0]   eg_dm_rd_data
);

    localparam SLOTS  = `SRG_SLOTS;
    localparam SLOT_W = `SRG_SLOT_ID_W;

    // One reset cycle at the start
    reg  started = 1'b0;
    wire rst_n;

    always @(posedge clk) begin
        started <= 1'b1;
    end

    assign rst_n = started;

    // Owners kept by the environment
    localparam [1:0] OWN_NONE    = 2'd0;
    localparam [1:0] OWN_INGRESS = 2'd1;
    localparam [1:0] OWN_LOOP    = 2'd2;
    localparam [1:0] OWN_EGRESS  = 2'd3;

    reg  [1:0]              slot_owner[0:3];
    reg  [1:0]              ctx_owner [0:1];
    reg  [SLOT_W-1:0]       admit_ptr;
    reg  [SLOT_W-1:0]       release_ptr;
    reg  [15:0]             slot_tag  [0:3];
    integer                 i;

    // Hand-offs that follow the rules of the other units
    wire                    in_admit_valid;
    wire                    in_rej_valid;
    wire                    lp_done_valid;
    wire                    fill;

    assign in_admit_valid = env_admit & (slot_owner[admit_ptr] == OWN_NONE) & ~ctrl_abort;
    assign fill           = env_fill & (slot_owner[env_fill_slot] == OWN_INGRESS) & ~ctrl_abort;
    assign in_rej_valid   = env_rej & (slot_owner[env_rej_slot] == OWN_INGRESS) & ~ctrl_abort & (env_rej_result >= 3'd1) & (env_rej_result <= 3'd4)
                            & ~(fill & (env_fill_slot == env_rej_slot));
    assign lp_done_valid  = env_done & (slot_owner[env_done_slot] == OWN_LOOP) & (ctx_owner[env_done_ctx] == OWN_LOOP)
                            & (lp_done_outer >= 4'd1) & (lp_done_outer <= 4'd8) & (lp_done_inner >= 3'd1) & (lp_done_inner <= 3'd4);

    // Header of the smallest code, N = 64
    localparam [31:0] HDR = {9'd1, 5'd16, 2'd0, 5'd1, 7'd2, 4'd1};

    wire [SLOTS*`SRG_DESC_W-1:0] slot_desc_flat;
    wire [SLOTS*`SRG_HDR_W-1:0]  slot_hdr_flat;

    genvar s;
    generate
        for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
            assign slot_desc_flat[s*`SRG_DESC_W+:`SRG_DESC_W] = {48'd0, slot_tag[s]};
            assign slot_hdr_flat[s*`SRG_HDR_W+:`SRG_HDR_W]    = HDR;
        end
    endgenerate

    wire                          m_axis_bits_tvalid;
    wire [31:0]                   m_axis_bits_tdata;
    wire                          m_axis_bits_tlast;
    wire                          m_axis_stat_tvalid;
    wire [`SRG_STAT_W-1:0]        m_axis_stat_tdata;
    wire                          eg_ctx_release_valid;
    wire                          eg_ctx_release_ctx;
    wire                          eg_release_valid;
    wire [SLOT_W-1:0]             eg_release_slot;
    wire [SLOT_W-1:0]             eg_wr_slot;
    wire [SLOT_W-1:0]             eg_rd_slot;
    wire                          eg_slot_wr_en;
    wire [`SRG_SLOT_ADDR_W-1:0]   eg_slot_wr_addr;
    wire [`SRG_SLOT_DATA_W-1:0]   eg_slot_wr_data;
    wire                          eg_slot_rd_en;
    wire [`SRG_SLOT_ADDR_W-1:0]   eg_slot_rd_addr;
    wire                          eg_dm_rd_en;
    wire                          eg_dm_rd_ctx;
    wire [`SRG_DM_ADDR_W-1:0]     eg_dm_rd_addr;
    wire                          ev_stat_valid;
    wire [`SRG_RES_W-1:0]         ev_stat_result;
    wire                          ev_stat_converged;
    wire [5:0]                    ev_stat_iters;

    srg_egress u_egress (
        .clk                 (clk),
        .rst_n               (rst_n),
        .m_axis_bits_tvalid  (m_axis_bits_tvalid),
        .m_axis_bits_tready  (bits_tready),
        .m_axis_bits_tdata   (m_axis_bits_tdata),
        .m_axis_bits_tlast   (m_axis_bits_tlast),
        .m_axis_stat_tvalid  (m_axis_stat_tvalid),
        .m_axis_stat_tready  (stat_tready),
        .m_axis_stat_tdata   (m_axis_stat_tdata),
        .ctrl_abort          (ctrl_abort),
        .slot_desc_flat      (slot_desc_flat),
        .slot_hdr_flat       (slot_hdr_flat),
        .in_admit_valid      (in_admit_valid),
        .in_admit_slot       (admit_ptr),
        .in_rej_valid        (in_rej_valid),
        .in_rej_slot         (env_rej_slot),
        .in_rej_result       (env_rej_result),
        .lp_done_valid       (lp_done_valid),
        .lp_done_slot        (env_done_slot),
        .lp_done_ctx         (env_done_ctx),
        .lp_done_converged   (lp_done_converged),
        .lp_done_outer       (lp_done_outer),
        .lp_done_inner       (lp_done_inner),
        .lp_done_unsat       (lp_done_unsat),
        .eg_ctx_release_valid(eg_ctx_release_valid),
        .eg_ctx_release_ctx  (eg_ctx_release_ctx),
        .eg_release_valid    (eg_release_valid),
        .eg_release_slot     (eg_release_slot),
        .eg_wr_slot          (eg_wr_slot),
        .eg_rd_slot          (eg_rd_slot),
        .eg_slot_wr_en       (eg_slot_wr_en),
        .eg_slot_wr_addr     (eg_slot_wr_addr),
        .eg_slot_wr_data     (eg_slot_wr_data),
        .eg_slot_rd_en       (eg_slot_rd_en),
        .eg_slot_rd_addr     (eg_slot_rd_addr),
        .eg_slot_rd_data     (eg_slot_rd_data),
        .eg_dm_rd_en         (eg_dm_rd_en),
        .eg_dm_rd_ctx        (eg_dm_rd_ctx),
        .eg_dm_rd_addr       (eg_dm_rd_addr),
        .eg_dm_rd_data       (eg_dm_rd_data),
        .ev_stat_valid       (ev_stat_valid),
        .ev_stat_result      (ev_stat_result),
        .ev_stat_converged   (ev_stat_converged),
        .ev_stat_iters       (ev_stat_iters)
    );

    // Tags of the admitted frames, oldest first
    reg  [15:0]             tag_fifo[0:3];
    reg  [1:0]              tag_rd;
    reg  [1:0]              tag_wr;
    reg  [2:0]              tag_count;
    wire                    stat_fire;

    assign stat_fire = m_axis_stat_tvalid & stat_tready;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < 4; i = i + 1) begin
                slot_owner[i] <= OWN_NONE;
            end
            ctx_owner[0] <= OWN_LOOP;
            ctx_owner[1] <= OWN_LOOP;
            admit_ptr    <= {SLOT_W{1'b0}};
            release_ptr  <= {SLOT_W{1'b0}};
            tag_rd       <= 2'd0;
            tag_wr       <= 2'd0;
            tag_count    <= 3'd0;
        end else begin
            if (fill) begin
                slot_owner[env_fill_slot] <= OWN_LOOP;
            end
            if (in_rej_valid) begin
                slot_owner[env_rej_slot] <= OWN_EGRESS;
            end
            if (lp_done_valid && !ctrl_abort) begin
                slot_owner[env_done_slot] <= OWN_EGRESS;
                ctx_owner[env_done_ctx]   <= OWN_EGRESS;
            end
            if (eg_ctx_release_valid && !ctrl_abort) begin
                ctx_owner[eg_ctx_release_ctx] <= OWN_LOOP;
            end
            if (ctrl_abort) begin
                for (i = 0; i < SLOTS; i = i + 1) begin
                    if (slot_owner[i] != OWN_NONE) begin
                        slot_owner[i] <= OWN_EGRESS;
                    end
                end
                ctx_owner[0] <= OWN_LOOP;
                ctx_owner[1] <= OWN_LOOP;
            end
            if (eg_release_valid) begin
                slot_owner[eg_release_slot] <= OWN_NONE;
                release_ptr                 <= (release_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : release_ptr + 1'b1;
            end
            if (in_admit_valid) begin
                slot_owner[admit_ptr] <= OWN_INGRESS;
                slot_tag[admit_ptr]   <= env_tag;
                admit_ptr             <= (admit_ptr == SLOTS - 1) ? {SLOT_W{1'b0}} : admit_ptr + 1'b1;
                tag_fifo[tag_wr]      <= env_tag;
                tag_wr                <= tag_wr + 1'b1;
            end
            if (stat_fire) begin
                tag_rd <= tag_rd + 1'b1;
            end
            tag_count <= tag_count + in_admit_valid - stat_fire;
        end
    end

    // Order and uniqueness of the tags
    always @(posedge clk) begin
        if (rst_n) begin
            assert (tag_count <= SLOTS);
            assert (!m_axis_stat_tvalid || tag_count != 0);
            assert (!m_axis_stat_tvalid || m_axis_stat_tdata[`SRG_STAT_TAG] == tag_fifo[tag_rd]);
            assert (!m_axis_bits_tvalid || tag_count != 0);
            assert (!(m_axis_bits_tvalid && m_axis_stat_tvalid));
        end
    end

    // Ports used by their owner only
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!eg_release_valid || (eg_release_slot == release_ptr && slot_owner[eg_release_slot] == OWN_EGRESS));
            assert (!eg_ctx_release_valid || ctrl_abort || ctx_owner[eg_ctx_release_ctx] == OWN_EGRESS);
            assert (!eg_slot_wr_en || ctrl_abort || slot_owner[eg_wr_slot] == OWN_EGRESS);
            assert (!eg_slot_rd_en || slot_owner[eg_rd_slot] == OWN_EGRESS);
            assert (!eg_dm_rd_en || ctrl_abort || ctx_owner[eg_dm_rd_ctx] == OWN_EGRESS);
            assert (!m_axis_stat_tvalid || slot_owner[release_ptr] == OWN_EGRESS);
            assert (!m_axis_bits_tvalid || slot_owner[release_ptr] == OWN_EGRESS);
        end
    end

    // Words held under backpressure
    reg                     bits_wait;
    reg  [32:0]             bits_word;
    reg                     stat_wait;
    reg  [`SRG_STAT_W-1:0]  stat_word;

    always @(posedge clk) begin
        if (!rst_n) begin
            bits_wait <= 1'b0;
            stat_wait <= 1'b0;
        end else begin
            bits_wait <= m_axis_bits_tvalid & ~bits_tready;
            bits_word <= {m_axis_bits_tlast, m_axis_bits_tdata};
            stat_wait <= m_axis_stat_tvalid & ~stat_tready;
            stat_word <= m_axis_stat_tdata;
        end
    end

    always @(posedge clk) begin
        if (rst_n) begin
            assert (!bits_wait || (m_axis_bits_tvalid && {m_axis_bits_tlast, m_axis_bits_tdata} == bits_word));
            assert (!stat_wait || (m_axis_stat_tvalid && m_axis_stat_tdata == stat_word));
        end
    end

`ifdef EGRESS_INVARIANTS
    // Invariants that tie the owners to the egress state, for induction
    localparam [1:0] SLOT_FREE  = 2'd0;
    localparam [1:0] SLOT_WAIT  = 2'd1;
    localparam [1:0] SLOT_COPY  = 2'd2;
    localparam [1:0] SLOT_READY = 2'd3;
    localparam [1:0] OUT_IDLE   = 2'd0;
    localparam [1:0] OUT_BITS   = 2'd1;
    localparam [1:0] OUT_STAT   = 2'd3;
    localparam [2:0] COPY_IDLE  = 3'd0;
    localparam [2:0] COPY_ISSUE = 3'd1;
    localparam [2:0] COPY_DRAIN = 3'd2;

    wire [1:0]        state    [0:2];
    wire [SLOT_W-1:0] head;
    wire              release_now;
    wire [SLOT_W-1:0] release_at;
    wire [2:0]        copy_phase;
    wire [1:0]        out_phase;
    wire [1:0]        owned;
    wire [SLOT_W-1:0] next_slot[0:2];
    reg  [2:0]        held;

    function [1:0] wrap3;
        input [2:0] value;
        begin
            wrap3 = (value >= 3'd3) ? value - 3'd3 : value;
        end
    endfunction

    assign state[0]     = u_egress.slot_state_reg[0];
    assign state[1]     = u_egress.slot_state_reg[1];
    assign state[2]     = u_egress.slot_state_reg[2];
    assign head         = u_egress.head_reg;
    assign release_now  = u_egress.release_reg;
    assign release_at   = u_egress.release_slot_reg;
    assign copy_phase   = u_egress.copy_phase_reg;
    assign out_phase    = u_egress.out_phase_reg;
    assign next_slot[0] = head;
    assign next_slot[1] = (head == 2'd2) ? 2'd0 : head + 1'b1;
    assign next_slot[2] = (head == 2'd0) ? 2'd2 : head - 1'b1;

    always @(*) begin
        held = {2'b00, slot_owner[0] != OWN_NONE} + {2'b00, slot_owner[1] != OWN_NONE} + {2'b00, slot_owner[2] != OWN_NONE};
    end

    always @(posedge clk) begin
        if (rst_n) begin
            assert (slot_owner[3] == OWN_NONE);
            assert (admit_ptr <= 2'd2 && release_ptr <= 2'd2);
            assert (tag_wr == tag_rd + tag_count[1:0]);
            assert (held == 3'd3 ? admit_ptr == release_ptr : admit_ptr == wrap3({1'b0, release_ptr} + held));
            for (i = 0; i < 3; i = i + 1) begin
                assert ((slot_owner[wrap3({1'b0, release_ptr} + i[2:0])] != OWN_NONE) == (i < held));
            end
            assert (head == (release_now ? ((release_ptr == 2'd2) ? 2'd0 : release_ptr + 1'b1) : release_ptr));
            assert (!release_now || (release_at == release_ptr && slot_owner[release_at] == OWN_EGRESS && state[release_at] == SLOT_FREE));
            assert ({1'b0, tag_count} + release_now == {1'b0, held});
            for (i = 0; i < 3; i = i + 1) begin
                assert ((state[i] == SLOT_FREE) == (slot_owner[i] == OWN_NONE || (release_now && release_at == i)));
                assert ((state[i] == SLOT_WAIT) == (slot_owner[i] == OWN_INGRESS || slot_owner[i] == OWN_LOOP));
                assert (state[i] != SLOT_COPY || (copy_phase != COPY_IDLE && u_egress.copy_slot_reg == i)
                        || (u_egress.copy_pend_reg && u_egress.copy_pend_slot_reg == i));
                if (i < tag_count) begin
                    assert (tag_fifo[tag_rd + i] == slot_tag[next_slot[i]]);
                    assert (slot_owner[next_slot[i]] != OWN_NONE);
                end
            end
            assert (tag_count != 3'd3 || !release_now);
            assert (!u_egress.copy_pend_reg || u_egress.copy_pend_slot_reg <= 2'd2);
            assert (copy_phase == COPY_IDLE || u_egress.copy_slot_reg <= 2'd2);
            assert (copy_phase == COPY_IDLE || (state[u_egress.copy_slot_reg] == SLOT_COPY && ctx_owner[u_egress.copy_ctx_reg] == OWN_EGRESS));
            assert (!u_egress.copy_pend_reg || (state[u_egress.copy_pend_slot_reg] == SLOT_COPY && ctx_owner[u_egress.copy_pend_ctx_reg] == OWN_EGRESS));
            assert (!u_egress.copy_pend_reg || copy_phase == COPY_IDLE
                    || (u_egress.copy_pend_slot_reg != u_egress.copy_slot_reg && u_egress.copy_pend_ctx_reg != u_egress.copy_ctx_reg));
            assert (copy_phase <= 3'd4);
            assert (!u_egress.wr_en_reg || copy_phase != COPY_IDLE);
            assert (u_egress.arr_valid_reg == 2'b00 || copy_phase == COPY_ISSUE || copy_phase == COPY_DRAIN);
            assert (!(u_egress.arr_valid_reg[1] && u_egress.arr_last_reg[1]) || !u_egress.arr_valid_reg[0]);
            assert (copy_phase != COPY_DRAIN || (u_egress.arr_valid_reg[0] && u_egress.arr_last_reg[0])
                    || (u_egress.arr_valid_reg[1] && u_egress.arr_last_reg[1]));
            assert (copy_phase != COPY_ISSUE || !(u_egress.arr_valid_reg[0] && u_egress.arr_last_reg[0]));
            assert (copy_phase != COPY_ISSUE || !(u_egress.arr_valid_reg[1] && u_egress.arr_last_reg[1]));
            assert (!u_egress.ctx_rel_reg || ctx_owner[u_egress.ctx_rel_ctx_reg] == OWN_EGRESS);
            assert (ctx_owner[0] != OWN_EGRESS || (copy_phase != COPY_IDLE && u_egress.copy_ctx_reg == 1'b0)
                    || (u_egress.copy_pend_reg && u_egress.copy_pend_ctx_reg == 1'b0) || (u_egress.ctx_rel_reg && u_egress.ctx_rel_ctx_reg == 1'b0));
            assert (ctx_owner[1] != OWN_EGRESS || (copy_phase != COPY_IDLE && u_egress.copy_ctx_reg == 1'b1)
                    || (u_egress.copy_pend_reg && u_egress.copy_pend_ctx_reg == 1'b1) || (u_egress.ctx_rel_reg && u_egress.ctx_rel_ctx_reg == 1'b1));
            assert (out_phase == OUT_IDLE || state[head] == SLOT_READY);
            assert (!u_egress.bits_valid_reg || out_phase == OUT_BITS);
            assert (!u_egress.stat_valid_reg || out_phase == OUT_STAT);
            assert (!u_egress.rd_en_reg || out_phase == OUT_BITS);
            assert (u_egress.rd_pipe_reg == 2'b00 || out_phase == OUT_BITS);
            assert (!(u_egress.rd_en_reg || u_egress.rd_pipe_reg != 2'b00) || (!u_egress.loaded_reg && !u_egress.data_ok_reg));
            assert ({1'b0, u_egress.rd_en_reg} + u_egress.rd_pipe_reg[0] + u_egress.rd_pipe_reg[1] <= 2'd1);
            assert (!(u_egress.bits_valid_reg && u_egress.bits_last_reg) || u_egress.loaded_reg);
            assert (!(out_phase == OUT_BITS && !u_egress.loaded_reg && !u_egress.data_ok_reg) || u_egress.rd_en_reg || u_egress.rd_pipe_reg != 2'b00);
            assert (!u_egress.stat_valid_reg || u_egress.stat_data_reg[15:0] == slot_tag[head]);
            assert (!u_egress.commit_reg || out_phase != OUT_IDLE);
        end
    end
`endif

endmodule
