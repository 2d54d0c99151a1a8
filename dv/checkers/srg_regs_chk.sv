// Register block checker

`include "srg_defs.vh"
`include "srg_chk.svh"

module srg_regs_chk #(
    parameter int CNT_W = 32
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       psel,
    input wire                       penable,
    input wire                       pwrite,
    input wire [`SRG_APB_ADDR_W-1:0] paddr,
    input wire [               31:0] pwdata,
    input wire                       pready,
    input wire                       pslverr,
    input wire                       irq,
    input wire                       ctrl_enable,
    input wire                       ctrl_abort,
    input wire [                3:0] code_valid,
    input wire [                3:0] isi_valid,
    input wire [4*`SRG_EXTRA_W-1:0] isi_extra,
    input wire [     `SRG_IRQ_W-1:0] irq_status,
    input wire [     `SRG_IRQ_W-1:0] irq_enable,
    input wire [     `SRG_IRQ_W-1:0] irq_set,
    input wire                       irq_clear_write,
    input wire [        6*CNT_W-1:0] counters,
    input wire [                5:0] counter_clears,
    input wire                       prof_rd_en,
    input wire [                1:0] prof_rd_sel,
    input wire                       walk_rd_en,
    input wire                       walk_busy,
    input wire [                1:0] walk_sel,
    input wire                       apb_ent_access,
    input wire                       pv_finish,
    input wire                       ram_copy,
    input wire                       ram_walk,
    input wire                       ram_apb,
    input wire [               31:0] prdata,
    input wire [4*`SRG_EST_CTRL_W-1:0] isi_est,
    input wire [ `SRG_PILOT_SEQ_W-1:0] pilot_seq,
    input wire                         est_valid,
    input wire [   `SRG_TAPS*16-1:0] est_taps,
    input wire [   `SRG_EXTRA_W-1:0] est_extra,
    input wire                       est_sat,
    input wire [               15:0] est_tag,
    input wire [   `SRG_TAPS*16-1:0] est_taps_reg,
    input wire [   `SRG_EXTRA_W-1:0] est_extra_reg,
    input wire                       est_sat_reg,
    input wire [               15:0] est_tag_reg,
    input wire [          CNT_W-1:0] est_count_reg
);

    localparam int WALK_CYCLES_MAX = `SRG_NENT_MAX + 2;
    localparam int EstW = `SRG_TAPS * 16 + `SRG_EXTRA_W + 1 + 16;

    // Writes that complete without error
    logic                       write_done;
    logic [`SRG_APB_ADDR_W-1:0] write_word;

    assign write_done = rst_n && psel && penable && pwrite && pready && !pslverr;

    // Writes that complete, with or without error
    logic write_end;

    assign write_end = rst_n && psel && penable && pwrite && pready;
    assign write_word = {paddr[`SRG_APB_ADDR_W-1:2], 2'b00};

    // Values of the previous cycle
    logic                     prev_rst_n;
    logic                     prev_psel_wait;
    logic [`SRG_APB_ADDR_W:0] prev_request;
    logic [             31:0] prev_pwdata;
    logic [   `SRG_IRQ_W-1:0] prev_irq_set;
    logic [   `SRG_IRQ_W-1:0] prev_irq_status;
    logic                     prev_irq_clear;
    logic [      6*CNT_W-1:0] prev_counters;
    logic [              5:0] prev_counter_clears;
    logic                     prev_abort;
    logic [              3:0] prev_code_valid;
    logic                     prev_pv_finish;
    logic [              3:0] prev_isi_valid;
    logic [4*`SRG_EXTRA_W-1:0] prev_isi_extra;
    logic                     prev_write_done;
    logic                     prev_write_end;
    logic [`SRG_APB_ADDR_W-1:0] prev_write_word;
    logic [4*`SRG_EST_CTRL_W-1:0] prev_isi_est;
    logic [ `SRG_PILOT_SEQ_W-1:0] prev_pilot_seq;
    logic                         prev_est_valid;
    logic [              EstW-1:0] prev_est_in;
    logic [              EstW-1:0] prev_est_held;
    logic [             CNT_W-1:0] prev_est_count;
    logic [              EstW-1:0] est_in;
    logic [              EstW-1:0] est_held;
    logic [              3:0] valid_rose;
    logic                     reset_seen = 1'b0;
    logic                     armed;

    always @(posedge clk) begin
        prev_rst_n          <= rst_n;
        prev_psel_wait      <= rst_n && psel && penable && !pready;
        prev_request        <= {pwrite, paddr};
        prev_pwdata         <= pwdata;
        prev_irq_set        <= irq_set;
        prev_irq_status     <= irq_status;
        prev_irq_clear      <= irq_clear_write;
        prev_counters       <= counters;
        prev_counter_clears <= counter_clears;
        prev_abort          <= ctrl_abort;
        prev_code_valid     <= code_valid;
        prev_pv_finish      <= pv_finish;
        prev_isi_valid      <= isi_valid;
        prev_isi_extra      <= isi_extra;
        prev_write_done     <= write_done;
        prev_write_end      <= write_end;
        prev_write_word     <= write_word;
        prev_isi_est        <= isi_est;
        prev_pilot_seq      <= pilot_seq;
        prev_est_valid      <= est_valid;
        prev_est_in         <= est_in;
        prev_est_held       <= est_held;
        prev_est_count      <= est_count_reg;
    end

    assign est_in   = {est_taps, est_extra, est_sat, est_tag};
    assign est_held = {est_taps_reg, est_extra_reg, est_sat_reg, est_tag_reg};

    // Compare with the previous cycle only once a reset cycle has filled it
    always @(posedge clk) begin
        if (!rst_n) begin
            reset_seen <= 1'b1;
        end
    end

    assign armed      = reset_seen && prev_rst_n;
    assign valid_rose = code_valid & ~prev_code_valid;

    // APB handshake
    a_ready_in_access :
    assert property (@(posedge clk) pready |-> (psel && penable && rst_n))
    else `SRG_CHK_FAIL("assertion failed")

    a_error_with_ready :
    assert property (@(posedge clk) pslverr |-> pready)
    else `SRG_CHK_FAIL("assertion failed")

    a_ready_known :
    assert property (@(posedge clk) (rst_n && psel && penable) |-> !$isunknown({pready, pslverr}))
    else `SRG_CHK_FAIL("assertion failed")

    a_master_holds :
    assert property (@(posedge clk) (armed && rst_n && prev_psel_wait) |-> (psel && penable && {pwrite, paddr} == prev_request && pwdata == prev_pwdata))
    else `SRG_CHK_FAIL("assertion failed")

    // Interrupt output, low from the first cycle of reset
    a_irq_reset :
    assert property (@(posedge clk) !rst_n |-> !irq)
    else `SRG_CHK_FAIL("assertion failed")

    a_irq_output :
    assert property (@(posedge clk) rst_n |-> (irq == |(irq_status & irq_enable)))
    else `SRG_CHK_FAIL("assertion failed")

    // Status bits: a set event wins, and only a written 1 clears
    for (genvar index = 0; index < `SRG_IRQ_W; index++) begin : g_irq
        a_set_wins :
        assert property (@(posedge clk) (armed && prev_irq_set[index]) |-> irq_status[index])
        else `SRG_CHK_FAIL("assertion failed")

        a_clear_by_write :
        assert property (@(posedge clk) (armed && prev_irq_status[index] && !irq_status[index]) |-> (prev_irq_clear && prev_pwdata[index]))
        else `SRG_CHK_FAIL("assertion failed")
    end

    // Clear strobes follow exactly the writes that complete without error
    a_irq_clear_write :
    assert property (@(posedge clk) irq_clear_write == (write_done && write_word == `SRG_REG_IRQ_STATUS))
    else `SRG_CHK_FAIL("assertion failed")

    for (genvar counter = 0; counter < 6; counter++) begin : g_clear
        a_clear_write :
        assert property (@(posedge clk) counter_clears[counter] == (write_done && write_word == `SRG_REG_CNT_ADMITTED + 13'(4 * counter)))
        else `SRG_CHK_FAIL("assertion failed")
    end

    // Counters move only up unless a write clears them
    for (genvar counter = 0; counter < 6; counter++) begin : g_counter
        a_no_wrap :
        assert property (@(posedge clk) (armed && !prev_counter_clears[counter]) |-> (counters[counter*CNT_W+:CNT_W] >= prev_counters[counter*CNT_W+:CNT_W]))
        else `SRG_CHK_FAIL("assertion failed")
    end

    // Abort is a one-cycle pulse
    a_abort_pulse :
    assert property (@(posedge clk) (armed && prev_abort) |-> !ctrl_abort)
    else `SRG_CHK_FAIL("assertion failed")

    // No descriptor is accepted while a write that cleared a code bit completes
    a_hold_on_clear :
    assert property (@(posedge clk) (armed && pready && pwrite && write_word == `SRG_REG_PROF_VALID && (prev_code_valid & ~code_valid) != 4'd0) |-> !ctrl_enable)
    else `SRG_CHK_FAIL("assertion failed")

    // Valid bits rise only when a PROF_VALID write completes
    a_valid_rise :
    assert property (@(posedge clk) (armed && valid_rose != 4'd0) |-> prev_pv_finish)
    else `SRG_CHK_FAIL("assertion failed")

    // Extra taps are zero after reset and change only by a write to their
    // own register while the profile is invalid
    for (genvar prof = 0; prof < 4; prof++) begin : g_extra
        logic [`SRG_EXTRA_W-1:0] extra;
        logic [`SRG_EXTRA_W-1:0] prev_extra;

        assign extra      = isi_extra[prof*`SRG_EXTRA_W+:`SRG_EXTRA_W];
        assign prev_extra = prev_isi_extra[prof*`SRG_EXTRA_W+:`SRG_EXTRA_W];

        a_extra_reset :
        assert property (@(posedge clk) (reset_seen && !prev_rst_n) |-> (extra == '0))
        else `SRG_CHK_FAIL("assertion failed")

        a_extra_low_write :
        assert property (@(posedge clk) (armed && extra[31:0] != prev_extra[31:0]) |-> (prev_write_done && prev_write_word == `SRG_REG_ISI_EXTRA + 13'(8 * prof) && !prev_isi_valid[prof]))
        else `SRG_CHK_FAIL("assertion failed")

        a_extra_high_write :
        assert property (@(posedge clk) (armed && extra[`SRG_EXTRA_W-1:32] != prev_extra[`SRG_EXTRA_W-1:32]) |-> (prev_write_done && prev_write_word == `SRG_REG_ISI_EXTRA + 13'(8 * prof + 4) && !prev_isi_valid[prof]))
        else `SRG_CHK_FAIL("assertion failed")
    end

    // Estimation controls are zero after reset and change only by a write
    // to their own register while the profile is invalid
    for (genvar prof = 0; prof < 4; prof++) begin : g_est_ctrl
        localparam int Lsb = prof * `SRG_EST_CTRL_W;

        a_est_ctrl_reset :
        assert property (@(posedge clk) (reset_seen && !prev_rst_n) |-> (isi_est[Lsb+:`SRG_EST_CTRL_W] == '0))
        else `SRG_CHK_FAIL("assertion failed")

        a_est_ctrl_write :
        assert property (@(posedge clk) (armed && isi_est[Lsb+:`SRG_EST_CTRL_W] != prev_isi_est[Lsb+:`SRG_EST_CTRL_W]) |-> (prev_write_done && prev_write_word == `SRG_REG_ISI_EST + 13'(4 * prof) && !prev_isi_valid[prof]))
        else `SRG_CHK_FAIL("assertion failed")

        // MODULATION lock: a write to ISI_EST while the profile is valid
        // returns PSLVERR and leaves MODULATION as it was
        a_est_mod_refused :
        assert property (@(posedge clk) (write_end && write_word == `SRG_REG_ISI_EST + 13'(4 * prof) && isi_valid[prof]) |-> pslverr)
        else `SRG_CHK_FAIL($sformatf("regs: write to ISI_EST of valid profile %0d without PSLVERR", prof))

        a_est_mod_lock :
        assert property (@(posedge clk) (armed && prev_write_end && prev_write_word == `SRG_REG_ISI_EST + 13'(4 * prof) && prev_isi_valid[prof]) |-> (isi_est[Lsb+`SRG_EST_MOD] == prev_isi_est[Lsb+`SRG_EST_MOD]))
        else `SRG_CHK_FAIL($sformatf("regs: MODULATION of valid profile %0d changed by a write", prof))
    end

    // The pilot sequence takes its reset value and changes only by a write
    a_pilot_seq_reset :
    assert property (@(posedge clk) (reset_seen && !prev_rst_n) |-> (pilot_seq == `SRG_PILOT_SEQ_RESET))
    else `SRG_CHK_FAIL("assertion failed")

    a_pilot_seq_write :
    assert property (@(posedge clk) (armed && pilot_seq != prev_pilot_seq) |-> (prev_write_done && prev_write_word == `SRG_REG_PILOT_SEQ))
    else `SRG_CHK_FAIL("assertion failed")

    // The published estimate is zero after reset, loaded whole at an
    // est_valid edge with EST_COUNT stepping by one, and held otherwise
    a_est_reset :
    assert property (@(posedge clk) (reset_seen && !prev_rst_n) |-> (est_held == '0 && est_count_reg == '0))
    else `SRG_CHK_FAIL("assertion failed")

    a_est_load :
    assert property (@(posedge clk) (armed && prev_est_valid) |-> (est_held == prev_est_in && est_count_reg == prev_est_count + 1'b1))
    else `SRG_CHK_FAIL("assertion failed")

    a_est_hold :
    assert property (@(posedge clk) (armed && !prev_est_valid) |-> (est_held == prev_est_held && est_count_reg == prev_est_count))
    else `SRG_CHK_FAIL("assertion failed")

    // Estimate registers are read-only
    a_est_read_only :
    assert property (@(posedge clk) (rst_n && psel && penable && pwrite && pready && write_word >= `SRG_REG_EST_TAPS && write_word <= `SRG_REG_EST_COUNT) |-> pslverr)
    else `SRG_CHK_FAIL("assertion failed")

`ifdef SRG_REDUCED
    // The reduced build has no tap 3, and its field reads zero
    a_est_tap3_zero :
    assert property (@(posedge clk) (rst_n && psel && penable && !pwrite && pready && write_word == `SRG_REG_EST_TAPS + 13'd4) |-> (prdata[31:16] == 16'd0))
    else `SRG_CHK_FAIL("assertion failed")
`endif

    // Entry RAM users: the copy reads a valid profile, the walk an invalid one
    a_copy_valid :
    assert property (@(posedge clk) (rst_n && prof_rd_en) |-> code_valid[prof_rd_sel])
    else `SRG_CHK_FAIL("assertion failed")

    a_copy_walk_apart :
    assert property (@(posedge clk) (rst_n && prof_rd_en && walk_rd_en) |-> (prof_rd_sel != walk_sel))
    else `SRG_CHK_FAIL("assertion failed")

    // One reader of the shared port a cycle
    a_one_reader :
    assert property (@(posedge clk) rst_n |-> $onehot0({ram_copy, ram_walk, ram_apb}))
    else `SRG_CHK_FAIL("assertion failed")

    a_walk_apb_apart :
    assert property (@(posedge clk) rst_n |-> !(walk_rd_en && apb_ent_access))
    else `SRG_CHK_FAIL("assertion failed")

    a_walk_invalid :
    assert property (@(posedge clk) (rst_n && walk_busy) |-> !code_valid[walk_sel])
    else `SRG_CHK_FAIL("assertion failed")

    // A walk ends within the time of one full list, not counting copy cycles
    int walk_cycles;

    always @(posedge clk) begin
        if (!rst_n || !walk_busy) begin
            walk_cycles <= 0;
        end else if (!prof_rd_en) begin
            walk_cycles <= walk_cycles + 1;
        end
    end

    a_walk_time :
    assert property (@(posedge clk) rst_n |-> (walk_cycles <= WALK_CYCLES_MAX))
    else `SRG_CHK_FAIL("assertion failed")

endmodule

bind srg_regs srg_regs_chk #(
    .CNT_W(CNT_W)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .pwrite(s_apb_pwrite),
    .paddr(s_apb_paddr),
    .pwdata(s_apb_pwdata),
    .pready(s_apb_pready),
    .pslverr(s_apb_pslverr),
    .irq(irq),
    .ctrl_enable(ctrl_enable),
    .ctrl_abort(ctrl_abort),
    .code_valid(code_valid),
    .isi_valid(isi_valid),
    .isi_extra(isi_extra_flat),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg),
    .irq_set(irq_set),
    .irq_clear_write(write_irq_status),
    .counters({
        cnt_iters_reg,
        cnt_aborted_reg,
        cnt_rejected_reg,
        cnt_converged_reg,
        cnt_decoded_reg,
        cnt_admitted_reg
    }),
    .counter_clears({
        clear_cnt_iters,
        clear_cnt_aborted,
        clear_cnt_rejected,
        clear_cnt_converged,
        clear_cnt_decoded,
        clear_cnt_admitted
    }),
    .prof_rd_en(prof_rd_en),
    .prof_rd_sel(prof_rd_sel),
    .walk_rd_en(walk_rd_en),
    .walk_busy(walk_busy),
    .walk_sel(walk_sel),
    .apb_ent_access(ent_rd_issue | ent_wr_issue),
    .pv_finish(pv_finish),
    .ram_copy(ram_rd_copy),
    .ram_walk(ram_rd_walk),
    .ram_apb(ram_rd_apb),
    .prdata(s_apb_prdata),
    .isi_est(isi_est_flat),
    .pilot_seq(pilot_seq_cfg),
    .est_valid(est_valid),
    .est_taps(est_taps),
    .est_extra(est_extra),
    .est_sat(est_sat),
    .est_tag(est_tag),
    .est_taps_reg(u_est.est_taps_reg),
    .est_extra_reg(u_est.est_extra_reg),
    .est_sat_reg(u_est.est_sat_reg),
    .est_tag_reg(u_est.est_tag_reg),
    .est_count_reg(u_est.est_count_reg)
);
