// Pass loop control

`include "srg_defs.vh"

module srg_loop (
    input wire clk,
    input wire rst_n,

    input wire                              ctrl_abort,
    input wire [`SRG_SLOTS*`SRG_DESC_W-1:0] slot_desc_flat,

    input wire                      in_fill_valid,
    input wire [`SRG_SLOT_ID_W-1:0] in_fill_slot,

    output wire                      eq_start,
    output wire [`SRG_SLOT_ID_W-1:0] eq_slot,
    output wire                      eq_ctx,
    output wire                      eq_first_pass,
    output wire                      eq_abort,
    input  wire                      eq_done,
    input  wire                      eq_busy,

    output wire                      dec_start,
    output wire [`SRG_SLOT_ID_W-1:0] dec_slot,
    output wire                      dec_ctx,
    output wire                      dec_first_pass,
    output wire                      dec_final_pass,
    output wire [               2:0] dec_iters,
    output wire                      dec_abort,
    input  wire                      dec_done,
    input  wire                      dec_busy,
    input  wire                      dec_stop,
    input  wire                      dec_stop_prev,
    input  wire [               2:0] dec_stop_iter,
    input  wire [  `SRG_UNSAT_W-1:0] dec_unsat,

    output wire                      lp_done_valid,
    output wire [`SRG_SLOT_ID_W-1:0] lp_done_slot,
    output wire                      lp_done_ctx,
    output wire                      lp_done_converged,
    output wire [               3:0] lp_done_outer,
    output wire [               2:0] lp_done_inner,
    output wire [  `SRG_UNSAT_W-1:0] lp_done_unsat,

    input wire eg_ctx_release_valid,
    input wire eg_ctx_release_ctx
);

    localparam SLOT_W = `SRG_SLOT_ID_W;
    localparam CTXS = `SRG_CTXS;
    localparam QUEUE_DEPTH = 3;
    localparam QPTR_W = 2;
    localparam QCOUNT_W = 2;
    localparam PASS_W = 3;

    `include "srg_slot_entry.vh"

    // Context states
    localparam [2:0] CTX_FREE = 3'd0;
    localparam [2:0] CTX_WAIT_EQ = 3'd1;
    localparam [2:0] CTX_RUN_EQ = 3'd2;
    localparam [2:0] CTX_WAIT_DEC = 3'd3;
    localparam [2:0] CTX_RUN_DEC = 3'd4;
    localparam [2:0] CTX_DONE = 3'd5;

    integer                    i;

    // Frames waiting for a context
    reg     [      SLOT_W-1:0] queue_slot_reg   [0:QUEUE_DEPTH-1];
    reg     [      SLOT_W-1:0] queue_slot_next  [0:QUEUE_DEPTH-1];
    reg     [      QPTR_W-1:0] queue_rd_reg;
    reg     [      QPTR_W-1:0] queue_rd_next;
    reg     [      QPTR_W-1:0] queue_wr_reg;
    reg     [      QPTR_W-1:0] queue_wr_next;
    reg     [    QCOUNT_W-1:0] queue_count_reg;
    reg     [    QCOUNT_W-1:0] queue_count_next;

    // Contexts
    reg     [             2:0] ctx_state_reg    [       0:CTXS-1];
    reg     [             2:0] ctx_state_next   [       0:CTXS-1];
    reg     [      SLOT_W-1:0] ctx_slot_reg     [       0:CTXS-1];
    reg     [      SLOT_W-1:0] ctx_slot_next    [       0:CTXS-1];
    reg     [      PASS_W-1:0] ctx_pass_reg     [       0:CTXS-1];
    reg     [      PASS_W-1:0] ctx_pass_next    [       0:CTXS-1];
    reg                        old_ctx_reg;
    reg                        old_ctx_next;

    // Equalizer pass
    reg                        eq_start_reg;
    reg                        eq_start_next;
    reg                        eq_run_reg;
    reg                        eq_run_next;
    reg                        eq_abort_reg;
    reg                        eq_abort_next;
    reg     [      SLOT_W-1:0] eq_slot_reg;
    reg     [      SLOT_W-1:0] eq_slot_next;
    reg                        eq_ctx_reg;
    reg                        eq_ctx_next;
    reg                        eq_first_reg;
    reg                        eq_first_next;

    // Decoder pass
    reg                        dec_start_reg;
    reg                        dec_start_next;
    reg                        dec_run_reg;
    reg                        dec_run_next;
    reg                        dec_abort_reg;
    reg                        dec_abort_next;
    reg     [      SLOT_W-1:0] dec_slot_reg;
    reg     [      SLOT_W-1:0] dec_slot_next;
    reg                        dec_ctx_reg;
    reg                        dec_ctx_next;
    reg                        dec_first_reg;
    reg                        dec_first_next;
    reg                        dec_final_reg;
    reg                        dec_final_next;
    reg     [             2:0] dec_iters_reg;
    reg     [             2:0] dec_iters_next;

    // Frame end
    reg                        done_valid_reg;
    reg                        done_valid_next;
    reg     [      SLOT_W-1:0] done_slot_reg;
    reg     [      SLOT_W-1:0] done_slot_next;
    reg                        done_ctx_reg;
    reg                        done_ctx_next;
    reg                        done_conv_reg;
    reg                        done_conv_next;
    reg     [             3:0] done_outer_reg;
    reg     [             3:0] done_outer_next;
    reg     [             2:0] done_inner_reg;
    reg     [             2:0] done_inner_next;
    reg     [`SRG_UNSAT_W-1:0] done_unsat_reg;
    reg     [`SRG_UNSAT_W-1:0] done_unsat_next;

    // Frame limits of each context
    wire    [      PASS_W-1:0] ctx_outer        [       0:CTXS-1];
    wire    [             1:0] ctx_inner        [       0:CTXS-1];

    genvar c;
    generate
        for (c = 0; c < CTXS; c = c + 1) begin : g_limits
            wire [SLOT_W-1:0] slot;
            wire [`SRG_DESC_W-1:0] desc;

            assign slot = ctx_slot_reg[c];
            assign desc = slot_desc_flat[slot_entry(slot)*`SRG_DESC_W+:`SRG_DESC_W];
            assign ctx_outer[c] = desc[`SRG_DESC_OUTER];
            assign ctx_inner[c] = desc[`SRG_DESC_INNER];
        end
    endgenerate

    // Oldest waiting frame
    wire [SLOT_W-1:0] queue_head;

    assign queue_head = queue_slot_reg[slot_entry(queue_rd_reg)];

    // Pick the context for each unit, the older frame first
    wire            free_any;
    wire            free_ctx;
    wire [CTXS-1:0] want_eq;
    wire [CTXS-1:0] want_dec;
    wire            eq_pick;
    wire            dec_pick;
    wire            eq_ready;
    wire            dec_ready;
    wire            bind_go;
    wire            eq_go;
    wire            dec_go;

    assign free_any  = (ctx_state_reg[0] == CTX_FREE) | (ctx_state_reg[1] == CTX_FREE);
    assign free_ctx  = (ctx_state_reg[0] != CTX_FREE);
    assign want_eq   = {ctx_state_reg[1] == CTX_WAIT_EQ, ctx_state_reg[0] == CTX_WAIT_EQ};
    assign want_dec  = {ctx_state_reg[1] == CTX_WAIT_DEC, ctx_state_reg[0] == CTX_WAIT_DEC};
    assign eq_pick   = (&want_eq) ? old_ctx_reg : want_eq[1];
    assign dec_pick  = (&want_dec) ? old_ctx_reg : want_dec[1];
    assign eq_ready  = ~eq_run_reg & ~eq_busy & ~eq_abort_reg;
    assign dec_ready = ~dec_run_reg & ~dec_busy & ~dec_abort_reg;
    assign bind_go   = free_any & (queue_count_reg != 0) & ~ctrl_abort;
    assign eq_go     = (|want_eq) & eq_ready & ~ctrl_abort;
    assign dec_go    = (|want_dec) & dec_ready & ~ctrl_abort;

    // Decoder result
    wire              dec_ctx_final;
    wire [PASS_W-1:0] dec_pass;

    assign dec_pass      = ctx_pass_reg[dec_ctx_reg];
    assign dec_ctx_final = (dec_pass == ctx_outer[dec_ctx_reg]);

    always @(*) begin
        queue_rd_next    = queue_rd_reg;
        queue_wr_next    = queue_wr_reg;
        queue_count_next = queue_count_reg;
        old_ctx_next     = old_ctx_reg;
        eq_start_next    = 1'b0;
        eq_run_next      = eq_run_reg;
        eq_abort_next    = 1'b0;
        eq_slot_next     = eq_slot_reg;
        eq_ctx_next      = eq_ctx_reg;
        eq_first_next    = eq_first_reg;
        dec_start_next   = 1'b0;
        dec_run_next     = dec_run_reg;
        dec_abort_next   = 1'b0;
        dec_slot_next    = dec_slot_reg;
        dec_ctx_next     = dec_ctx_reg;
        dec_first_next   = dec_first_reg;
        dec_final_next   = dec_final_reg;
        dec_iters_next   = dec_iters_reg;
        done_valid_next  = 1'b0;
        done_slot_next   = done_slot_reg;
        done_ctx_next    = done_ctx_reg;
        done_conv_next   = done_conv_reg;
        done_outer_next  = done_outer_reg;
        done_inner_next  = done_inner_reg;
        done_unsat_next  = done_unsat_reg;
        for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
            queue_slot_next[i] = queue_slot_reg[i];
        end
        for (i = 0; i < CTXS; i = i + 1) begin
            ctx_state_next[i] = ctx_state_reg[i];
            ctx_slot_next[i]  = ctx_slot_reg[i];
            ctx_pass_next[i]  = ctx_pass_reg[i];
        end

        // Queue a filled frame
        if (in_fill_valid) begin
            queue_slot_next[queue_wr_reg] = in_fill_slot;
            queue_wr_next = (queue_wr_reg == QUEUE_DEPTH - 1) ? {QPTR_W{1'b0}} : queue_wr_reg + 1'b1;
            queue_count_next = queue_count_reg + 1'b1;
        end

        // Free a context whose decisions are copied
        if (eg_ctx_release_valid) begin
            ctx_state_next[eg_ctx_release_ctx] = CTX_FREE;
        end

        // Bind the oldest waiting frame to a free context
        if (bind_go) begin
            ctx_state_next[free_ctx] = CTX_WAIT_EQ;
            ctx_slot_next[free_ctx] = queue_head;
            ctx_pass_next[free_ctx] = {PASS_W{1'b0}};
            queue_rd_next = (queue_rd_reg == QUEUE_DEPTH - 1) ? {QPTR_W{1'b0}} : queue_rd_reg + 1'b1;
            queue_count_next = queue_count_next - 1'b1;
            if ((ctx_state_reg[~free_ctx] == CTX_FREE) | (ctx_state_reg[~free_ctx] == CTX_DONE)) begin
                old_ctx_next = free_ctx;
            end else begin
                old_ctx_next = ~free_ctx;
            end
        end

        // End an equalizer pass
        if (eq_done & eq_run_reg) begin
            eq_run_next                = 1'b0;
            ctx_state_next[eq_ctx_reg] = CTX_WAIT_DEC;
        end

        // Start an equalizer pass
        if (eq_go) begin
            eq_start_next           = 1'b1;
            eq_run_next             = 1'b1;
            eq_slot_next            = ctx_slot_reg[eq_pick];
            eq_ctx_next             = eq_pick;
            eq_first_next           = (ctx_pass_reg[eq_pick] == 0);
            ctx_state_next[eq_pick] = CTX_RUN_EQ;
        end

        // End a decoder pass
        if (dec_done & dec_run_reg) begin
            dec_run_next   = 1'b0;
            done_slot_next = dec_slot_reg;
            done_ctx_next  = dec_ctx_reg;
            if (dec_stop) begin
                done_valid_next = 1'b1;
                done_conv_next = 1'b1;
                done_outer_next = dec_stop_prev ? {1'b0, dec_pass} : {1'b0, dec_pass} + 1'b1;
                done_inner_next = dec_stop_iter;
                done_unsat_next = {`SRG_UNSAT_W{1'b0}};
                ctx_state_next[dec_ctx_reg] = CTX_DONE;
            end else if (dec_ctx_final) begin
                done_valid_next             = 1'b1;
                done_conv_next              = 1'b0;
                done_outer_next             = {1'b0, dec_pass} + 1'b1;
                done_inner_next             = {1'b0, ctx_inner[dec_ctx_reg]} + 1'b1;
                done_unsat_next             = dec_unsat;
                ctx_state_next[dec_ctx_reg] = CTX_DONE;
            end else begin
                ctx_pass_next[dec_ctx_reg]  = dec_pass + 1'b1;
                ctx_state_next[dec_ctx_reg] = CTX_WAIT_EQ;
            end
        end

        // Start a decoder pass
        if (dec_go) begin
            dec_start_next           = 1'b1;
            dec_run_next             = 1'b1;
            dec_slot_next            = ctx_slot_reg[dec_pick];
            dec_ctx_next             = dec_pick;
            dec_first_next           = (ctx_pass_reg[dec_pick] == 0);
            dec_final_next           = (ctx_pass_reg[dec_pick] == ctx_outer[dec_pick]);
            dec_iters_next           = {1'b0, ctx_inner[dec_pick]};
            ctx_state_next[dec_pick] = CTX_RUN_DEC;
        end

        // Drop every frame and take both contexts back
        //
        // A pass that ends in this cycle needs no abort. The units are not
        // started again until their busy outputs fall.
        if (ctrl_abort) begin
            queue_count_next = {QCOUNT_W{1'b0}};
            queue_rd_next    = queue_wr_next;
            eq_run_next      = 1'b0;
            dec_run_next     = 1'b0;
            eq_abort_next    = eq_run_reg & ~eq_done;
            dec_abort_next   = dec_run_reg & ~dec_done;
            done_valid_next  = 1'b0;
            for (i = 0; i < CTXS; i = i + 1) begin
                ctx_state_next[i] = CTX_FREE;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            queue_rd_reg    <= {QPTR_W{1'b0}};
            queue_wr_reg    <= {QPTR_W{1'b0}};
            queue_count_reg <= {QCOUNT_W{1'b0}};
            old_ctx_reg     <= 1'b0;
            eq_start_reg    <= 1'b0;
            eq_run_reg      <= 1'b0;
            eq_abort_reg    <= 1'b0;
            dec_start_reg   <= 1'b0;
            dec_run_reg     <= 1'b0;
            dec_abort_reg   <= 1'b0;
            done_valid_reg  <= 1'b0;
            // Reset the slot because the mode register of srg_eq loads from
            // it in every idle cycle, before the first start too
            eq_slot_reg     <= {SLOT_W{1'b0}};
            for (i = 0; i < CTXS; i = i + 1) begin
                ctx_state_reg[i] <= CTX_FREE;
            end
        end else begin
            queue_rd_reg    <= queue_rd_next;
            queue_wr_reg    <= queue_wr_next;
            queue_count_reg <= queue_count_next;
            old_ctx_reg     <= old_ctx_next;
            eq_start_reg    <= eq_start_next;
            eq_run_reg      <= eq_run_next;
            eq_abort_reg    <= eq_abort_next;
            dec_start_reg   <= dec_start_next;
            dec_run_reg     <= dec_run_next;
            dec_abort_reg   <= dec_abort_next;
            done_valid_reg  <= done_valid_next;
            eq_slot_reg     <= eq_slot_next;
            for (i = 0; i < CTXS; i = i + 1) begin
                ctx_state_reg[i] <= ctx_state_next[i];
            end
        end
    end

    // Frame and pass fields need no reset
    always @(posedge clk) begin
        for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
            queue_slot_reg[i] <= queue_slot_next[i];
        end
        for (i = 0; i < CTXS; i = i + 1) begin
            ctx_slot_reg[i] <= ctx_slot_next[i];
            ctx_pass_reg[i] <= ctx_pass_next[i];
        end
        eq_ctx_reg     <= eq_ctx_next;
        eq_first_reg   <= eq_first_next;
        dec_slot_reg   <= dec_slot_next;
        dec_ctx_reg    <= dec_ctx_next;
        dec_first_reg  <= dec_first_next;
        dec_final_reg  <= dec_final_next;
        dec_iters_reg  <= dec_iters_next;
        done_slot_reg  <= done_slot_next;
        done_ctx_reg   <= done_ctx_next;
        done_conv_reg  <= done_conv_next;
        done_outer_reg <= done_outer_next;
        done_inner_reg <= done_inner_next;
        done_unsat_reg <= done_unsat_next;
    end

    assign eq_start          = eq_start_reg;
    assign eq_slot           = eq_slot_reg;
    assign eq_ctx            = eq_ctx_reg;
    assign eq_first_pass     = eq_first_reg;
    assign eq_abort          = eq_abort_reg;

    assign dec_start         = dec_start_reg;
    assign dec_slot          = dec_slot_reg;
    assign dec_ctx           = dec_ctx_reg;
    assign dec_first_pass    = dec_first_reg;
    assign dec_final_pass    = dec_final_reg;
    assign dec_iters         = dec_iters_reg;
    assign dec_abort         = dec_abort_reg;

    // The end pulse of the cycle before an abort still goes out, and egress
    // lets the abort win.
    assign lp_done_valid     = done_valid_reg;
    assign lp_done_slot      = done_slot_reg;
    assign lp_done_ctx       = done_ctx_reg;
    assign lp_done_converged = done_conv_reg;
    assign lp_done_outer     = done_outer_reg;
    assign lp_done_inner     = done_inner_reg;
    assign lp_done_unsat     = done_unsat_reg;

endmodule
