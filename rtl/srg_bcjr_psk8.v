// Equalizer pass control for 8PSK frames

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_bcjr_psk8 (
    input wire clk,
    input wire rst_n,

    input  wire                                   eq_start,
    input  wire                                   eq_abort,
    output wire                                   eq_done,
    output wire                                   eq_busy,
    input  wire                                   first_pass,
    input  wire [`SRG_EQ_NB_W+`SRG_EQ_ZDIV_W-1:0] words,
    input  wire [`SRG_EQ_NB_W+`SRG_EQ_ZDIV_W-1:0] written,

    output wire [`SRG_SLOT_ADDR_W:0] sym_request,

    output wire [  `SRG_XC_ADDR_W:0] xe_request,
    input  wire [`SRG_XC_DATA_W-1:0] xe_rd_data,

    output wire table_start,
    input  wire table_done,
    output wire fwd_clear,

    output wire [                   `SRG_EQ_STREAMS*`SRG_EQ_SAMPLE_W-1:0] m_sample,
    output wire [                    `SRG_EQ_STREAMS*`SRG_EQ_PRIOR_W-1:0] m_prior,
    output wire [                      `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0] m_tag,
    output wire [`SRG_EQ_STREAMS*`SRG_PSK8_CANCEL_TAPS*`SRG_EQ_EXT_W-1:0] m_context,
    output wire [                                    `SRG_EQ_STREAMS-1:0] sample_load,
    input  wire [                   `SRG_EQ_STREAMS*`SRG_SLOT_DATA_W-1:0] sample_words,
    output wire [                     `SRG_EQ_STREAMS*`SRG_XC_DATA_W-1:0] low_next_words,
    input  wire [                     `SRG_EQ_STREAMS*`SRG_XC_DATA_W-1:0] low_words,
    output wire                                                           copy_load,
    output wire [                                 3*`SRG_XC_DATA_W/2-1:0] copy_next,
    input  wire [                                 3*`SRG_XC_DATA_W/2-1:0] copy,
    output wire [                                                    1:0] handoff_write,
    output wire [                                                    1:0] handoff_entry,
    output wire [    2*3*(`SRG_ISI_MEM+`SRG_EXTRA_TAPS)*`SRG_XCODE_W-1:0] handoff_data,
    input  wire [    4*3*(`SRG_ISI_MEM+`SRG_EXTRA_TAPS)*`SRG_XCODE_W-1:0] handoff_entries,

    input  wire [                     1:0] llr_valid,
    input  wire [2*`SRG_EQ_TAG_WORD_W-1:0] llr_word,
    input  wire [                 2*4-1:0] llr_offset,
    input  wire [     2*`SRG_EQ_EXT_W-1:0] llr_ext,
    output wire [                     1:0] gather_take,
    output wire [    2*`SRG_XC_DATA_W-1:0] gather_next,
    input  wire [    2*`SRG_XC_DATA_W-1:0] gather,
    output wire [                     1:0] pending_load,
    output wire [2*`SRG_EQ_TAG_WORD_W-1:0] pending_addr,
    output wire [    2*`SRG_XC_DATA_W-1:0] pending_data
);

    localparam STREAMS = `SRG_EQ_STREAMS;
    localparam TAG_W = `SRG_EQ_TAG_W;
    localparam WORD_W = `SRG_EQ_TAG_WORD_W;
    localparam SAMPLE_W = `SRG_EQ_SAMPLE_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam EXT_W = `SRG_EQ_EXT_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam SLOT_W = `SRG_SLOT_DATA_W;
    localparam SLOT_ADDR_W = `SRG_SLOT_ADDR_W;
    localparam XC_W = `SRG_XC_DATA_W;
    localparam CODES = `SRG_XC_LLRS;
    localparam SLOT_LAT = `SRG_SLOT_RD_LAT;
    localparam XC_LAT = `SRG_XC_RD_LAT;
    localparam RD_LAT = (SLOT_LAT > XC_LAT) ? SLOT_LAT : XC_LAT;
    localparam FETCH_DEPTH = RD_LAT + 1;
    localparam COUNT_W = `SRG_EQ_NB_W + `SRG_EQ_ZDIV_W;
    localparam BIT_W = COUNT_W + 5;
    localparam SYM_W = COUNT_W + 4;
    localparam GROUP_W = SYM_W - 4;
    localparam WIN_W = SYM_W - 7;
    localparam PRODUCT_W = BIT_W + 17;
    localparam CYCLE_W = 9;
    localparam PERIOD = `SRG_PSK8_PERIOD;
    localparam LOWER = 3 * (`SRG_ISI_MEM + `SRG_EXTRA_TAPS);
    localparam LOWER_W = LOWER * CODE_W;
    localparam BUFFER_W = LOWER_W + 2 * XC_W + 2 * CODE_W;
    localparam CONTEXT_W = `SRG_PSK8_CANCEL_TAPS * `SRG_EQ_EXT_W;
    localparam CANCEL_SYMBOLS = `SRG_PSK8_CANCEL_TAPS;
    localparam [GROUP_W-1:0] GROUP_EIGHT = 8;
    localparam RUN_TAIL = 4 * (STREAMS - 1) + 4 + FETCH_DEPTH;

    // Code of a pad position, LAMBDA_D index 15 with sign 0
    localparam [CODE_W-1:0] PAD_CODE = 5'd15;
    localparam [XC_W-1:0] PAD_WORD = {CODES{PAD_CODE}};

    // Pass states
    localparam STATE_W = 2;
    localparam STATE_IDLE = 2'd0;
    localparam STATE_TABLE = 2'd1;
    localparam STATE_RUN = 2'd2;
    localparam STATE_DRAIN = 2'd3;

    // Fields of the group information
    localparam INFO_VALID = 0;
    localparam INFO_WINDOW = 1;
    localparam INFO_FIRST = 2;
    localparam INFO_BANK = 3;
    localparam INFO_REUSE = 4;
    localparam INFO_COPY = 5;
    localparam INFO_CAPTURE = 6;
    localparam INFO_HANDOFF = 7;
    localparam INFO_HIGH_PAD = 8;
    localparam INFO_LOWER = 9;
    localparam INFO_ENTRY = 10;
    localparam INFO_GROUP = 11;
    localparam INFO_W = INFO_GROUP + GROUP_W;

    genvar k;
    genvar i;

    // Pass state
    reg  [  STATE_W-1:0] state_reg;
    reg  [  STATE_W-1:0] state_next;
    reg  [    SYM_W-1:0] symbols_reg;
    reg  [  GROUP_W-1:0] last_group_reg;
    reg  [          3:0] last_step_reg;
    reg  [    WIN_W-1:0] windows_reg;
    reg  [    WIN_W-1:0] phase_reg;
    reg  [  CYCLE_W-1:0] cycle_reg;
    wire                 start;
    wire                 running;
    wire                 busy;
    wire                 phase_end;
    wire                 run_end;
    wire [    BIT_W-1:0] bits;
    wire [PRODUCT_W-1:0] product;
    wire [    SYM_W-1:0] symbols_next;
    wire [    SYM_W-1:0] last_symbol;
    wire [    WIN_W-1:0] windows0;
    wire [    WIN_W-1:0] windows1;
    wire [  GROUP_W-1:0] groups;
    wire [  CYCLE_W-1:0] cycle_next;
    wire [    WIN_W-1:0] phase_next;

    // Count the symbols with a multiply by a constant
    //
    // ((N + 2) * 43691) >> 17 equals ceil(N / 3) for every N a multiple of 32
    // up to 16,384.
    assign bits = {words, 5'd0};
    assign product = {{(PRODUCT_W - BIT_W) {1'b0}}, bits + {{(BIT_W - 2) {1'b0}}, 2'd2}} * 17'd43691;
    assign symbols_next = product[17+:SYM_W];
    assign last_symbol = symbols_reg - 1'b1;

    // Split the frame into windows of 128 symbols
    assign windows0 = (windows_reg + 1'b1) >> 1;
    assign windows1 = windows_reg - windows0;
    assign groups = last_group_reg + 1'b1;

    assign start = (state_reg == STATE_IDLE) && eq_start;
    assign running = (state_reg == STATE_RUN);
    assign busy = (state_reg != STATE_IDLE);
    assign phase_end = (cycle_reg == PERIOD - 1);
    assign run_end = running && (phase_reg == windows0 + 1'b1) && (cycle_reg == RUN_TAIL);
    assign eq_done = (state_reg == STATE_DRAIN) && (written == words) && !eq_abort;
    assign eq_busy = busy;

    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            STATE_IDLE: begin
                if (eq_start) begin
                    state_next = STATE_TABLE;
                end
            end
            STATE_TABLE: begin
                if (table_done) begin
                    state_next = STATE_RUN;
                end
            end
            STATE_RUN: begin
                if (run_end) begin
                    state_next = STATE_DRAIN;
                end
            end
            default: begin
                if (eq_done) begin
                    state_next = STATE_IDLE;
                end
            end
        endcase
        if (eq_abort) begin
            state_next = STATE_IDLE;
        end
    end

    assign table_start = start && !eq_abort;
    assign fwd_clear = (state_reg == STATE_TABLE) && table_done;

    // Step the phase and cycle counters
    assign cycle_next = !running ? {CYCLE_W{1'b0}} : (phase_end ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1);
    assign phase_next = !running ? {WIN_W{1'b0}} : (phase_end ? phase_reg + 1'b1 : phase_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= STATE_IDLE;
            phase_reg <= {WIN_W{1'b0}};
            cycle_reg <= {CYCLE_W{1'b0}};
        end else begin
            state_reg <= state_next;
            phase_reg <= phase_next;
            cycle_reg <= cycle_next;
        end
    end

    // Register the frame shape, settled two cycles after the start
    always @(posedge clk) begin
        symbols_reg    <= symbols_next;
        last_group_reg <= last_symbol[4+:GROUP_W];
        last_step_reg  <= last_symbol[3:0];
        windows_reg    <= last_symbol[7+:WIN_W] + 1'b1;
    end

    // Describe the group of one stream in each slot of 32 cycles
    //
    // Stream f fetches in cycles 4f+1 to 4f+3 of a slot: the word below its
    // pair for the cancellation context, then the lower word of the pair,
    // then the upper word with the sample word. Each stream runs behind the
    // counters by its own delay, so the last two words arrive in the cycle
    // the stream moves to the group and only the first two are staged.
    wire [        4:0] slot_cycle;
    wire [        3:0] slot;
    wire               fetch_active;
    wire [        1:0] fetch_stream;
    wire [        1:0] fetch_read;
    wire               fetch_engine;
    wire               fetch_backward;
    wire               has_window;
    wire [  WIN_W-1:0] window_local;
    wire [  WIN_W-1:0] window_count;
    wire [  WIN_W-1:0] window_global;
    wire               in_range;
    wire               forward_ok;
    wire [GROUP_W-1:0] window_group;
    wire [GROUP_W-1:0] fetch_group;
    wire [GROUP_W-1:0] slot_wide;
    wire               group_ok;
    wire               run_first;
    wire               reuse;
    wire [COUNT_W-1:0] word_low;
    wire [COUNT_W-1:0] word_high;
    wire [ WORD_W-1:0] word_below;
    wire               high_pad;
    wire               use_copy;
    wire               capture;
    wire               handoff;
    wire               lower_read;
    wire               read_low;
    wire               read_high;
    wire [ INFO_W-1:0] fetch_info;

    assign slot_cycle = cycle_reg[4:0];
    assign slot = cycle_reg[8:5];
    assign fetch_active = running && !slot_cycle[4] && (slot_cycle[1:0] != 2'd0);
    assign fetch_stream = slot_cycle[3:2];
    assign fetch_read = slot_cycle[1:0];
    assign fetch_engine = fetch_stream[1];
    assign fetch_backward = fetch_stream[0];

    assign has_window = !(fetch_backward && phase_reg == {WIN_W{1'b0}});
    assign window_local = phase_reg - fetch_backward;
    assign window_count = fetch_engine ? windows1 : windows0;
    assign window_global = (fetch_engine ? windows0 : {WIN_W{1'b0}}) + window_local;
    assign in_range = has_window && (window_local < window_count);
    assign forward_ok = (slot != 4'd0) || (fetch_engine && phase_reg == {WIN_W{1'b0}});

    // Walk the groups up forward and down backward, warm-up in slot 0
    assign window_group = {window_global, 3'd0};
    assign slot_wide = {{(GROUP_W - 4) {1'b0}}, slot};
    assign fetch_group = fetch_backward ? window_group + GROUP_EIGHT - slot_wide : window_group + slot_wide - 1'b1;
    assign group_ok = running && in_range && (fetch_backward || forward_ok) && (fetch_group < groups);

    // Keep the shared word of two neighbouring groups
    //
    // Going up, an odd group takes its lower word from the upper word of the
    // group before. Going down, an even group takes its upper word from the
    // lower word of the group before. The first group of a run reads both.
    assign run_first = fetch_backward ? (slot == 4'd0) || (fetch_group == last_group_reg)
                                      : (slot == 4'd0) || (!fetch_engine && phase_reg == {WIN_W{1'b0}} && slot == 4'd1);
    assign reuse = !run_first && (fetch_backward ? !fetch_group[0] : fetch_group[0]);

    assign word_low = {{(COUNT_W - GROUP_W) {1'b0}}, fetch_group} + fetch_group[GROUP_W-1:1];
    assign word_high = word_low + 1'b1;
    assign word_below = word_low[WORD_W-1:0] - 1'b1;
    assign high_pad = (word_high >= words);

    // Keep the codes of engine 1's first symbols for engine 0's last warm-up
    assign use_copy = fetch_backward && !fetch_engine && (slot == 4'd0)
                    && (windows1 != {WIN_W{1'b0}}) && (window_local == windows0 - 1'b1);
    assign capture = !fetch_backward && fetch_engine && (phase_reg == {WIN_W{1'b0}}) && (slot == 4'd1);

    // Take the context below a window's lowest group from the hand-off
    assign handoff = fetch_backward ? (slot == 4'd8) : (slot == 4'd1);
    assign lower_read = fetch_backward ? !handoff : (fetch_engine && slot == 4'd0);

    assign read_low = !use_copy && !(reuse && !fetch_backward);
    assign read_high = !use_copy && !high_pad && !(reuse && fetch_backward);

    assign fetch_info[INFO_VALID] = group_ok;
    assign fetch_info[INFO_WINDOW] = (slot != 4'd0);
    assign fetch_info[INFO_FIRST] = fetch_backward && (slot == 4'd0) && in_range;
    assign fetch_info[INFO_BANK] = fetch_backward ? !phase_reg[0] : phase_reg[0];
    assign fetch_info[INFO_REUSE] = reuse;
    assign fetch_info[INFO_COPY] = use_copy;
    assign fetch_info[INFO_CAPTURE] = capture;
    assign fetch_info[INFO_HANDOFF] = handoff;
    assign fetch_info[INFO_HIGH_PAD] = high_pad;
    assign fetch_info[INFO_LOWER] = lower_read;
    assign fetch_info[INFO_ENTRY] = window_local[0];
    assign fetch_info[INFO_GROUP+:GROUP_W] = fetch_group;

    // Form the read requests, srg_bcjr_ctl registers them
    wire              sym_want;
    wire              xe_want;
    reg  [WORD_W-1:0] xe_word;
    wire              flush;

    assign flush = !rst_n || eq_abort;

    always @(*) begin
        case (fetch_read)
            2'd1: xe_word = word_below;
            2'd2: xe_word = word_low[WORD_W-1:0];
            default: xe_word = word_high[WORD_W-1:0];
        endcase
    end

    assign sym_want = fetch_active && group_ok && (fetch_read == 2'd3);
    assign xe_want = fetch_active && group_ok && ((fetch_read == 2'd1) ? lower_read
                                                 : (fetch_read == 2'd2) ? read_low : read_high);

    assign sym_request = {fetch_group[SLOT_ADDR_W-1:0], sym_want};
    assign xe_request = {xe_word, xe_want && !first_pass};

    // Carry the stream and read number to the cycle the data arrives
    localparam FETCH_W = 5;

    wire [FETCH_W-1:0] fetch_tag;
    wire [FETCH_W-1:0] arrive;
    wire               arrive_load;
    wire [        1:0] arrive_stream;
    wire [        1:0] arrive_read;
    wire [   XC_W-1:0] arrive_word;

    assign fetch_tag = {fetch_read, fetch_stream, fetch_active && group_ok};

    srg_delay #(
        .WIDTH(FETCH_W),
        .DEPTH(FETCH_DEPTH)
    ) u_fetch_delay (
        .clk   (clk),
        .clear (flush),
        .s_data(fetch_tag),
        .m_data(arrive)
    );

    assign arrive_load   = arrive[0];
    assign arrive_stream = arrive[2:1];
    assign arrive_read   = arrive[4:3];
    assign arrive_word   = first_pass ? {XC_W{1'b0}} : xe_rd_data;

    // Stream registers
    generate
        for (k = 0; k < STREAMS; k = k + 1) begin : g_stream
            localparam DELAY = 4 * k + 4 + FETCH_DEPTH;
            localparam ENGINE = k / 2;
            localparam BACKWARD = k % 2;

            reg  [   INFO_W-1:0] stage_info_reg;
            reg  [     XC_W-1:0] stage_low_reg;
            reg  [   INFO_W-1:0] info_reg;
            wire [     XC_W-1:0] low_word;
            reg  [     XC_W-1:0] high_reg;
            reg  [  LOWER_W-1:0] lower_reg;
            wire [   INFO_W-1:0] info_next;
            wire                 arrive_here;
            wire [          4:0] local_cycle;
            wire                 load;
            wire                 take;
            wire [     XC_W-1:0] low_next;
            wire [     XC_W-1:0] high_next;
            wire [  LOWER_W-1:0] lower_next;
            wire [          3:0] step;
            wire [  GROUP_W-1:0] group;
            wire [          5:0] base;
            wire [ BUFFER_W-1:0] buffer;
            wire [CONTEXT_W-1:0] history;
            wire [    EXT_W-1:0] codes;
            wire                 step_valid;
            wire                 half;

            // Stage the description and the arriving words
            always @(posedge clk) begin
                if (!rst_n || eq_abort) begin
                    stage_info_reg <= {INFO_W{1'b0}};
                end else if (running && (slot_cycle == 4 * k)) begin
                    stage_info_reg <= fetch_info;
                end
            end

            assign arrive_here = arrive_load && (arrive_stream == k);

            always @(posedge clk) begin
                if (arrive_here && arrive_read == 2'd2) begin
                    stage_low_reg <= arrive_word;
                end
            end

            // Move to the staged group at the end of the stream's slot
            assign local_cycle = cycle_reg[4:0] - DELAY;
            assign load = (local_cycle == 5'd31);
            assign take = load && stage_info_reg[INFO_VALID];
            assign info_next = !busy ? {INFO_W{1'b0}} : (load ? stage_info_reg : info_reg);

            always @(posedge clk) begin
                if (!rst_n || eq_abort) begin
                    info_reg <= {INFO_W{1'b0}};
                end else begin
                    info_reg <= info_next;
                end
            end

            if (BACKWARD == 1) begin : g_down
                wire [LOWER_W-1:0] handoff_pairs;

                reg  [LOWER_W-1:0] stage_lower_reg;

                always @(posedge clk) begin
                    if (arrive_here && arrive_read == 2'd1) begin
                        stage_lower_reg <= arrive_word[XC_W-LOWER_W+:LOWER_W];
                    end
                end

                assign handoff_pairs = handoff_entries[(2*ENGINE+stage_info_reg[INFO_ENTRY])*LOWER_W+:LOWER_W];

                assign low_next = stage_info_reg[INFO_COPY] ? copy[0+:XC_W] : stage_low_reg;
                assign high_next = stage_info_reg[INFO_COPY] ? {PAD_WORD[XC_W/2+:XC_W/2], copy[XC_W+:XC_W/2]}
                                 : stage_info_reg[INFO_REUSE] ? low_word
                                 : stage_info_reg[INFO_HIGH_PAD] ? PAD_WORD : arrive_word;
                assign lower_next = stage_info_reg[INFO_HANDOFF] ? handoff_pairs : stage_lower_reg;
            end else begin : g_up
                assign low_next  = stage_info_reg[INFO_REUSE] ? high_reg : stage_low_reg;
                assign high_next = stage_info_reg[INFO_HIGH_PAD] ? PAD_WORD : arrive_word;

                // Take the context below from the word under the new pair
                if (ENGINE == 0) begin : g_first
                    assign lower_next = (stage_info_reg[INFO_GROUP+:GROUP_W] == {GROUP_W{1'b0}}) ? {LOWER_W{1'b0}}
                                      : stage_info_reg[INFO_REUSE] ? low_word[XC_W-LOWER_W+:LOWER_W]
                                      : high_reg[XC_W-LOWER_W+:LOWER_W];
                end else begin : g_warmup

                    reg [LOWER_W-1:0] stage_lower_reg;

                    always @(posedge clk) begin
                        if (arrive_here && arrive_read == 2'd1) begin
                            stage_lower_reg <= arrive_word[XC_W-LOWER_W+:LOWER_W];
                        end
                    end

                    assign lower_next = stage_info_reg[INFO_LOWER] ? stage_lower_reg
                                      : stage_info_reg[INFO_REUSE] ? low_word[XC_W-LOWER_W+:LOWER_W]
                                      : high_reg[XC_W-LOWER_W+:LOWER_W];
                end

                // Offer the context below each window for its backward stream
                assign handoff_write[ENGINE] = take && stage_info_reg[INFO_HANDOFF];
                assign handoff_entry[ENGINE] = stage_info_reg[INFO_ENTRY];
                assign handoff_data[ENGINE*LOWER_W+:LOWER_W] = lower_next;

                if (ENGINE == 1) begin : g_capture
                    assign copy_load = take && stage_info_reg[INFO_CAPTURE];
                    assign copy_next = {high_next[0+:XC_W/2], low_next};
                end
            end

            // The slot word and lower word registers are srg_bcjr_ctl's, loaded with this take
            assign sample_load[k] = take;
            assign low_next_words[k*XC_W+:XC_W] = low_next;
            assign low_word = low_words[k*XC_W+:XC_W];

            always @(posedge clk) begin
                if (take) begin
                    high_reg  <= high_next;
                    lower_reg <= lower_next;
                end
            end

            // Pick the symbol of this step, in reverse for the backward streams
            assign half = local_cycle[0];
            assign step = (BACKWARD == 1) ? ~local_cycle[4:1] : local_cycle[4:1];
            assign group = info_reg[INFO_GROUP+:GROUP_W];
            assign base = {1'b0, step, 1'b0} + {2'b00, step} + {1'b0, group[0], 4'd0};

            // Pad the top, so every 6-bit start stays inside the buffer
            assign buffer = {{(2 * CODE_W) {1'b0}}, high_reg, low_word, lower_reg};
            assign history = buffer[base*CODE_W+:CONTEXT_W];
            assign codes = buffer[base*CODE_W+LOWER_W+:EXT_W];
            assign step_valid = info_reg[INFO_VALID] && ((group != last_group_reg) || (step <= last_step_reg));

            assign m_sample[k*SAMPLE_W+:SAMPLE_W] = sample_words[k*SLOT_W+step*SAMPLE_W+:SAMPLE_W];
            assign m_prior[k*PRIOR_W+:PRIOR_W] = codes[0+:PRIOR_W];

            assign m_tag[k*TAG_W+`SRG_EQ_TAG_VALID] = step_valid;
            assign m_tag[k*TAG_W+`SRG_EQ_TAG_WINDOW] = info_reg[INFO_WINDOW];
            assign m_tag[k*TAG_W+`SRG_EQ_TAG_FIRST] = info_reg[INFO_FIRST] && (local_cycle[4:1] == 4'd0);
            assign m_tag[k*TAG_W+`SRG_EQ_TAG_BANK] = info_reg[INFO_BANK];
            assign m_tag[k*TAG_W+4+:4] = step;
            assign m_tag[k*TAG_W+8+:3] = group[2:0];
            assign m_tag[k*TAG_W+`SRG_EQ_TAG_WORD_LSB+:WORD_W] = group[WORD_W-1:0];
            assign m_tag[k*TAG_W+`SRG_EQ_TAG_PRIOR_LSB+:PRIOR_W] = codes[0+:PRIOR_W];
            assign m_tag[k*TAG_W+`SRG_EQ_TAG_HALF] = half;
            assign m_tag[k*TAG_W+`SRG_EQ_TAG_PRIOR2_LSB+:CODE_W] = codes[PRIOR_W+:CODE_W];

            // Put code i of symbol n-L-j at 3j+i
            for (i = 0; i < CANCEL_SYMBOLS; i = i + 1) begin : g_context
                assign m_context[k*CONTEXT_W+3*i*CODE_W+:3*CODE_W] = history[3*(CANCEL_SYMBOLS-1-i)*CODE_W+:3*CODE_W];
            end
        end
    endgenerate

    // Replace one code of a word
    function [XC_W-1:0] put;
        input [XC_W-1:0] data;
        input [4:0] at;
        input [CODE_W-1:0] code;
        reg [XC_W-1:0] result;
        begin
            result = data;
            result[at*CODE_W+:CODE_W] = code;
            put = result;
        end
    endfunction

    // Gather extrinsic codes into words
    //
    // Codes come back in descending symbol order within a window, so a word
    // is complete when the symbol holding its position 0 is in. A symbol at
    // position 30 or 31 completes the word above and starts its own. The
    // gather words, pending flags and word addresses are srg_bcjr_ctl's.
    reg [2*XC_W-1:0] pending_data_reg;

    generate
        for (k = 0; k < 2; k = k + 1) begin : g_gather
            wire [   XC_W-1:0] gather_word;
            wire               take;
            wire [  SYM_W-1:0] symbol;
            wire [  BIT_W-1:0] position;
            wire [        4:0] place;
            wire [COUNT_W-1:0] word;
            wire               straddle;
            wire               complete;
            wire [COUNT_W-1:0] complete_word;
            wire [   XC_W-1:0] merged;
            wire [   XC_W-1:0] wrapped;
            wire [        4:0] place1;
            wire [        4:0] place2;
            wire [ CODE_W-1:0] code0;
            wire [ CODE_W-1:0] code1;
            wire [ CODE_W-1:0] code2;

            assign gather_word = gather[k*XC_W+:XC_W];
            assign take = llr_valid[k] && (running || state_reg == STATE_DRAIN);
            assign symbol = {
                {(SYM_W - WORD_W - 4) {1'b0}}, llr_word[k*WORD_W+:WORD_W], llr_offset[k*4+:4]
            };
            assign position = {symbol, 1'b0} + symbol;
            assign place = position[4:0];
            assign word = position[5+:COUNT_W];
            assign straddle = (place >= 5'd30);
            assign complete_word = straddle ? word + 1'b1 : word;
            assign complete = take && (straddle || place == 5'd0) && (complete_word < words);
            assign place1 = place + 5'd1;
            assign place2 = place + 5'd2;
            assign code0 = llr_ext[k*EXT_W+:CODE_W];
            assign code1 = llr_ext[k*EXT_W+CODE_W+:CODE_W];
            assign code2 = llr_ext[k*EXT_W+2*CODE_W+:CODE_W];

            // Place the three codes, wrapping into the word above
            assign merged = put(put(put(gather_word, place, code0), place1, code1), place2, code2);
            assign wrapped = (place == 5'd31) ? put(
                put(gather_word, place1, code1), place2, code2
            ) : put(
                gather_word, place2, code2
            );

            assign gather_take[k] = take;
            assign gather_next[k*XC_W+:XC_W] = merged;
            assign pending_load[k] = complete;
            assign pending_addr[k*WORD_W+:WORD_W] = complete_word[WORD_W-1:0];

            // Keep the word, the gather goes on while it waits for the port
            always @(posedge clk) begin
                if (complete) begin
                    pending_data_reg[k*XC_W+:XC_W] <= straddle ? wrapped : merged;
                end
            end
        end
    endgenerate

    assign pending_data = pending_data_reg;

endmodule
