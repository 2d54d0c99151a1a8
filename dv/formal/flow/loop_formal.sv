// Loop proof harness

`include "srg_defs.vh"

module loop_formal (
    input wire                      clk,

    input wire                      env_fill,
    input wire [`SRG_SLOT_ID_W-1:0] env_fill_slot,
    input wire [2:0]                env_outer,
    input wire [1:0]                env_inner,
    input wire                      env_release,
    input wire                      env_release_ctx,
    input wire                      env_eq_done,
    input wire                      env_dec_done,
    input wire                      env_eq_idle,
    input wire                      env_dec_idle,
    input wire                      dec_stop,
    input wire                      env_dec_stop_prev,
    input wire [2:0]                env_dec_stop_iter,
    input wire [`SRG_UNSAT_W-1:0]   dec_unsat,
    input wire                      ctrl_abort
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

    // Frames in the loop and contexts held by egress
    reg  [3:0]              in_loop;
    reg  [1:0]              ctx_egress;
    reg  [2:0]              slot_outer[0:3];
    reg  [1:0]              slot_inner[0:3];
    reg  [3:0]              slot_bound;
    reg  [3:0]              slot_ctx;
    reg  [3:0]              slot_pass [0:3];
    reg  [3:0]              slot_at_dec;
    integer                 i;

    wire [SLOTS*`SRG_DESC_W-1:0] slot_desc_flat;

    genvar s;
    generate
        for (s = 0; s < SLOTS; s = s + 1) begin : g_desc
            assign slot_desc_flat[s*`SRG_DESC_W+:`SRG_DESC_W] = {26'd0, slot_inner[s], 1'b0, slot_outer[s], 32'd0};
        end
    endgenerate

    // Hand-offs from the other units
    wire                    in_fill_valid;
    wire                    eg_ctx_release_valid;

    assign in_fill_valid        = env_fill & (env_fill_slot != 2'd3) & ~in_loop[env_fill_slot] & ~ctrl_abort;
    assign eg_ctx_release_valid = env_release & ctx_egress[env_release_ctx] & ~ctrl_abort;

    // Units that finish or drop a pass, then fall idle
    wire                    eq_start;
    wire [SLOT_W-1:0]       eq_slot;
    wire                    eq_ctx;
    wire                    eq_first_pass;
    wire                    eq_abort;
    wire                    eq_done;
    reg                     eq_run;
    reg                     eq_busy;
    wire                    dec_start;
    wire [SLOT_W-1:0]       dec_slot;
    wire                    dec_ctx;
    wire                    dec_first_pass;
    wire                    dec_final_pass;
    wire [2:0]              dec_iters;
    wire                    dec_abort;
    wire                    dec_done;
    wire                    dec_stop_prev;
    wire [2:0]              dec_stop_iter;
    reg                     dec_run;
    reg                     dec_busy;

    assign eq_done       = eq_run & env_eq_done;
    assign dec_done      = dec_run & env_dec_done;
    assign dec_stop_prev = env_dec_stop_prev & ~dec_first_pass;
    assign dec_stop_iter = (env_dec_stop_iter == 3'd0 || env_dec_stop_iter > 3'd4) ? 3'd1 : env_dec_stop_iter;

    always @(posedge clk) begin
        if (!rst_n) begin
            eq_run   <= 1'b0;
            eq_busy  <= 1'b0;
            dec_run  <= 1'b0;
            dec_busy <= 1'b0;
        end else begin
            if (eq_abort || eq_done) begin
                eq_run <= 1'b0;
            end else if (eq_start) begin
                eq_run  <= 1'b1;
                eq_busy <= 1'b1;
            end
            if (!eq_run && !eq_start && env_eq_idle) begin
                eq_busy <= 1'b0;
            end
            if (dec_abort || dec_done) begin
                dec_run <= 1'b0;
            end else if (dec_start) begin
                dec_run  <= 1'b1;
                dec_busy <= 1'b1;
            end
            if (!dec_run && !dec_start && env_dec_idle) begin
                dec_busy <= 1'b0;
            end
        end
    end

    wire                    lp_done_valid;
    wire [SLOT_W-1:0]       lp_done_slot;
    wire                    lp_done_ctx;
    wire                    lp_done_converged;
    wire [3:0]              lp_done_outer;
    wire [2:0]              lp_done_inner;
    wire [`SRG_UNSAT_W-1:0] lp_done_unsat;

    srg_loop u_loop (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctrl_abort          (ctrl_abort),
        .slot_desc_flat      (slot_desc_flat),
        .in_fill_valid       (in_fill_valid),
        .in_fill_slot        (env_fill_slot),
        .eq_start            (eq_start),
        .eq_slot             (eq_slot),
        .eq_ctx              (eq_ctx),
        .eq_first_pass       (eq_first_pass),
        .eq_abort            (eq_abort),
        .eq_done             (eq_done),
        .eq_busy             (eq_busy | eq_run),
        .dec_start           (dec_start),
        .dec_slot            (dec_slot),
        .dec_ctx             (dec_ctx),
        .dec_first_pass      (dec_first_pass),
        .dec_final_pass      (dec_final_pass),
        .dec_iters           (dec_iters),
        .dec_abort           (dec_abort),
        .dec_done            (dec_done),
        .dec_busy            (dec_busy | dec_run),
        .dec_stop            (dec_stop),
        .dec_stop_prev       (dec_stop_prev),
        .dec_stop_iter       (dec_stop_iter),
        .dec_unsat           (dec_unsat),
        .lp_done_valid       (lp_done_valid),
        .lp_done_slot        (lp_done_slot),
        .lp_done_ctx         (lp_done_ctx),
        .lp_done_converged   (lp_done_converged),
        .lp_done_outer       (lp_done_outer),
        .lp_done_inner       (lp_done_inner),
        .lp_done_unsat       (lp_done_unsat),
        .eg_ctx_release_valid(eg_ctx_release_valid),
        .eg_ctx_release_ctx  (env_release_ctx)
    );

    // Follow the frames through their passes
    always @(posedge clk) begin
        if (!rst_n) begin
            in_loop     <= 4'd0;
            ctx_egress  <= 2'd0;
            slot_bound  <= 4'd0;
            slot_at_dec <= 4'd0;
        end else begin
            if (eg_ctx_release_valid) begin
                ctx_egress[env_release_ctx] <= 1'b0;
            end
            if (eq_start && !ctrl_abort) begin
                slot_bound[eq_slot]  <= 1'b1;
                slot_ctx[eq_slot]    <= eq_ctx;
                slot_pass[eq_slot]   <= slot_pass[eq_slot] + 1'b1;
                slot_at_dec[eq_slot] <= 1'b1;
            end
            if (dec_start && !ctrl_abort) begin
                slot_at_dec[dec_slot] <= 1'b0;
            end
            if (lp_done_valid && !ctrl_abort) begin
                in_loop[lp_done_slot]    <= 1'b0;
                slot_bound[lp_done_slot] <= 1'b0;
                ctx_egress[lp_done_ctx]  <= 1'b1;
            end
            if (in_fill_valid) begin
                in_loop[env_fill_slot]     <= 1'b1;
                slot_bound[env_fill_slot]  <= 1'b0;
                slot_pass[env_fill_slot]   <= 4'd0;
                slot_at_dec[env_fill_slot] <= 1'b0;
                slot_outer[env_fill_slot]  <= env_outer;
                slot_inner[env_fill_slot]  <= env_inner;
            end
            if (ctrl_abort) begin
                in_loop    <= 4'd0;
                ctx_egress <= 2'd0;
                slot_bound <= 4'd0;
            end
        end
    end

    // Passes and frame ends for frames the loop owns
    always @(posedge clk) begin
        if (rst_n) begin
            assert (!eq_start || ctrl_abort || (in_loop[eq_slot] && !ctx_egress[eq_ctx] && !slot_at_dec[eq_slot]));
            assert (!eq_start || ctrl_abort || !slot_bound[eq_slot] || slot_ctx[eq_slot] == eq_ctx);
            assert (!eq_start || ctrl_abort || eq_first_pass == (slot_pass[eq_slot] == 4'd0));
            assert (!eq_start || !eq_run);
            assert (!dec_start || ctrl_abort || (in_loop[dec_slot] && slot_bound[dec_slot] && slot_ctx[dec_slot] == dec_ctx && slot_at_dec[dec_slot]));
            assert (!dec_start || ctrl_abort || dec_final_pass == (slot_pass[dec_slot] == {1'b0, slot_outer[dec_slot]} + 1'b1));
            assert (!dec_start || ctrl_abort || dec_iters == {1'b0, slot_inner[dec_slot]});
            assert (!dec_start || !dec_run);
            assert (!dec_start || ctrl_abort || !(eq_run && eq_slot == dec_slot));
            assert (!lp_done_valid || ctrl_abort || (in_loop[lp_done_slot] && slot_bound[lp_done_slot] && slot_ctx[lp_done_slot] == lp_done_ctx));
            assert (!lp_done_valid || ctrl_abort || !ctx_egress[lp_done_ctx]);
            assert (!lp_done_valid || (lp_done_outer >= 4'd1 && lp_done_outer <= 4'd8 && lp_done_inner >= 3'd1 && lp_done_inner <= 3'd4));
            assert (!lp_done_valid || ctrl_abort || lp_done_outer <= slot_pass[lp_done_slot]);
        end
    end

    // Two frames bound at most, on different contexts
    always @(posedge clk) begin
        if (rst_n) begin
            for (i = 0; i < 3; i = i + 1) begin
                assert (!(slot_bound[i] && slot_bound[(i+1)%3] && slot_ctx[i] == slot_ctx[(i+1)%3]));
                assert (!(slot_bound[i] && ctx_egress[slot_ctx[i]]));
            end
        end
    end

`ifdef LOOP_INVARIANTS
    // Invariants that tie the shadow frames to the loop state, for induction
    localparam [2:0] CTX_FREE     = 3'd0;
    localparam [2:0] CTX_WAIT_EQ  = 3'd1;
    localparam [2:0] CTX_RUN_EQ   = 3'd2;
    localparam [2:0] CTX_WAIT_DEC = 3'd3;
    localparam [2:0] CTX_RUN_DEC  = 3'd4;
    localparam [2:0] CTX_DONE     = 3'd5;

    wire [2:0]        state  [0:1];
    wire [SLOT_W-1:0] cslot  [0:1];
    wire [2:0]        cpass  [0:1];
    wire [1:0]        qcount;
    wire [1:0]        qrd;
    wire [SLOT_W-1:0] qslot  [0:2];
    wire [1:0]        active;
    wire [3:0]        queued;
    wire [3:0]        held;
    wire              done_now;
    wire [SLOT_W-1:0] done_slot;
    wire              done_ctx;

    function [1:0] wrap3;
        input [2:0] value;
        begin
            wrap3 = (value >= 3'd3) ? value - 3'd3 : value;
        end
    endfunction

    assign state[0]  = u_loop.ctx_state_reg[0];
    assign state[1]  = u_loop.ctx_state_reg[1];
    assign cslot[0]  = u_loop.ctx_slot_reg[0];
    assign cslot[1]  = u_loop.ctx_slot_reg[1];
    assign cpass[0]  = u_loop.ctx_pass_reg[0];
    assign cpass[1]  = u_loop.ctx_pass_reg[1];
    assign qcount    = u_loop.queue_count_reg;
    assign qrd       = u_loop.queue_rd_reg;
    assign qslot[0]  = u_loop.queue_slot_reg[0];
    assign qslot[1]  = u_loop.queue_slot_reg[1];
    assign qslot[2]  = u_loop.queue_slot_reg[2];
    assign done_now  = u_loop.done_valid_reg;
    assign done_slot = u_loop.done_slot_reg;
    assign done_ctx  = u_loop.done_ctx_reg;
    assign active[0] = (state[0] >= CTX_WAIT_EQ) && (state[0] <= CTX_RUN_DEC);
    assign active[1] = (state[1] >= CTX_WAIT_EQ) && (state[1] <= CTX_RUN_DEC);

    genvar q;
    generate
        for (q = 0; q < 4; q = q + 1) begin : g_slot_state
            wire [2:0] pos0;
            wire [2:0] pos1;
            wire [2:0] pos2;

            assign pos0      = {1'b0, qrd};
            assign pos1      = {1'b0, qrd} + 3'd1;
            assign pos2      = {1'b0, qrd} + 3'd2;
            assign queued[q] = (qcount > 2'd0 && qslot[wrap3(pos0)] == q) || (qcount > 2'd1 && qslot[wrap3(pos1)] == q)
                               || (qcount > 2'd2 && qslot[wrap3(pos2)] == q);
            assign held[q]   = (active[0] && cslot[0] == q) || (active[1] && cslot[1] == q) || (done_now && done_slot == q);
        end
    endgenerate

    always @(posedge clk) begin
        if (rst_n) begin
            assert (qcount <= 2'd3 && qrd <= 2'd2 && u_loop.queue_wr_reg == wrap3({1'b0, qrd} + qcount));
            assert (!in_loop[3] && !slot_bound[3]);
            for (i = 0; i < 3; i = i + 1) begin
                assert (in_loop[i] == (queued[i] || held[i]));
                assert (!(queued[i] && held[i]));
            end
            assert (!(qcount > 2'd1 && qslot[wrap3({1'b0, qrd})] == qslot[wrap3({1'b0, qrd} + 3'd1)]));
            assert (!(qcount > 2'd2 && qslot[wrap3({1'b0, qrd})] == qslot[wrap3({1'b0, qrd} + 3'd2)]));
            assert (!(qcount > 2'd2 && qslot[wrap3({1'b0, qrd} + 3'd1)] == qslot[wrap3({1'b0, qrd} + 3'd2)]));
            assert (!(qcount > 2'd0 && qslot[wrap3({1'b0, qrd})] == 2'd3));
            assert (!(qcount > 2'd1 && qslot[wrap3({1'b0, qrd} + 3'd1)] == 2'd3));
            assert (!(qcount > 2'd2 && qslot[wrap3({1'b0, qrd} + 3'd2)] == 2'd3));
            assert (state[0] <= CTX_DONE && state[1] <= CTX_DONE);
            assert (!(active[0] && active[1] && cslot[0] == cslot[1]));
            assert (!done_now || (state[done_ctx] == CTX_DONE && cslot[done_ctx] == done_slot && done_slot != 2'd3));
            assert (!(done_now && active[!done_ctx] && cslot[!done_ctx] == done_slot));
            assert (ctx_egress[0] == (state[0] == CTX_DONE && !(done_now && done_ctx == 1'b0)));
            assert (ctx_egress[1] == (state[1] == CTX_DONE && !(done_now && done_ctx == 1'b1)));
            assert (!done_now || (u_loop.done_outer_reg >= 4'd1 && u_loop.done_outer_reg <= 4'd8 && u_loop.done_inner_reg >= 3'd1 && u_loop.done_inner_reg <= 3'd4));
            assert (!done_now || u_loop.done_outer_reg <= slot_pass[done_slot]);
            assert (!done_now || slot_bound[done_slot] && slot_ctx[done_slot] == done_ctx);

            // Runs of the units
            assert (u_loop.eq_run_reg == (state[0] == CTX_RUN_EQ || state[1] == CTX_RUN_EQ));
            assert (u_loop.dec_run_reg == (state[0] == CTX_RUN_DEC || state[1] == CTX_RUN_DEC));
            assert (!(state[0] == CTX_RUN_EQ && state[1] == CTX_RUN_EQ));
            assert (!(state[0] == CTX_RUN_DEC && state[1] == CTX_RUN_DEC));
            assert (!u_loop.eq_run_reg || (state[u_loop.eq_ctx_reg] == CTX_RUN_EQ && cslot[u_loop.eq_ctx_reg] == u_loop.eq_slot_reg));
            assert (!u_loop.dec_run_reg || (state[u_loop.dec_ctx_reg] == CTX_RUN_DEC && cslot[u_loop.dec_ctx_reg] == u_loop.dec_slot_reg));
            assert (!u_loop.eq_start_reg || u_loop.eq_run_reg);
            assert (!u_loop.dec_start_reg || u_loop.dec_run_reg);
            assert (!u_loop.eq_run_reg || u_loop.eq_start_reg || eq_run);
            assert (!u_loop.dec_run_reg || u_loop.dec_start_reg || dec_run);
            assert (!u_loop.eq_start_reg || !eq_run);
            assert (!u_loop.dec_start_reg || !dec_run);
            assert (!eq_run || u_loop.eq_run_reg || u_loop.eq_abort_reg);
            assert (!dec_run || u_loop.dec_run_reg || u_loop.dec_abort_reg);
            assert (!u_loop.eq_abort_reg || !u_loop.eq_run_reg);
            assert (!u_loop.dec_abort_reg || !u_loop.dec_run_reg);
            assert (!u_loop.dec_run_reg || u_loop.dec_first_reg == (cpass[u_loop.dec_ctx_reg] == 3'd0));
            assert (!u_loop.eq_run_reg || u_loop.eq_first_reg == (cpass[u_loop.eq_ctx_reg] == 3'd0));

            // Shadow passes of each active context
            for (i = 0; i < 2; i = i + 1) begin
                if (active[i]) begin
                    assert (cslot[i] != 2'd3 && in_loop[cslot[i]]);
                    assert (cpass[i] <= slot_outer[cslot[i]]);
                    assert (!slot_bound[cslot[i]] || slot_ctx[cslot[i]] == i);
                    assert (slot_bound[cslot[i]] == (cpass[i] != 3'd0 || state[i] != CTX_WAIT_EQ) && !(state[i] == CTX_RUN_EQ && cpass[i] == 3'd0 && u_loop.eq_start_reg)
                            || (slot_bound[cslot[i]] == (cpass[i] != 3'd0) && state[i] == CTX_RUN_EQ && u_loop.eq_start_reg));
                    if (state[i] == CTX_WAIT_EQ) begin
                        assert (slot_pass[cslot[i]] == {1'b0, cpass[i]} && !slot_at_dec[cslot[i]]);
                    end
                    if (state[i] == CTX_RUN_EQ) begin
                        assert (slot_pass[cslot[i]] == {1'b0, cpass[i]} + ((u_loop.eq_start_reg && u_loop.eq_ctx_reg == i) ? 4'd0 : 4'd1));
                        assert (slot_at_dec[cslot[i]] == !(u_loop.eq_start_reg && u_loop.eq_ctx_reg == i));
                    end
                    if (state[i] == CTX_WAIT_DEC) begin
                        assert (slot_pass[cslot[i]] == {1'b0, cpass[i]} + 4'd1 && slot_at_dec[cslot[i]]);
                    end
                    if (state[i] == CTX_RUN_DEC) begin
                        assert (slot_pass[cslot[i]] == {1'b0, cpass[i]} + 4'd1);
                        assert (slot_at_dec[cslot[i]] == (u_loop.dec_start_reg && u_loop.dec_ctx_reg == i));
                    end
                end
            end
            for (i = 0; i < 3; i = i + 1) begin
                assert (!slot_bound[i] || (active[slot_ctx[i]] && cslot[slot_ctx[i]] == i)
                        || (done_now && done_slot == i && done_ctx == slot_ctx[i]));
                if (queued[i]) begin
                    assert (!slot_bound[i] && slot_pass[i] == 4'd0 && !slot_at_dec[i]);
                end
            end
        end
    end
`endif

endmodule
