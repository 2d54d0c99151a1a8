// LDPC decoder checker

`include "srg_defs.vh"
`include "srg_chk.svh"

module srg_ldpc_chk #(
    parameter WORD_W = `SRG_DM_ADDR_W,
    parameter QPTR_W = 6
) (
    input wire              clk,
    input wire              rst_n,
    input wire              dec_start,
    input wire              dec_abort,
    input wire              dec_done,
    input wire              dec_busy,
    input wire              is_valid,
    input wire [WORD_W-1:0] is_addr,
    input wire              is_writes,
    input wire [QPTR_W-1:0] is_qptr,
    input wire              rt_valid,
    input wire [WORD_W-1:0] rt_addr,
    input wire              wr_valid,
    input wire [QPTR_W-1:0] wr_qptr,
    input wire              wr_post_en,
    input wire              wr_start,
    input wire              wr_busy,
    input wire              grp_expected,
    input wire              grp_valid
);

    localparam QBUF = 1 << QPTR_W;

    // Shadow of the Q-buffer slots in use, kept apart from the scheduler
    logic [QBUF-1:0] qbuf_full;

    always @(posedge clk) begin
        if (!rst_n || dec_start || dec_abort) begin
            qbuf_full <= '0;
        end else begin
            if (wr_valid) begin
                qbuf_full[wr_qptr] <= 1'b0;
            end
            if (is_valid && is_writes) begin
                qbuf_full[is_qptr] <= 1'b1;
            end
        end
    end

    // Check the Q buffer is never overwritten before its write phase, nor read empty
    a_qbuf_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n) (is_valid && is_writes) |-> !qbuf_full[is_qptr])
    else `SRG_CHK_FAIL("assertion failed")

    a_qbuf_read_full :
    assert property (@(posedge clk) disable iff (!rst_n) (wr_valid && wr_post_en) |-> qbuf_full[wr_qptr])
    else `SRG_CHK_FAIL("assertion failed")

    // Check write phases never overlap
    a_write_phase_serial :
    assert property (@(posedge clk) disable iff (!rst_n) wr_start |-> !wr_busy)
    else `SRG_CHK_FAIL("assertion failed")

    // Check the datapath closes each group when the scheduler expects it
    a_group_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) grp_expected == grp_valid)
    else `SRG_CHK_FAIL("assertion failed")

    // Check the pass handshake
    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) dec_start |-> !dec_busy)
    else `SRG_CHK_FAIL("assertion failed")

    a_start_busy :
    assert property (@(posedge clk) disable iff (!rst_n) (dec_start && !dec_abort) |=> dec_busy)
    else `SRG_CHK_FAIL("assertion failed")

    a_done_busy :
    assert property (@(posedge clk) disable iff (!rst_n) dec_done |-> dec_busy)
    else `SRG_CHK_FAIL("assertion failed")

    a_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) dec_done |=> (!dec_done && !dec_busy))
    else `SRG_CHK_FAIL("assertion failed")

    a_abort_idle :
    assert property (@(posedge clk) disable iff (!rst_n) dec_abort |=> (!dec_busy && !dec_done))
    else `SRG_CHK_FAIL("assertion failed")

    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {dec_done, dec_busy, is_valid, wr_valid, rt_valid}
    ))
    else `SRG_CHK_FAIL("assertion failed")

endmodule

// Posterior hazard checker, bound into the scheduler
module srg_ldpc_post_chk #(
    parameter WORD_W = `SRG_DM_ADDR_W
) (
    input wire              clk,
    input wire              rst_n,
    input wire              dec_abort,
    input wire              run_end,
    input wire              is_valid,
    input wire [WORD_W-1:0] is_addr,
    input wire              is_writes,
    input wire              cp_valid,
    input wire [WORD_W-1:0] cp_addr,
    input wire              ld_valid,
    input wire [WORD_W-1:0] ld_addr,
    input wire              ld_land,
    input wire              rt_valid,
    input wire [WORD_W-1:0] rt_addr
);

    localparam WORDS = 1 << WORD_W;

    // Posterior words with a write owed, kept apart from the scoreboard
    //
    // A load beat or a read of a sweep that writes back owes a write, and the
    // write pays it. A load write lands with the scheduler's load tail, two
    // beats later. Writes still owed when the pass has drained belong to
    // groups cut short by a stop and are never made, so they are dropped
    // there, and an abort drops them all.
    logic [WORDS-1:0]  owed;
    logic [WORD_W-1:0] ld_addr_d1;
    logic [WORD_W-1:0] ld_addr_d2;

    always @(posedge clk) begin
        ld_addr_d1 <= ld_addr;
        ld_addr_d2 <= ld_addr_d1;
    end

    always @(posedge clk) begin
        if (!rst_n || dec_abort || run_end) begin
            owed <= '0;
        end else begin
            if (rt_valid) begin
                owed[rt_addr] <= 1'b0;
            end
            if (ld_land) begin
                owed[ld_addr_d2] <= 1'b0;
            end
            if (is_valid && is_writes) begin
                owed[is_addr] <= 1'b1;
            end
            if (ld_valid) begin
                owed[ld_addr] <= 1'b1;
            end
        end
    end

    // Check no posterior word is read while a write to it is owed
    a_no_read_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(is_valid && owed[is_addr]) && !(cp_valid && owed[cp_addr]))
    else `SRG_CHK_FAIL("assertion failed")

    // Check every write-back pays an owed write
    a_write_owed :
    assert property (@(posedge clk) disable iff (!rst_n) rt_valid |-> owed[rt_addr])
    else `SRG_CHK_FAIL("assertion failed")

endmodule

bind srg_ldpc_sched srg_ldpc_post_chk #(
    .WORD_W(WORD_W)
) u_post_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .dec_abort(dec_abort),
    .run_end  (state_reg == ST_RUN && state_next != ST_RUN),
    .is_valid (is_valid),
    .is_addr  (is_addr),
    .is_writes(is_rebuild | is_iter),
    .cp_valid (cp_valid),
    .cp_addr  (cp_addr),
    .ld_valid (ld_valid),
    .ld_addr  (ld_addr),
    .ld_land  (ld_tail_reg[LD_TAIL-1]),
    .rt_valid (rt_valid),
    .rt_addr  (rt_addr)
);

// Decoder datapath write checker
module srg_ldpc_dp_chk (
    input wire clk,
    input wire rst_n,
    input wire wr_valid,
    input wire wr_post_en,
    input wire wr_ext_en,
    input wire ld_valid,
    input wire cp_valid,
    input wire post_wr_en,
    input wire dm_wr_en
);

    // Check every posterior write comes from a write-phase beat or a load beat
    a_post_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        post_wr_en |-> $past(wr_valid && wr_post_en, 3) || $past(ld_valid, 2))
    else `SRG_CHK_FAIL("assertion failed")

    // Check every decision write comes from an extrinsic write beat or a copy beat
    a_decision_write_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        dm_wr_en |-> $past(wr_valid && wr_ext_en, 4) || $past(cp_valid))
    else `SRG_CHK_FAIL("assertion failed")

endmodule

bind srg_ldpc_dp srg_ldpc_dp_chk u_dp_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_valid  (wr_valid),
    .wr_post_en(wr_post_en),
    .wr_ext_en (wr_ext_en),
    .ld_valid  (ld_valid),
    .cp_valid  (cp_valid),
    .post_wr_en(post_wr_en),
    .dm_wr_en  (dm_wr_en)
);
