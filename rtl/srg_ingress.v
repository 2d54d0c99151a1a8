// Frame ingress

`include "srg_defs.vh"

module srg_ingress (
    input wire clk,
    input wire rst_n,

    input  wire        s_axis_sym_tvalid,
    output wire        s_axis_sym_tready,
    input  wire [15:0] s_axis_sym_tdata,
    input  wire        s_axis_sym_tlast,

    input  wire                   s_axis_desc_tvalid,
    output wire                   s_axis_desc_tready,
    input  wire [`SRG_DESC_W-1:0] s_axis_desc_tdata,

    input  wire                         ctrl_enable,
    input  wire                         ctrl_flush,
    input  wire                         ctrl_abort,
    input  wire [                  3:0] code_valid,
    input  wire [                  3:0] isi_valid,
    input  wire [     4*`SRG_HDR_W-1:0] code_hdr_flat,
    input  wire [    4*`SRG_TAPS_W-1:0] isi_taps_flat,
    input  wire [   4*`SRG_EXTRA_W-1:0] isi_extra_flat,
    input  wire [4*`SRG_EST_CTRL_W-1:0] isi_est_flat,
    input  wire [ `SRG_PILOT_SEQ_W-1:0] pilot_seq_cfg,
    output wire                         prof_rd_en,
    output wire [                  1:0] prof_rd_sel,
    output wire [  `SRG_ENT_ADDR_W-1:0] prof_rd_addr,
    input  wire [       `SRG_ENT_W-1:0] prof_rd_data,
    output wire                         copy_busy,
    output wire [                  1:0] copy_code_sel,
    output wire                         idle,
    output wire [       `SRG_SLOTS-1:0] slots_busy,
    output wire                         ev_admit,

    output wire [ `SRG_SLOTS*`SRG_DESC_W-1:0] slot_desc_flat,
    output wire [  `SRG_SLOTS*`SRG_HDR_W-1:0] slot_hdr_flat,
    output wire [ `SRG_SLOTS*`SRG_TAPS_W-1:0] slot_taps_flat,
    output wire [`SRG_SLOTS*`SRG_EXTRA_W-1:0] slot_extra_flat,
    output wire [             `SRG_SLOTS-1:0] slot_psk8_flat,

    output wire                      in_admit_valid,
    output wire [`SRG_SLOT_ID_W-1:0] in_admit_slot,
    output wire                      in_fill_valid,
    output wire [`SRG_SLOT_ID_W-1:0] in_fill_slot,
    output wire                      in_rej_valid,
    output wire [`SRG_SLOT_ID_W-1:0] in_rej_slot,
    output wire [    `SRG_RES_W-1:0] in_rej_result,
    input  wire                      eg_release_valid,
    input  wire [`SRG_SLOT_ID_W-1:0] eg_release_slot,

    output wire                        pilot_valid,
    output wire                        pilot_first,
    output wire                        pilot_last,
    output wire [                15:0] pilot_data,
    output wire [`SRG_PILOT_SEQ_W-1:0] pilot_seq,
    output wire [                 1:0] pilot_periods,
    output wire [                 1:0] pilot_mode,
    output wire [  `SRG_SLOT_ID_W-1:0] pilot_slot,
    output wire [                15:0] pilot_tag,
    input  wire                        est_valid,
    input  wire [  `SRG_SLOT_ID_W-1:0] est_slot,
    input  wire [                 1:0] est_mode,
    input  wire [    `SRG_TAPS*16-1:0] est_taps,
    input  wire [    `SRG_EXTRA_W-1:0] est_extra,

    input  wire [  `SRG_SLOT_ID_W-1:0] eq_slot,
    input  wire                        eq_sym_rd_en,
    input  wire [`SRG_SLOT_ADDR_W-1:0] eq_sym_rd_addr,
    output wire [`SRG_SLOT_DATA_W-1:0] eq_sym_rd_data,

    input  wire [  `SRG_SLOT_ID_W-1:0] eg_wr_slot,
    input  wire [  `SRG_SLOT_ID_W-1:0] eg_rd_slot,
    input  wire                        eg_slot_wr_en,
    input  wire [`SRG_SLOT_ADDR_W-1:0] eg_slot_wr_addr,
    input  wire [`SRG_SLOT_DATA_W-1:0] eg_slot_wr_data,
    input  wire                        eg_slot_rd_en,
    input  wire [`SRG_SLOT_ADDR_W-1:0] eg_slot_rd_addr,
    output wire [`SRG_SLOT_DATA_W-1:0] eg_slot_rd_data,

    input  wire [ `SRG_SLOT_ID_W-1:0] dec_slot,
    input  wire                       snap_rd_en,
    input  wire [`SRG_ENT_ADDR_W-1:0] snap_rd_addr,
    output wire [     `SRG_ENT_W-1:0] snap_rd_data
);

    localparam SLOTS = `SRG_SLOTS;
    localparam SLOT_W = `SRG_SLOT_ID_W;
    localparam ADDR_W = `SRG_SLOT_ADDR_W;
    localparam DATA_W = `SRG_SLOT_DATA_W;
    localparam LANE_W = 4;
    localparam QUEUE_DEPTH = 3;
    localparam QPTR_W = 2;
    localparam QCOUNT_W = 2;
    localparam DROP_W = 4;
    localparam DROP_LIMIT = (1 << DROP_W) - 1 - QUEUE_DEPTH;
    localparam KEEP_W = 33;
    localparam TAPS_KEEP_W = `SRG_TAPS * 16;
    localparam EXTRA_W = `SRG_EXTRA_W;
    localparam SNAP_DEPTH = SLOTS * `SRG_NENT_MAX;
    localparam SNAP_ADDR_W = SLOT_W + `SRG_ENT_ADDR_W;
    localparam PROF_LAT = `SRG_PROF_RD_LAT;
    localparam ENT_W = `SRG_ENT_ADDR_W;
    localparam CTRL_W = `SRG_EST_CTRL_W;
    localparam SEQ_W = `SRG_PILOT_SEQ_W;
    localparam IDX_W = ADDR_W + LANE_W;
    localparam WORDS_W = 11;
    localparam BITS_W = WORDS_W + 5;
    localparam PRODUCT_W = BITS_W + 17;
    localparam COUNT_W = PRODUCT_W - 17;
    localparam PSK8_LAT = 3;

    `include "srg_slot_entry.vh"

    genvar s;
    integer                   i;

    // Descriptor fields
    wire    [            1:0] desc_code;
    wire    [            1:0] desc_isi;
    wire    [ `SRG_HDR_W-1:0] desc_hdr;
    wire    [`SRG_TAPS_W-1:0] desc_taps;
    wire    [    EXTRA_W-1:0] desc_extra;
    wire    [     CTRL_W-1:0] desc_est;
    wire    [     KEEP_W-1:0] desc_keep;
    wire                      desc_code_bad;
    wire                      desc_isi_bad;
    wire                      desc_bad;
    wire    [        ENT_W:0] desc_nent;

    assign desc_code = s_axis_desc_tdata[`SRG_DESC_CODE];
    assign desc_isi = s_axis_desc_tdata[`SRG_DESC_ISI];
    assign desc_hdr = code_hdr_flat[desc_code*`SRG_HDR_W+:`SRG_HDR_W];
    assign desc_taps = isi_taps_flat[desc_isi*`SRG_TAPS_W+:`SRG_TAPS_W];
    assign desc_extra = isi_extra_flat[desc_isi*EXTRA_W+:EXTRA_W];
    assign desc_est = isi_est_flat[desc_isi*CTRL_W+:CTRL_W];
    assign desc_code_bad = ~code_valid[desc_code];
    assign desc_isi_bad = ~isi_valid[desc_isi];
    assign desc_bad = desc_code_bad | desc_isi_bad;
    assign desc_nent = desc_hdr[`SRG_HDR_NENT] - 1'b1;

    assign desc_keep = {
        s_axis_desc_tdata[`SRG_DESC_INNER],
        s_axis_desc_tdata[`SRG_DESC_OUTER],
        s_axis_desc_tdata[`SRG_DESC_SCALE],
        s_axis_desc_tdata[`SRG_DESC_ISI],
        s_axis_desc_tdata[`SRG_DESC_CODE],
        s_axis_desc_tdata[`SRG_DESC_TAG]
    };

    // Slot and queue state
    reg  [      SLOTS-1:0] busy_reg;
    reg  [      SLOTS-1:0] busy_next;
    reg  [     SLOT_W-1:0] alloc_reg;
    reg  [     SLOT_W-1:0] alloc_next;

    reg  [     SLOT_W-1:0] queue_slot_reg       [0:QUEUE_DEPTH-1];
    reg  [     SLOT_W-1:0] queue_slot_next      [0:QUEUE_DEPTH-1];
    reg  [QUEUE_DEPTH-1:0] queue_drop_reg;
    reg  [QUEUE_DEPTH-1:0] queue_drop_next;
    reg  [     QPTR_W-1:0] queue_rd_reg;
    reg  [     QPTR_W-1:0] queue_rd_next;
    reg  [     QPTR_W-1:0] queue_wr_reg;
    reg  [     QPTR_W-1:0] queue_wr_next;
    reg  [   QCOUNT_W-1:0] queue_count_reg;
    reg  [   QCOUNT_W-1:0] queue_count_next;
    reg  [     DROP_W-1:0] drop_count_reg;
    reg  [     DROP_W-1:0] drop_count_next;

    // Head frame position
    reg  [     ADDR_W-1:0] head_word_reg;
    reg  [     ADDR_W-1:0] head_word_next;
    reg  [     LANE_W-1:0] head_lane_reg;
    reg  [     LANE_W-1:0] head_lane_next;
    reg                    head_long_reg;
    reg                    head_long_next;

    // Sample word assembly and write
    reg  [     DATA_W-1:0] word_reg;
    reg                    word_wr_reg;
    reg                    word_wr_next;
    reg  [     SLOT_W-1:0] word_slot_reg;
    reg  [     SLOT_W-1:0] word_slot_next;
    reg  [     ADDR_W-1:0] word_addr_reg;
    reg  [     ADDR_W-1:0] word_addr_next;

    // Hand-offs waiting to go out
    reg                    fill_pend_reg;
    reg                    fill_pend_next;
    reg  [     SLOT_W-1:0] fill_slot_reg;
    reg  [     SLOT_W-1:0] fill_slot_next;
    reg  [      SLOTS-1:0] rej_pend_reg;
    reg  [      SLOTS-1:0] rej_pend_next;
    reg  [ `SRG_RES_W-1:0] rej_res_reg          [      0:SLOTS-1];
    reg  [ `SRG_RES_W-1:0] rej_res_next         [      0:SLOTS-1];

    // Profile copy
    reg                    copy_run_reg;
    reg                    copy_run_next;
    reg  [     SLOT_W-1:0] copy_slot_reg;
    reg  [     SLOT_W-1:0] copy_slot_next;
    reg  [            1:0] copy_code_reg;
    reg  [            1:0] copy_code_next;
    reg  [      ENT_W-1:0] copy_addr_reg;
    reg  [      ENT_W-1:0] copy_addr_next;
    reg  [      ENT_W-1:0] copy_last_reg;
    reg  [      ENT_W-1:0] copy_last_next;
    reg  [   PROF_LAT-1:0] copy_pipe_valid_reg;
    reg  [   PROF_LAT-1:0] copy_pipe_valid_next;
    reg  [      ENT_W-1:0] copy_pipe_addr_reg   [   0:PROF_LAT-1];

    // Snapshots
    reg  [     KEEP_W-1:0] snap_desc_reg        [      0:SLOTS-1];
    reg  [ `SRG_HDR_W-1:0] snap_hdr_reg         [      0:SLOTS-1];
    reg  [TAPS_KEEP_W-1:0] snap_taps_reg        [      0:SLOTS-1];
    reg  [    EXTRA_W-1:0] snap_extra_reg       [      0:SLOTS-1];
    reg  [     CTRL_W-1:0] snap_est_reg         [      0:SLOTS-1];
    reg  [      SEQ_W-1:0] snap_seq_reg         [      0:SLOTS-1];
    reg  [      SLOTS-1:0] snap_psk8_reg;
    reg  [      IDX_W-1:0] psk8_last_reg        [      0:SLOTS-1];

    // Descriptor acceptance
    wire                   alloc_busy;
    wire                   copy_active;
    wire                   queue_full;
    wire                   drop_room;
    wire                   desc_fire;
    wire                   copy_start;

    assign alloc_busy = busy_reg[slot_entry(alloc_reg)];
    assign copy_active = copy_run_reg | (|copy_pipe_valid_reg);
    assign queue_full = (queue_count_reg == QUEUE_DEPTH);
    assign drop_room = (drop_count_reg <= DROP_LIMIT);
    assign s_axis_desc_tready = ctrl_enable & ~ctrl_flush & ~ctrl_abort & ~alloc_busy & ~copy_active & ~queue_full & drop_room;
    assign desc_fire = s_axis_desc_tvalid & s_axis_desc_tready;
    assign copy_start = desc_fire & ~desc_bad;

    assign in_admit_valid = desc_fire;
    assign in_admit_slot = alloc_reg;
    assign ev_admit = desc_fire;

    // Sample acceptance
    wire              head_valid;
    wire [SLOT_W-1:0] head_slot;
    wire [       6:0] head_nb;
    wire [       3:0] head_zdiv;
    wire [      10:0] head_words;
    wire              head_drop;
    wire              head_pilot;
    wire              sym_fire;
    wire              sym_head;
    wire              sym_pilot;
    wire              sym_store;
    wire              frame_end;
    wire              head_psk8;
    wire              head_end_qpsk;
    wire              head_end_psk8;
    wire              head_end;

    // The frame length comes from the header snapshot of the head slot, so
    // the multiply sits behind registers and off the descriptor port. A QPSK
    // frame ends at sample S - 1 = 16 NB ZDIV - 1, an 8PSK frame at the
    // sample that its slot's count register names (8PSK symbol count below).
    assign head_valid = (queue_count_reg != 0);
    assign head_slot = queue_slot_reg[slot_entry(queue_rd_reg)];
    assign head_nb = snap_hdr_reg[slot_entry(head_slot)][`SRG_HDR_NB];
    assign head_zdiv = snap_hdr_reg[slot_entry(head_slot)][`SRG_HDR_ZDIV];
    assign head_words = head_nb * head_zdiv;
    assign head_drop = queue_drop_reg[slot_entry(queue_rd_reg)] | head_long_reg;
    assign s_axis_sym_tready = ((drop_count_reg != 0) | head_valid) & ~ctrl_abort;
    assign sym_fire = s_axis_sym_tvalid & s_axis_sym_tready;
    assign sym_head = sym_fire & (drop_count_reg == 0) & ~head_drop;
    assign sym_pilot = sym_head & head_pilot;
    assign sym_store = sym_head & ~head_pilot;
    assign frame_end = sym_fire & (drop_count_reg == 0) & s_axis_sym_tlast;
    assign head_end_qpsk = ({{(11 - ADDR_W) {1'b0}}, head_word_reg} == head_words - 1'b1) & (&head_lane_reg);
    assign head_end_psk8 = ({head_word_reg, head_lane_reg} == psk8_last_reg[slot_entry(head_slot)]);
    assign head_psk8 = snap_psk8_reg[slot_entry(head_slot)];
    assign head_end = head_psk8 ? head_end_psk8 : head_end_qpsk;

    // Queue, slots and sample flow
    always @(*) begin
        busy_next        = busy_reg;
        alloc_next       = alloc_reg;
        queue_rd_next    = queue_rd_reg;
        queue_wr_next    = queue_wr_reg;
        queue_count_next = queue_count_reg;
        queue_drop_next  = queue_drop_reg;
        drop_count_next  = drop_count_reg;
        head_word_next   = head_word_reg;
        head_lane_next   = head_lane_reg;
        head_long_next   = head_long_reg;
        word_wr_next     = 1'b0;
        word_slot_next   = word_slot_reg;
        word_addr_next   = word_addr_reg;
        fill_pend_next   = fill_pend_reg;
        fill_slot_next   = fill_slot_reg;
        rej_pend_next    = rej_pend_reg;
        for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
            queue_slot_next[i] = queue_slot_reg[i];
        end
        for (i = 0; i < SLOTS; i = i + 1) begin
            rej_res_next[i] = rej_res_reg[i];
        end

        // Free a released slot
        if (eg_release_valid) begin
            busy_next[eg_release_slot] = 1'b0;
        end

        // Send one waiting rejection
        if (in_rej_valid) begin
            rej_pend_next[in_rej_slot] = 1'b0;
        end

        // Send the fill once the copy is over
        if (in_fill_valid) begin
            fill_pend_next = 1'b0;
        end

        // Drop a sample owed to an aborted frame
        if (sym_fire & (drop_count_reg != 0) & s_axis_sym_tlast) begin
            drop_count_next = drop_count_reg - 1'b1;
        end

        // Drop a sample of a rejected head frame
        if (sym_fire & (drop_count_reg == 0) & head_drop & s_axis_sym_tlast) begin
            queue_rd_next    = (queue_rd_reg == QUEUE_DEPTH - 1) ? {QPTR_W{1'b0}} : queue_rd_reg + 1'b1;
            queue_count_next = queue_count_reg - 1'b1;
            head_long_next = 1'b0;
        end

        // End a frame whose tlast comes in its preamble
        if (sym_pilot & s_axis_sym_tlast) begin
            queue_rd_next            = (queue_rd_reg == QUEUE_DEPTH - 1) ? {QPTR_W{1'b0}} : queue_rd_reg + 1'b1;
            queue_count_next = queue_count_reg - 1'b1;
            rej_pend_next[head_slot] = 1'b1;
            rej_res_next[head_slot] = `SRG_RES_SHORT;
        end

        // Store a data sample of the head frame
        if (sym_store) begin
            word_slot_next = head_slot;
            word_addr_next = head_word_reg;
            head_lane_next = head_lane_reg + 1'b1;
            if (&head_lane_reg) begin
                head_word_next = head_word_reg + 1'b1;
                word_wr_next   = 1'b1;
            end
            if (s_axis_sym_tlast) begin
                queue_rd_next    = (queue_rd_reg == QUEUE_DEPTH - 1) ? {QPTR_W{1'b0}} : queue_rd_reg + 1'b1;
                queue_count_next = queue_count_reg - 1'b1;
                head_word_next = {ADDR_W{1'b0}};
                head_lane_next = {LANE_W{1'b0}};
                if (head_end) begin
                    // Write the last word, which holds fewer than 16
                    // samples when an 8PSK frame's S is not a multiple of
                    // 16. A QPSK frame ends on lane 15, where the write is
                    // already set.
                    word_wr_next   = 1'b1;
                    fill_pend_next = 1'b1;
                    fill_slot_next = head_slot;
                end else begin
                    word_wr_next             = 1'b0;
                    rej_pend_next[head_slot] = 1'b1;
                    rej_res_next[head_slot]  = `SRG_RES_SHORT;
                end
            end else if (head_end) begin
                head_long_next           = 1'b1;
                head_word_next           = {ADDR_W{1'b0}};
                head_lane_next           = {LANE_W{1'b0}};
                word_wr_next             = 1'b0;
                rej_pend_next[head_slot] = 1'b1;
                rej_res_next[head_slot]  = `SRG_RES_LONG;
            end
        end

        // Take a descriptor into the next slot
        if (desc_fire) begin
            busy_next[alloc_reg] = 1'b1;
            alloc_next = (alloc_reg == SLOTS - 1) ? {SLOT_W{1'b0}} : alloc_reg + 1'b1;
            queue_slot_next[queue_wr_reg] = alloc_reg;
            queue_drop_next[queue_wr_reg] = desc_bad;
            queue_wr_next = (queue_wr_reg == QUEUE_DEPTH - 1) ? {QPTR_W{1'b0}} : queue_wr_reg + 1'b1;
            queue_count_next = queue_count_next + 1'b1;
            if (desc_bad) begin
                rej_pend_next[alloc_reg] = 1'b1;
                rej_res_next[alloc_reg]  = desc_code_bad ? `SRG_RES_BAD_CODE : `SRG_RES_BAD_ISI;
            end
        end

        // Abort every frame held here
        //
        // The owed sample frames move to the drop count. Both ready outputs
        // are low in this cycle, so no sample or descriptor moves with it.
        if (ctrl_abort) begin
            drop_count_next  = drop_count_reg + {{(DROP_W - QCOUNT_W) {1'b0}}, queue_count_reg};
            queue_count_next = {QCOUNT_W{1'b0}};
            queue_rd_next    = queue_wr_next;
            head_word_next   = {ADDR_W{1'b0}};
            head_lane_next   = {LANE_W{1'b0}};
            head_long_next   = 1'b0;
            word_wr_next     = 1'b0;
            fill_pend_next   = 1'b0;
            rej_pend_next    = {SLOTS{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg        <= {SLOTS{1'b0}};
            alloc_reg       <= {SLOT_W{1'b0}};
            queue_rd_reg    <= {QPTR_W{1'b0}};
            queue_wr_reg    <= {QPTR_W{1'b0}};
            queue_count_reg <= {QCOUNT_W{1'b0}};
            drop_count_reg  <= {DROP_W{1'b0}};
            head_word_reg   <= {ADDR_W{1'b0}};
            head_lane_reg   <= {LANE_W{1'b0}};
            head_long_reg   <= 1'b0;
            word_wr_reg     <= 1'b0;
            fill_pend_reg   <= 1'b0;
            rej_pend_reg    <= {SLOTS{1'b0}};
        end else begin
            busy_reg        <= busy_next;
            alloc_reg       <= alloc_next;
            queue_rd_reg    <= queue_rd_next;
            queue_wr_reg    <= queue_wr_next;
            queue_count_reg <= queue_count_next;
            drop_count_reg  <= drop_count_next;
            head_word_reg   <= head_word_next;
            head_lane_reg   <= head_lane_next;
            head_long_reg   <= head_long_next;
            word_wr_reg     <= word_wr_next;
            fill_pend_reg   <= fill_pend_next;
            rej_pend_reg    <= rej_pend_next;
        end
    end

    // Queue entries, positions and results need no reset
    always @(posedge clk) begin
        for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
            queue_slot_reg[i] <= queue_slot_next[i];
        end
        for (i = 0; i < SLOTS; i = i + 1) begin
            rej_res_reg[i] <= rej_res_next[i];
        end
        queue_drop_reg <= queue_drop_next;
        word_slot_reg  <= word_slot_next;
        word_addr_reg  <= word_addr_next;
        fill_slot_reg  <= fill_slot_next;
    end

    // Place a sample in the word
    //
    // The last sample of an 8PSK frame also clears the lanes above it, so the
    // partial last word holds zeros after sample S - 1. The equalizer never
    // reads them. The clear takes the 8PSK end alone, so a QPSK frame, which
    // ends on lane 15, fills its words as before.
    wire psk8_clear;

    assign psk8_clear = sym_store & head_psk8 & head_end_psk8;

    always @(posedge clk) begin
        if (sym_store & (head_lane_reg == 0)) begin
            word_reg[15:0] <= s_axis_sym_tdata;
        end
    end

    generate
        for (s = 1; s < `SRG_SYMS_PER_WORD; s = s + 1) begin : g_lane
            always @(posedge clk) begin
                if (sym_store & (head_lane_reg == s)) begin
                    word_reg[s*16+:16] <= s_axis_sym_tdata;
                end else if (psk8_clear & (head_lane_reg < s)) begin
                    word_reg[s*16+:16] <= 16'd0;
                end
            end
        end
    endgenerate

    // Preamble of the head frame
    wire              hold_valid;
    wire [SLOT_W-1:0] hold_slot;

    srg_preamble u_preamble (
        .clk          (clk),
        .rst_n        (rst_n),
        .abort        (ctrl_abort),
        .head_take    (sym_head),
        .head_end     (frame_end),
        .head_data    (s_axis_sym_tdata),
        .head_slot    (head_slot),
        .head_ctrl    (snap_est_reg[slot_entry(head_slot)]),
        .head_seq     (snap_seq_reg[slot_entry(head_slot)]),
        .head_tag     (snap_desc_reg[slot_entry(head_slot)][15:0]),
        .head_pilot   (head_pilot),
        .est_valid    (est_valid),
        .hold_valid   (hold_valid),
        .hold_slot    (hold_slot),
        .pilot_valid  (pilot_valid),
        .pilot_first  (pilot_first),
        .pilot_last   (pilot_last),
        .pilot_data   (pilot_data),
        .pilot_seq    (pilot_seq),
        .pilot_periods(pilot_periods),
        .pilot_mode   (pilot_mode),
        .pilot_slot   (pilot_slot),
        .pilot_tag    (pilot_tag)
    );

    // Rejections and fills
    //
    // A slot whose estimate is still owed keeps its fill and rejection until
    // the estimate is written or dropped. The write then never reaches a
    // later frame in the same slot.
    reg [SLOT_W-1:0] rej_slot;
    reg [ SLOTS-1:0] rej_ready;

    always @(*) begin
        for (i = 0; i < SLOTS; i = i + 1) begin
            rej_ready[i] = rej_pend_reg[i] & ~(hold_valid & (hold_slot == i[SLOT_W-1:0]));
        end
        rej_slot = {SLOT_W{1'b0}};
        for (i = SLOTS - 1; i >= 0; i = i - 1) begin
            if (rej_ready[i]) begin
                rej_slot = i[SLOT_W-1:0];
            end
        end
    end

    assign in_rej_valid  = (|rej_ready) & ~ctrl_abort;
    assign in_rej_slot   = rej_slot;
    assign in_rej_result = rej_res_reg[slot_entry(rej_slot)];

    // The fill waits while the profile copy of its slot is still running.
    wire fill_held;

    assign fill_held     = (copy_active & (copy_slot_reg == fill_slot_reg)) | (hold_valid & (hold_slot == fill_slot_reg));
    assign in_fill_valid = fill_pend_reg & ~fill_held & ~ctrl_abort;
    assign in_fill_slot = fill_slot_reg;

    assign slots_busy = busy_reg;
    assign idle = ~(|busy_reg) & ~head_valid & (drop_count_reg == 0);

    // Profile copy control
    always @(*) begin
        copy_run_next  = copy_run_reg;
        copy_slot_next = copy_slot_reg;
        copy_code_next = copy_code_reg;
        copy_addr_next = copy_addr_reg;
        copy_last_next = copy_last_reg;

        // Step through the entries
        if (copy_run_reg) begin
            copy_addr_next = copy_addr_reg + 1'b1;
            if (copy_addr_reg == copy_last_reg) begin
                copy_run_next = 1'b0;
            end
        end

        // Start the copy of an accepted frame
        if (copy_start) begin
            copy_run_next  = 1'b1;
            copy_slot_next = alloc_reg;
            copy_code_next = desc_code;
            copy_addr_next = {ENT_W{1'b0}};
            copy_last_next = desc_nent[ENT_W-1:0];
        end

        // Follow the reads through the profile port
        copy_pipe_valid_next[0] = copy_run_reg;
        for (i = 1; i < PROF_LAT; i = i + 1) begin
            copy_pipe_valid_next[i] = copy_pipe_valid_reg[i-1];
        end

        // Stop the copy of an aborted frame
        if (ctrl_abort) begin
            copy_run_next        = 1'b0;
            copy_pipe_valid_next = {PROF_LAT{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            copy_run_reg        <= 1'b0;
            copy_pipe_valid_reg <= {PROF_LAT{1'b0}};
        end else begin
            copy_run_reg        <= copy_run_next;
            copy_pipe_valid_reg <= copy_pipe_valid_next;
        end
    end

    always @(posedge clk) begin
        copy_slot_reg         <= copy_slot_next;
        copy_code_reg         <= copy_code_next;
        copy_addr_reg         <= copy_addr_next;
        copy_last_reg         <= copy_last_next;
        copy_pipe_addr_reg[0] <= copy_addr_reg;
        for (i = 1; i < PROF_LAT; i = i + 1) begin
            copy_pipe_addr_reg[i] <= copy_pipe_addr_reg[i-1];
        end
    end

    // The copy shows from the cycle after acceptance. In the acceptance cycle
    // the registers hold every clearing write on ev_admit, so the descriptor
    // fields stay off the PREADY path.
    assign copy_busy     = copy_active;
    assign copy_code_sel = copy_code_reg;
    assign prof_rd_en    = copy_run_reg;
    assign prof_rd_sel   = copy_code_reg;
    assign prof_rd_addr  = copy_addr_reg;

    // Snapshot entry store
    wire                   snap_wr_en;
    wire [SNAP_ADDR_W-1:0] snap_wr_addr;
    wire [SNAP_ADDR_W-1:0] snap_rd_addr_full;

    assign snap_wr_en        = copy_pipe_valid_reg[PROF_LAT-1];
    assign snap_wr_addr      = {copy_slot_reg, copy_pipe_addr_reg[PROF_LAT-1]};
    assign snap_rd_addr_full = {dec_slot, snap_rd_addr};

    srg_ram_1r1w #(
        .DEPTH(SNAP_DEPTH),
        .WIDTH(`SRG_ENT_W)
    ) u_snap_ram (
        .clk    (clk),
        .rd_en  (snap_rd_en),
        .rd_addr(snap_rd_addr_full),
        .rd_data(snap_rd_data),
        .wr_en  (snap_wr_en),
        .wr_addr(snap_wr_addr),
        .wr_data(prof_rd_data)
    );

    // Estimate writes, only while the frame still holds its slot here
    wire est_taps_wr;
    wire est_extra_wr;

    assign est_taps_wr  = est_valid & hold_valid & ((est_mode == `SRG_EST_MAIN) | (est_mode == `SRG_EST_ALL));
    assign est_extra_wr = est_valid & hold_valid & (est_mode == `SRG_EST_ALL);

    // Descriptor, header, taps, extra taps and estimation snapshots
    always @(posedge clk) begin
        if (desc_fire) begin
            snap_desc_reg[alloc_reg]  <= desc_keep;
            snap_hdr_reg[alloc_reg]   <= desc_hdr;
            snap_taps_reg[alloc_reg]  <= desc_taps[TAPS_KEEP_W-1:0];
            snap_extra_reg[alloc_reg] <= desc_extra;
            snap_est_reg[alloc_reg]   <= desc_est;
            snap_seq_reg[alloc_reg]   <= pilot_seq_cfg;
        end
        if (est_taps_wr) begin
            snap_taps_reg[est_slot] <= est_taps;
        end
        if (est_extra_wr) begin
            snap_extra_reg[est_slot] <= est_extra;
        end
    end

    // Modulation snapshot, reset to QPSK so that the equalizer's mode input
    // is known before the first frame
    always @(posedge clk) begin
        if (!rst_n) begin
            snap_psk8_reg <= {SLOTS{`SRG_MOD_QPSK}};
        end else if (desc_fire) begin
            snap_psk8_reg[alloc_reg] <= desc_est[`SRG_EST_MOD];
        end
    end

    assign slot_psk8_flat = snap_psk8_reg;

    // 8PSK symbol count
    //
    // S = ceil(N / 3) is computed as ((N + 2) * 43691) >> 17, which holds for
    // every N a multiple of 32 up to 16,384, in three stages after the
    // acceptance of an 8PSK descriptor: the words NB x ZDIV from the header
    // snapshot, the product by the constant, and the last sample S - 1 into
    // the slot's count register. The stages keep the multiplies off the
    // descriptor port and off the sample path. The register is ready from the
    // fourth cycle after acceptance. Until then at most three data samples
    // (0 to 2) of the frame have arrived, and the register holds all ones
    // after reset or the last sample of an earlier 8PSK frame, at least 21
    // since N is at least 64, so no early sample matches it.
    reg  [ PSK8_LAT-1:0] psk8_pipe_valid_reg;
    reg  [   SLOT_W-1:0] psk8_pipe_slot_reg  [0:PSK8_LAT-1];
    reg  [  WORDS_W-1:0] psk8_words_reg;
    reg  [  COUNT_W-1:0] psk8_count_reg;
    wire [ `SRG_HDR_W-1:0] psk8_hdr;
    wire [  WORDS_W-1:0] psk8_words;
    wire [   BITS_W-1:0] psk8_bits;
    wire [PRODUCT_W-1:0] psk8_product;
    wire [  COUNT_W-1:0] psk8_last;

    assign psk8_hdr = snap_hdr_reg[slot_entry(psk8_pipe_slot_reg[0])];
    assign psk8_words = psk8_hdr[`SRG_HDR_NB] * psk8_hdr[`SRG_HDR_ZDIV];
    assign psk8_bits = {psk8_words_reg, 5'd0} + {{(BITS_W - 2) {1'b0}}, 2'd2};
    assign psk8_product = {{(PRODUCT_W - BITS_W) {1'b0}}, psk8_bits} * 17'd43691;
    assign psk8_last = psk8_count_reg - 1'b1;

    always @(posedge clk) begin
        if (!rst_n) begin
            psk8_pipe_valid_reg <= {PSK8_LAT{1'b0}};
        end else begin
            psk8_pipe_valid_reg <= {
                psk8_pipe_valid_reg[PSK8_LAT-2:0], desc_fire & desc_est[`SRG_EST_MOD]
            };
        end
    end

    always @(posedge clk) begin
        psk8_pipe_slot_reg[0] <= alloc_reg;
        for (i = 1; i < PSK8_LAT; i = i + 1) begin
            psk8_pipe_slot_reg[i] <= psk8_pipe_slot_reg[i-1];
        end
        psk8_words_reg <= psk8_words;
        psk8_count_reg <= psk8_product[17+:COUNT_W];
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < SLOTS; i = i + 1) begin
                psk8_last_reg[i] <= {IDX_W{1'b1}};
            end
        end else if (psk8_pipe_valid_reg[PSK8_LAT-1]) begin
            psk8_last_reg[slot_entry(psk8_pipe_slot_reg[PSK8_LAT-1])] <= psk8_last[IDX_W-1:0];
        end
    end

    generate
        for (s = 0; s < SLOTS; s = s + 1) begin : g_snap
            wire [KEEP_W-1:0] keep;

            assign keep = snap_desc_reg[s];

            assign slot_desc_flat[s*`SRG_DESC_W+:`SRG_DESC_W] = {
                26'd0,
                keep[32:31],
                1'b0,
                keep[30:28],
                keep[27:20],
                2'd0,
                keep[19:18],
                2'd0,
                keep[17:0]
            };
            assign slot_hdr_flat[s*`SRG_HDR_W+:`SRG_HDR_W] = snap_hdr_reg[s];
            assign slot_extra_flat[s*EXTRA_W+:EXTRA_W] = snap_extra_reg[s];
            if (TAPS_KEEP_W < `SRG_TAPS_W) begin : g_taps_pad
                assign slot_taps_flat[s*`SRG_TAPS_W+:`SRG_TAPS_W] = {
                    {(`SRG_TAPS_W - TAPS_KEEP_W) {1'b0}}, snap_taps_reg[s]
                };
            end else begin : g_taps
                assign slot_taps_flat[s*`SRG_TAPS_W+:`SRG_TAPS_W] = snap_taps_reg[s];
            end
        end
    endgenerate

    // Slot RAM ports
    //
    // Each slot has one owner at a time, so at most one request reaches a
    // RAM in a cycle. The order below only settles a broken hand-off.
    wire [SLOTS*DATA_W-1:0] slot_rd_data;
    reg                     eq_rd_pend_reg;
    reg  [      SLOT_W-1:0] eq_rd_slot_reg;
    reg                     eg_rd_pend_reg;
    reg  [      SLOT_W-1:0] eg_rd_slot_reg;
    reg  [      DATA_W-1:0] eq_rd_data_reg;
    reg  [      DATA_W-1:0] eg_rd_data_reg;

    generate
        for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
            wire              in_wr;
            wire              eg_wr;
            wire              eg_rd;
            wire              eq_rd;
            wire              ram_en;
            wire              ram_we;
            wire [ADDR_W-1:0] ram_addr;
            wire [DATA_W-1:0] ram_wdata;

            assign in_wr = word_wr_reg & (word_slot_reg == s);
            assign eg_wr = eg_slot_wr_en & (eg_wr_slot == s);
            assign eg_rd = eg_slot_rd_en & (eg_rd_slot == s);
            assign eq_rd = eq_sym_rd_en & (eq_slot == s);
            assign ram_en = in_wr | eg_wr | eg_rd | eq_rd;
            assign ram_we = in_wr | eg_wr;
            assign ram_addr  = in_wr ? word_addr_reg : eg_wr ? eg_slot_wr_addr : eg_rd ? eg_slot_rd_addr : eq_sym_rd_addr;
            assign ram_wdata = in_wr ? word_reg : eg_slot_wr_data;

            srg_ram_1p #(
                .DEPTH(`SRG_SLOT_WORDS),
                .WIDTH(DATA_W)
            ) u_slot_ram (
                .clk  (clk),
                .en   (ram_en),
                .we   (ram_we),
                .addr (ram_addr),
                .wdata(ram_wdata),
                .rdata(slot_rd_data[s*DATA_W +: DATA_W])
            );
        end
    endgenerate

    // Register the selected read word, two cycles in all
    always @(posedge clk) begin
        if (!rst_n) begin
            eq_rd_pend_reg <= 1'b0;
            eg_rd_pend_reg <= 1'b0;
        end else begin
            eq_rd_pend_reg <= eq_sym_rd_en;
            eg_rd_pend_reg <= eg_slot_rd_en;
        end
    end

    // Hold each read word until the next read of its port, which egress
    // relies on while it sends the eight bits words of one slot word.
    always @(posedge clk) begin
        eq_rd_slot_reg <= eq_slot;
        eg_rd_slot_reg <= eg_rd_slot;
        if (eq_rd_pend_reg) begin
            eq_rd_data_reg <= slot_rd_data[slot_entry(eq_rd_slot_reg)*DATA_W+:DATA_W];
        end
        if (eg_rd_pend_reg) begin
            eg_rd_data_reg <= slot_rd_data[slot_entry(eg_rd_slot_reg)*DATA_W+:DATA_W];
        end
    end

    assign eq_sym_rd_data  = eq_rd_data_reg;
    assign eg_slot_rd_data = eg_rd_data_reg;

endmodule
