// Registers and resident profiles

`include "srg_defs.vh"

module srg_regs #(
    parameter CNT_W = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`SRG_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,

    output wire                         ctrl_enable,
    output wire                         ctrl_flush,
    output wire                         ctrl_abort,
    output wire [                  3:0] code_valid,
    output wire [                  3:0] isi_valid,
    output wire [     4*`SRG_HDR_W-1:0] code_hdr_flat,
    output wire [    4*`SRG_TAPS_W-1:0] isi_taps_flat,
    output wire [   4*`SRG_EXTRA_W-1:0] isi_extra_flat,
    output wire [4*`SRG_EST_CTRL_W-1:0] isi_est_flat,
    output wire [ `SRG_PILOT_SEQ_W-1:0] pilot_seq_cfg,

    input  wire                       prof_rd_en,
    input  wire [                1:0] prof_rd_sel,
    input  wire [`SRG_ENT_ADDR_W-1:0] prof_rd_addr,
    output wire [     `SRG_ENT_W-1:0] prof_rd_data,
    input  wire                       copy_busy,
    input  wire [                1:0] copy_code_sel,

    input wire                  idle,
    input wire [`SRG_SLOTS-1:0] slots_busy,
    input wire                  ev_admit,
    input wire                  ev_stat_valid,
    input wire [`SRG_RES_W-1:0] ev_stat_result,
    input wire                  ev_stat_converged,
    input wire [           5:0] ev_stat_iters,

    input wire                    est_valid,
    input wire [`SRG_TAPS*16-1:0] est_taps,
    input wire [`SRG_EXTRA_W-1:0] est_extra,
    input wire                    est_sat,
    input wire [            15:0] est_tag
);

    localparam PROFILES = 4;
    localparam HDR_W = `SRG_HDR_W;
    localparam TAPS_W = `SRG_TAPS_W;
    localparam EXTRA_W = `SRG_EXTRA_W;
    localparam ENT_W = `SRG_ENT_W;
    localparam ENT_ADDR_W = `SRG_ENT_ADDR_W;
    localparam NENT_MAX = `SRG_NENT_MAX;
    localparam CHK_W = `SRG_CHK_W;
    localparam IRQ_W = `SRG_IRQ_W;
    localparam ADDR_W = `SRG_APB_ADDR_W;
    localparam SUM_W = ((CNT_W > 6) ? CNT_W : 6) + 1;

    // Entry window: profile p at CODE_ENT + 0x400 p
    localparam [ADDR_W-1:0] ENT_BASE = `SRG_REG_CODE_ENT;
    localparam [2:0] ENT_BLOCK_FIRST = ENT_BASE[ADDR_W-1:10];
    localparam [2:0] ENT_BLOCK_LAST = ENT_BLOCK_FIRST + PROFILES - 1;

    // APB phases
    //
    // A transfer is answered from registers: it is decided in a pending
    // cycle (its setup cycle or a wait state) and completes in the next one,
    // so no bus input reaches PREADY, PSLVERR or PRDATA in the same cycle.
    // Transfers wait for the cycle after the first edge out of reset, and
    // the reset term keeps the unit silent if a bus drives it during reset,
    // so no register or entry write can land there.
    reg               apb_run_reg;
    reg               apb_ready_reg;
    reg               apb_ready_next;
    reg               apb_error_reg;
    reg               apb_error_next;
    reg  [      31:0] apb_rdata_reg;
    wire [      31:0] apb_rdata_next;
    wire              apb_pending;
    wire              apb_write;
    wire              apb_done;
    wire              apb_write_done;
    wire [ADDR_W-1:0] addr_word;

    assign apb_pending    = s_apb_psel & rst_n & apb_run_reg & ~apb_ready_reg;
    assign apb_write      = apb_pending & s_apb_pwrite;
    assign apb_done       = s_apb_psel & s_apb_penable & rst_n & apb_ready_reg;
    assign apb_write_done = apb_done & s_apb_pwrite & ~apb_error_reg;
    assign addr_word      = {s_apb_paddr[ADDR_W-1:2], 2'b00};

    // Address decode
    wire                  hit_id;
    wire                  hit_ctrl;
    wire                  hit_status;
    wire                  hit_irq_status;
    wire                  hit_irq_enable;
    wire                  hit_prof_valid;
    wire                  hit_check_err;
    wire                  hit_cnt_admitted;
    wire                  hit_cnt_decoded;
    wire                  hit_cnt_converged;
    wire                  hit_cnt_rejected;
    wire                  hit_cnt_aborted;
    wire                  hit_cnt_iters;
    wire                  hit_code_hdr;
    wire                  hit_isi_taps;
    wire                  hit_isi_extra;
    wire                  hit_ent;
    wire                  hit_read_only;
    wire                  hit_any;
    wire [           1:0] hdr_sel;
    wire [           1:0] taps_sel;
    wire                  taps_high;
    wire [           2:0] ent_block;
    wire [           1:0] ent_sel;
    wire [ENT_ADDR_W-1:0] ent_index;

    // Estimation register decode
    wire                  hit_est;
    wire                  hit_est_read_only;
    wire                  est_write_refused;
    wire [          31:0] est_read_data;

    assign hit_id = (addr_word == `SRG_REG_ID);
    assign hit_ctrl = (addr_word == `SRG_REG_CTRL);
    assign hit_status = (addr_word == `SRG_REG_STATUS);
    assign hit_irq_status = (addr_word == `SRG_REG_IRQ_STATUS);
    assign hit_irq_enable = (addr_word == `SRG_REG_IRQ_ENABLE);
    assign hit_prof_valid = (addr_word == `SRG_REG_PROF_VALID);
    assign hit_check_err = (addr_word == `SRG_REG_CHECK_ERR);
    assign hit_cnt_admitted = (addr_word == `SRG_REG_CNT_ADMITTED);
    assign hit_cnt_decoded = (addr_word == `SRG_REG_CNT_DECODED);
    assign hit_cnt_converged = (addr_word == `SRG_REG_CNT_CONVERGED);
    assign hit_cnt_rejected = (addr_word == `SRG_REG_CNT_REJECTED);
    assign hit_cnt_aborted = (addr_word == `SRG_REG_CNT_ABORTED);
    assign hit_cnt_iters = (addr_word == `SRG_REG_CNT_ITERS);
    assign hit_code_hdr = ((addr_word & 13'h1ff0) == `SRG_REG_CODE_HDR);
    assign hit_isi_taps = ((addr_word & 13'h1fe0) == `SRG_REG_ISI_TAPS);
    assign hit_isi_extra = ((addr_word & 13'h1fe0) == `SRG_REG_ISI_EXTRA);
    assign ent_block = addr_word[ADDR_W-1:10];
    assign hit_ent = (ent_block >= ENT_BLOCK_FIRST) & (ent_block <= ENT_BLOCK_LAST);
    assign hdr_sel = addr_word[3:2];
    assign taps_sel = addr_word[4:3];
    assign taps_high = addr_word[2];
    assign ent_sel = ent_block[1:0] - ENT_BLOCK_FIRST[1:0];
    assign ent_index = addr_word[9:2];

    assign hit_read_only = hit_id | hit_status | hit_check_err | hit_est_read_only;
    assign hit_any       = hit_read_only | hit_ctrl | hit_irq_status | hit_irq_enable | hit_prof_valid
                         | hit_cnt_admitted | hit_cnt_decoded | hit_cnt_converged | hit_cnt_rejected
                         | hit_cnt_aborted | hit_cnt_iters | hit_code_hdr | hit_isi_taps | hit_isi_extra
                         | hit_ent | hit_est;

    // Control, interrupt and validity registers
    reg                   ctrl_enable_reg;
    reg                   ctrl_enable_next;
    reg                   ctrl_flush_reg;
    reg                   ctrl_flush_next;
    reg                   ctrl_abort_reg;
    reg                   ctrl_abort_next;
    reg  [     IRQ_W-1:0] irq_status_reg;
    reg  [     IRQ_W-1:0] irq_status_next;
    reg  [     IRQ_W-1:0] irq_enable_reg;
    reg  [     IRQ_W-1:0] irq_enable_next;
    reg                   irq_reg;
    reg  [           3:0] code_valid_reg;
    reg  [           3:0] code_valid_next;
    reg  [           3:0] isi_valid_reg;
    reg  [           3:0] isi_valid_next;
    reg  [     CHK_W-1:0] check_err_reg;
    reg  [     CHK_W-1:0] check_err_next;

    // Profile contents, not reset
    reg  [     HDR_W-1:0] code_hdr_reg       [0:PROFILES-1];
    reg  [    TAPS_W-1:0] isi_taps_reg       [0:PROFILES-1];

    // Extra taps, reset to zero
    reg  [   EXTRA_W-1:0] isi_extra_reg      [0:PROFILES-1];

    // Validation of the profiles a PROF_VALID write sets
    reg                   val_active_reg;
    reg                   val_active_next;
    reg                   val_sets_reg;
    reg                   val_sets_next;
    reg  [           3:0] val_todo_reg;
    reg  [           3:0] val_todo_next;
    reg  [           3:0] val_pass_reg;
    reg  [           3:0] val_pass_next;
    reg  [     CHK_W-1:0] val_err_reg;
    reg  [     CHK_W-1:0] val_err_next;

    // Entry read of an APB transfer, data valid in the next cycle
    reg                   ent_rd_done_reg;
    wire                  ent_rd_done_next;

    // Status and admission events, one cycle late for the counters
    reg                   stat_valid_reg;
    reg  [`SRG_RES_W-1:0] stat_result_reg;
    reg                   stat_converged_reg;
    reg  [           5:0] stat_iters_reg;
    reg                   admit_reg;

    // Descriptor hold in the cycle a code profile clear completes
    reg                   pv_clear_done_reg;
    wire                  pv_clear_done_next;

    // Event counters
    reg  [     CNT_W-1:0] cnt_admitted_reg;
    wire [     CNT_W-1:0] cnt_admitted_next;
    reg  [     CNT_W-1:0] cnt_decoded_reg;
    wire [     CNT_W-1:0] cnt_decoded_next;
    reg  [     CNT_W-1:0] cnt_converged_reg;
    wire [     CNT_W-1:0] cnt_converged_next;
    reg  [     CNT_W-1:0] cnt_rejected_reg;
    wire [     CNT_W-1:0] cnt_rejected_next;
    reg  [     CNT_W-1:0] cnt_aborted_reg;
    wire [     CNT_W-1:0] cnt_aborted_next;
    reg  [     CNT_W-1:0] cnt_iters_reg;
    wire [     CNT_W-1:0] cnt_iters_next;

    // Resident entry RAM, profile p at entries 256 p to 256 p + 255
    localparam RAM_ADDR_W = ENT_ADDR_W + 2;

    wire                  ram_rd_copy;
    wire                  ram_rd_walk;
    wire                  ram_rd_apb;
    wire                  ram_rd_en;
    wire [RAM_ADDR_W-1:0] ram_rd_addr;
    wire [     ENT_W-1:0] ram_rd_data;
    reg                   ram_wr_en_reg;
    reg  [RAM_ADDR_W-1:0] ram_wr_addr_reg;
    reg  [     ENT_W-1:0] ram_wr_data_reg;
    wire [     ENT_W-1:0] apb_ent_rdata;
    wire [     ENT_W-1:0] walk_ent;

    // Profile check port
    wire                  walk_rd_en;
    wire [ENT_ADDR_W-1:0] walk_rd_addr;
    wire                  walk_busy;
    wire [           1:0] walk_sel;
    wire                  walk_end;
    wire [     CHK_W-1:0] walk_result;
    wire                  walk_start;
    wire [           1:0] walk_start_sel;

    // Profile of the entry transfer
    wire                  ent_prof_valid;
    wire                  ent_port_free;
    wire                  ent_rd_issue;
    wire                  ent_wr_issue;

    assign ent_prof_valid = code_valid_reg[ent_sel];
    assign ent_port_free = ~prof_rd_en & ~walk_rd_en;
    assign ent_rd_issue = apb_pending & ~s_apb_pwrite & hit_ent & ~ent_rd_done_reg & ent_port_free;
    assign ent_wr_issue = apb_write & hit_ent & ~ent_prof_valid;
    assign ent_rd_done_next = ent_rd_issue;

    // Serve the copy first, then the walk, then APB
    //
    // The copy has a fixed latency and cannot wait, so the walk and APB
    // reads wait while it runs. APB is held during a walk. Entry writes go
    // to an invalid profile through the write port, which nothing else
    // uses, and never meet a read of the same entry. A write is decided
    // with its answer and registered, so it lands at the end of the
    // completion cycle and the bus inputs stay off the macro's write lanes.
    assign ram_rd_copy = prof_rd_en;
    assign ram_rd_walk = walk_rd_en & ~prof_rd_en;
    assign ram_rd_apb = ent_rd_issue;
    assign ram_rd_en = ram_rd_copy | ram_rd_walk | ram_rd_apb;
    assign ram_rd_addr = ram_rd_copy ? {prof_rd_sel, prof_rd_addr} : (ram_rd_walk ? {walk_sel, walk_rd_addr} : {ent_sel, ent_index});

    srg_ram_1r1w #(
        .DEPTH(PROFILES * NENT_MAX),
        .WIDTH(ENT_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data),
        .wr_en  (rst_n & ram_wr_en_reg),
        .wr_addr(ram_wr_addr_reg),
        .wr_data(ram_wr_data_reg)
    );

    assign prof_rd_data  = ram_rd_data;
    assign apb_ent_rdata = ram_rd_data;
    assign walk_ent      = ram_rd_data;

    genvar prof;
    generate
        for (prof = 0; prof < PROFILES; prof = prof + 1) begin : g_prof
            assign code_hdr_flat[prof*HDR_W+:HDR_W] = code_hdr_reg[prof];
            assign isi_taps_flat[prof*TAPS_W+:TAPS_W] = isi_taps_reg[prof];
            assign isi_extra_flat[prof*EXTRA_W+:EXTRA_W] = isi_extra_reg[prof];
        end
    endgenerate

    // Profile checks
    srg_prof_check u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (walk_start),
        .start_sel(walk_start_sel),
        .busy     (walk_busy),
        .sel      (walk_sel),
        .hdr      (code_hdr_reg[walk_sel]),
        .rd_en    (walk_rd_en),
        .rd_ready (~prof_rd_en),
        .rd_addr  (walk_rd_addr),
        .rd_data  (walk_ent),
        .done     (walk_end),
        .err      (walk_result)
    );

    // Estimation registers
    srg_regs_est #(
        .COUNT_W(CNT_W)
    ) u_est (
        .clk          (clk),
        .rst_n        (rst_n),
        .addr_word    (addr_word),
        .write_data   (s_apb_pwdata),
        .write_done   (apb_write_done),
        .isi_valid    (isi_valid_reg),
        .hit          (hit_est),
        .hit_read_only(hit_est_read_only),
        .write_refused(est_write_refused),
        .read_data    (est_read_data),
        .isi_est_flat (isi_est_flat),
        .pilot_seq_cfg(pilot_seq_cfg),
        .est_valid    (est_valid),
        .est_taps     (est_taps),
        .est_extra    (est_extra),
        .est_sat      (est_sat),
        .est_tag      (est_tag)
    );

    // PROF_VALID write
    //
    // Profiles that the write sets are walked one after another. Bits that
    // the write clears wait while a copy reads that profile, and for one
    // cycle after any admission, so a descriptor admitted with the write
    // still gets a whole profile.
    wire             pv_write;
    wire [      3:0] pv_clears;
    wire [      3:0] pv_todo;
    wire             pv_sets;
    wire             pv_copy_wait;
    wire             pv_finish;
    wire [      3:0] pv_pass_base;
    wire [CHK_W-1:0] pv_err_base;
    wire [      3:0] pv_pass;
    wire [CHK_W-1:0] pv_err;

    assign pv_write = apb_write & hit_prof_valid;
    assign pv_clears = code_valid_reg & ~s_apb_pwdata[3:0];
    assign pv_todo = val_active_reg ? val_todo_reg : (s_apb_pwdata[3:0] & ~code_valid_reg);
    assign pv_sets = val_active_reg ? val_sets_reg : (pv_todo != 4'd0);
    assign pv_copy_wait = (copy_busy & pv_clears[copy_code_sel]) | (ev_admit & (pv_clears != 4'd0));
    assign pv_finish = pv_write & (pv_todo == 4'd0) & ~walk_busy & ~pv_copy_wait;
    assign pv_pass_base = val_active_reg ? val_pass_reg : 4'd0;
    assign pv_err_base = val_active_reg ? val_err_reg : {CHK_W{1'b0}};
    assign pv_pass       = pv_pass_base | ({3'b000, walk_end & (walk_result == {CHK_W{1'b0}})} << walk_sel);
    assign pv_err = pv_err_base | (walk_end ? walk_result : {CHK_W{1'b0}});
    assign walk_start = pv_write & ~walk_busy & (pv_todo != 4'd0);
    assign walk_start_sel = pv_todo[0] ? 2'd0 : (pv_todo[1] ? 2'd1 : (pv_todo[2] ? 2'd2 : 2'd3));

    // Hold descriptors while a code profile clear completes
    //
    // The bits change at the edge that raises PREADY. A descriptor accepted
    // in the cycle before counts as a copy and holds the write back, and
    // none is accepted in the completion cycle itself, so a descriptor
    // never meets a write that cleared its profile in the same cycle.
    assign pv_clear_done_next = pv_finish & (pv_clears != 4'd0);

    always @(*) begin
        val_active_next = pv_write & ~pv_finish;
        val_sets_next   = pv_sets;
        val_todo_next   = val_todo_reg;
        val_pass_next   = pv_pass;
        val_err_next    = pv_err;
        if (pv_write) begin
            val_todo_next = pv_todo & ~({3'b000, walk_start} << walk_start_sel);
        end
    end

    // Decide the answer of a pending transfer
    always @(*) begin
        apb_ready_next = apb_pending;
        apb_error_next = ~hit_any;
        if (hit_ent & ~s_apb_pwrite) begin
            apb_ready_next = apb_pending & ent_rd_done_reg;
        end
        if (hit_ent & s_apb_pwrite) begin
            apb_error_next = ent_prof_valid;
        end
        if (hit_prof_valid & s_apb_pwrite) begin
            apb_ready_next = pv_finish;
            apb_error_next = pv_err != {CHK_W{1'b0}};
        end
        if (s_apb_pwrite & hit_read_only) begin
            apb_error_next = 1'b1;
        end
        if (s_apb_pwrite & hit_code_hdr & code_valid_reg[hdr_sel]) begin
            apb_error_next = 1'b1;
        end
        if (s_apb_pwrite & hit_isi_taps & isi_valid_reg[taps_sel]) begin
            apb_error_next = 1'b1;
        end
        if (s_apb_pwrite & hit_isi_extra & isi_valid_reg[taps_sel]) begin
            apb_error_next = 1'b1;
        end
        if (s_apb_pwrite & est_write_refused) begin
            apb_error_next = 1'b1;
        end
    end

    // Select the read data
    reg [31:0] read_data;

    always @(*) begin
        read_data = 32'd0;
        if (hit_id) begin
            read_data = `SRG_ID_VALUE;
        end
        if (hit_ctrl) begin
            read_data[`SRG_CTRL_ENABLE] = ctrl_enable_reg;
            read_data[`SRG_CTRL_FLUSH]  = ctrl_flush_reg;
        end
        if (hit_status) begin
            read_data[0]   = idle;
            read_data[6:4] = slots_busy;
        end
        if (hit_irq_status) begin
            read_data[IRQ_W-1:0] = irq_status_reg;
        end
        if (hit_irq_enable) begin
            read_data[IRQ_W-1:0] = irq_enable_reg;
        end
        if (hit_prof_valid) begin
            read_data[3:0]  = code_valid_reg;
            read_data[11:8] = isi_valid_reg;
        end
        if (hit_check_err) begin
            read_data[CHK_W-1:0] = check_err_reg;
        end
        if (hit_cnt_admitted) begin
            read_data[CNT_W-1:0] = cnt_admitted_reg;
        end
        if (hit_cnt_decoded) begin
            read_data[CNT_W-1:0] = cnt_decoded_reg;
        end
        if (hit_cnt_converged) begin
            read_data[CNT_W-1:0] = cnt_converged_reg;
        end
        if (hit_cnt_rejected) begin
            read_data[CNT_W-1:0] = cnt_rejected_reg;
        end
        if (hit_cnt_aborted) begin
            read_data[CNT_W-1:0] = cnt_aborted_reg;
        end
        if (hit_cnt_iters) begin
            read_data[CNT_W-1:0] = cnt_iters_reg;
        end
        if (hit_code_hdr) begin
            read_data = code_hdr_reg[hdr_sel];
        end
        if (hit_isi_taps) begin
            read_data = taps_high ? isi_taps_reg[taps_sel][TAPS_W-1:32] : isi_taps_reg[taps_sel][31:0];
        end
        if (hit_isi_extra) begin
            read_data = taps_high ? isi_extra_reg[taps_sel][EXTRA_W-1:32] : isi_extra_reg[taps_sel][31:0];
        end
        if (hit_ent) begin
            read_data[ENT_W-1:0] = apb_ent_rdata;
        end
        if (hit_est) begin
            read_data = est_read_data;
        end
        if (s_apb_pwrite | ~hit_any) begin
            read_data = 32'd0;
        end
    end

    // Take the read data in every pending cycle of a read
    //
    // The last one is the cycle that raises PREADY. An enable from the
    // answer itself would put the PROF_VALID and descriptor terms in front
    // of all 32 data flops.
    assign apb_rdata_next = (apb_pending & ~s_apb_pwrite) ? read_data : apb_rdata_reg;

    // Answer from registers, low from the first cycle of reset
    assign s_apb_pready   = rst_n & apb_ready_reg;
    assign s_apb_pslverr  = rst_n & apb_ready_reg & apb_error_reg;
    assign s_apb_prdata   = apb_rdata_reg;

    // Register write strobes
    //
    // Writes land in the completion cycle, from the registered answer, so a
    // refused write changes nothing.
    wire             write_ctrl;
    wire             write_irq_status;
    wire             write_irq_enable;
    wire             write_code_hdr;
    wire             write_isi_taps;
    wire             write_isi_extra;
    wire             clear_cnt_admitted;
    wire             clear_cnt_decoded;
    wire             clear_cnt_converged;
    wire             clear_cnt_rejected;
    wire             clear_cnt_aborted;
    wire             clear_cnt_iters;
    wire [IRQ_W-1:0] irq_set;

    assign write_ctrl = apb_write_done & hit_ctrl;
    assign write_irq_status = apb_write_done & hit_irq_status;
    assign write_irq_enable = apb_write_done & hit_irq_enable;
    assign write_code_hdr = apb_write_done & hit_code_hdr;
    assign write_isi_taps = apb_write_done & hit_isi_taps;
    assign write_isi_extra = apb_write_done & hit_isi_extra;
    assign clear_cnt_admitted = apb_write_done & hit_cnt_admitted;
    assign clear_cnt_decoded = apb_write_done & hit_cnt_decoded;
    assign clear_cnt_converged = apb_write_done & hit_cnt_converged;
    assign clear_cnt_rejected = apb_write_done & hit_cnt_rejected;
    assign clear_cnt_aborted = apb_write_done & hit_cnt_aborted;
    assign clear_cnt_iters = apb_write_done & hit_cnt_iters;

    assign irq_set[`SRG_IRQ_FRAME_DONE] = stat_valid_reg;
    assign irq_set[`SRG_IRQ_REJECT]     = stat_valid_reg & (stat_result_reg >= `SRG_RES_BAD_CODE) & (stat_result_reg <= `SRG_RES_LONG);
    assign irq_set[`SRG_IRQ_EMPTY] = ctrl_flush_reg & idle;

    always @(*) begin
        ctrl_enable_next = ctrl_enable_reg;
        ctrl_flush_next  = ctrl_flush_reg;
        ctrl_abort_next  = 1'b0;
        irq_enable_next  = irq_enable_reg;
        irq_status_next  = irq_status_reg | irq_set;
        code_valid_next  = code_valid_reg;
        isi_valid_next   = isi_valid_reg;
        check_err_next   = check_err_reg;

        // Apply a control write
        if (write_ctrl) begin
            ctrl_enable_next = s_apb_pwdata[`SRG_CTRL_ENABLE];
            ctrl_flush_next  = s_apb_pwdata[`SRG_CTRL_FLUSH];
            ctrl_abort_next  = s_apb_pwdata[`SRG_CTRL_ABORT];
        end

        // Clear written status bits unless set again now
        if (write_irq_status) begin
            irq_status_next = (irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0]) | irq_set;
        end

        if (write_irq_enable) begin
            irq_enable_next = s_apb_pwdata[IRQ_W-1:0];
        end

        // Take the validity bits at the end of a PROF_VALID write
        if (pv_finish) begin
            code_valid_next = (code_valid_reg & s_apb_pwdata[3:0]) | pv_pass;
            isi_valid_next  = s_apb_pwdata[11:8];
        end
        if (pv_finish & pv_sets) begin
            check_err_next = pv_err;
        end
    end

    // Saturating counters, cleared by a write
    wire       count_decoded;
    wire       count_converged;
    wire       count_rejected;
    wire       count_aborted;
    wire [5:0] count_iters;

    assign count_decoded   = stat_valid_reg & (stat_result_reg == `SRG_RES_DECODED);
    assign count_converged = count_decoded & stat_converged_reg;
    assign count_rejected  = irq_set[`SRG_IRQ_REJECT];
    assign count_aborted   = stat_valid_reg & (stat_result_reg == `SRG_RES_ABORTED);
    assign count_iters     = count_decoded ? stat_iters_reg : 6'd0;

    function [CNT_W-1:0] count_step;
        input [CNT_W-1:0] count;
        input [5:0] step;
        reg [SUM_W-1:0] sum;
        begin
            sum = {{(SUM_W - CNT_W) {1'b0}}, count} + {{(SUM_W - 6) {1'b0}}, step};
            if (sum[SUM_W-1:CNT_W] != {(SUM_W - CNT_W) {1'b0}}) begin
                count_step = {CNT_W{1'b1}};
            end else begin
                count_step = sum[CNT_W-1:0];
            end
        end
    endfunction

    // Select the cleared count last
    //
    // A clear still counts the event of its own cycle. The clear picks one
    // of two sums that are ready early, so the APB inputs drive only the
    // final multiplexer.
    function [CNT_W-1:0] count_next;
        input [CNT_W-1:0] count;
        input [5:0] step;
        input clear;
        begin
            if (clear) begin
                count_next = count_step({CNT_W{1'b0}}, step);
            end else begin
                count_next = count_step(count, step);
            end
        end
    endfunction

    assign cnt_admitted_next = count_next(cnt_admitted_reg, {5'd0, admit_reg}, clear_cnt_admitted);
    assign cnt_decoded_next = count_next(cnt_decoded_reg, {5'd0, count_decoded}, clear_cnt_decoded);
    assign cnt_converged_next = count_next(
        cnt_converged_reg, {5'd0, count_converged}, clear_cnt_converged
    );
    assign cnt_rejected_next = count_next(
        cnt_rejected_reg, {5'd0, count_rejected}, clear_cnt_rejected
    );
    assign cnt_aborted_next = count_next(cnt_aborted_reg, {5'd0, count_aborted}, clear_cnt_aborted);
    assign cnt_iters_next = count_next(cnt_iters_reg, count_iters, clear_cnt_iters);

    // Control state
    always @(posedge clk) begin
        if (!rst_n) begin
            ctrl_enable_reg   <= 1'b0;
            ctrl_flush_reg    <= 1'b0;
            ctrl_abort_reg    <= 1'b0;
            irq_status_reg    <= {IRQ_W{1'b0}};
            irq_enable_reg    <= {IRQ_W{1'b0}};
            irq_reg           <= 1'b0;
            code_valid_reg    <= 4'd0;
            isi_valid_reg     <= 4'd0;
            check_err_reg     <= {CHK_W{1'b0}};
            val_active_reg    <= 1'b0;
            val_sets_reg      <= 1'b0;
            val_todo_reg      <= 4'd0;
            val_pass_reg      <= 4'd0;
            val_err_reg       <= {CHK_W{1'b0}};
            ent_rd_done_reg   <= 1'b0;
            apb_run_reg       <= 1'b0;
            apb_ready_reg     <= 1'b0;
            apb_error_reg     <= 1'b0;
            stat_valid_reg    <= 1'b0;
            admit_reg         <= 1'b0;
            pv_clear_done_reg <= 1'b0;
            ram_wr_en_reg     <= 1'b0;
            cnt_admitted_reg  <= {CNT_W{1'b0}};
            cnt_decoded_reg   <= {CNT_W{1'b0}};
            cnt_converged_reg <= {CNT_W{1'b0}};
            cnt_rejected_reg  <= {CNT_W{1'b0}};
            cnt_aborted_reg   <= {CNT_W{1'b0}};
            cnt_iters_reg     <= {CNT_W{1'b0}};
        end else begin
            ctrl_enable_reg   <= ctrl_enable_next;
            ctrl_flush_reg    <= ctrl_flush_next;
            ctrl_abort_reg    <= ctrl_abort_next;
            irq_status_reg    <= irq_status_next;
            irq_enable_reg    <= irq_enable_next;
            irq_reg           <= |(irq_status_next & irq_enable_next);
            code_valid_reg    <= code_valid_next;
            isi_valid_reg     <= isi_valid_next;
            check_err_reg     <= check_err_next;
            val_active_reg    <= val_active_next;
            val_sets_reg      <= val_sets_next;
            val_todo_reg      <= val_todo_next;
            val_pass_reg      <= val_pass_next;
            val_err_reg       <= val_err_next;
            ent_rd_done_reg   <= ent_rd_done_next;
            apb_run_reg       <= 1'b1;
            apb_ready_reg     <= apb_ready_next;
            apb_error_reg     <= apb_ready_next & apb_error_next;
            stat_valid_reg    <= ev_stat_valid;
            admit_reg         <= ev_admit;
            pv_clear_done_reg <= pv_clear_done_next;
            ram_wr_en_reg     <= ent_wr_issue;
            cnt_admitted_reg  <= cnt_admitted_next;
            cnt_decoded_reg   <= cnt_decoded_next;
            cnt_converged_reg <= cnt_converged_next;
            cnt_rejected_reg  <= cnt_rejected_next;
            cnt_aborted_reg   <= cnt_aborted_next;
            cnt_iters_reg     <= cnt_iters_next;
        end
    end

    // Read data, entry write and status event fields
    always @(posedge clk) begin
        apb_rdata_reg      <= apb_rdata_next;
        ram_wr_addr_reg    <= {ent_sel, ent_index};
        ram_wr_data_reg    <= s_apb_pwdata[ENT_W-1:0];
        stat_result_reg    <= ev_stat_result;
        stat_converged_reg <= ev_stat_converged;
        stat_iters_reg     <= ev_stat_iters;
    end

    // Profile contents, written only while the profile is invalid
    always @(posedge clk) begin
        if (write_code_hdr) begin
            code_hdr_reg[hdr_sel] <= s_apb_pwdata;
        end
        if (write_isi_taps & ~taps_high) begin
            isi_taps_reg[taps_sel][31:0] <= s_apb_pwdata;
        end
        if (write_isi_taps & taps_high) begin
            isi_taps_reg[taps_sel][TAPS_W-1:32] <= s_apb_pwdata;
        end
    end

    // Extra taps, written only while the profile is invalid
    integer prof_index;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (prof_index = 0; prof_index < PROFILES; prof_index = prof_index + 1) begin
                isi_extra_reg[prof_index] <= {EXTRA_W{1'b0}};
            end
        end else begin
            if (write_isi_extra & ~taps_high) begin
                isi_extra_reg[taps_sel][31:0] <= s_apb_pwdata;
            end
            if (write_isi_extra & taps_high) begin
                isi_extra_reg[taps_sel][EXTRA_W-1:32] <= s_apb_pwdata;
            end
        end
    end

    // Drop the interrupt as soon as reset is asserted, before the
    // synchronous reset reaches the status bits
    assign irq         = rst_n & irq_reg;
    assign ctrl_enable = ctrl_enable_reg & ~pv_clear_done_reg;
    assign ctrl_flush  = ctrl_flush_reg;
    assign ctrl_abort  = ctrl_abort_reg;
    assign code_valid  = code_valid_reg;
    assign isi_valid   = isi_valid_reg;

endmodule
