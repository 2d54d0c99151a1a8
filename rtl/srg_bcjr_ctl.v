// Equalizer pass control

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_bcjr_ctl (
    input wire clk,
    input wire rst_n,

    input  wire                      psk8,
    input  wire                      start_psk8,
    input  wire                      eq_start,
    input  wire                      eq_first_pass,
    input  wire                      eq_abort,
    output wire                      eq_done,
    output wire                      eq_busy,
    output wire                      idle,
    input  wire [  `SRG_EQ_NB_W-1:0] hdr_nb,
    input  wire [`SRG_EQ_ZDIV_W-1:0] hdr_zdiv,

    output wire                        eq_sym_rd_en,
    output wire [`SRG_SLOT_ADDR_W-1:0] eq_sym_rd_addr,
    input  wire [`SRG_SLOT_DATA_W-1:0] eq_sym_rd_data,

    output wire                      xe_rd_en,
    output wire [`SRG_XC_ADDR_W-1:0] xe_rd_addr,
    input  wire [`SRG_XC_DATA_W-1:0] xe_rd_data,
    output wire                      xe_wr_en,
    output wire [`SRG_XC_ADDR_W-1:0] xe_wr_addr,
    output wire [`SRG_XC_DATA_W-1:0] xe_wr_data,

    output wire table_start,
    input  wire table_done,
    output wire fwd_clear,

    output wire [                   `SRG_EQ_STREAMS*`SRG_EQ_SAMPLE_W-1:0] m_sample,
    output wire [                    `SRG_EQ_STREAMS*`SRG_EQ_PRIOR_W-1:0] m_prior,
    output wire [                      `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0] m_tag,
    output wire [                  `SRG_EQ_STREAMS*`SRG_EQ_CONTEXT_W-1:0] m_context,
    output wire [`SRG_EQ_STREAMS*`SRG_PSK8_CANCEL_TAPS*`SRG_EQ_EXT_W-1:0] m_context8,

    input wire [                     1:0] llr_valid,
    input wire [2*`SRG_EQ_TAG_WORD_W-1:0] llr_word,
    input wire [                 2*4-1:0] llr_offset,
    input wire [     2*`SRG_EQ_EXT_W-1:0] llr_ext
);

    localparam STREAMS = `SRG_EQ_STREAMS;
    localparam TAG_W = `SRG_EQ_TAG_W;
    localparam WORD_W = `SRG_EQ_TAG_WORD_W;
    localparam SAMPLE_W = `SRG_EQ_SAMPLE_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam EXT_W = `SRG_EQ_EXT_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam SLOT_ADDR_W = `SRG_SLOT_ADDR_W;
    localparam CONTEXT8_W = `SRG_PSK8_CANCEL_TAPS * `SRG_EQ_EXT_W;
    localparam SLOT_W = `SRG_SLOT_DATA_W;
    localparam COPY_W = 3 * `SRG_XC_DATA_W / 2;
    localparam HANDOFF_W = 3 * (`SRG_ISI_MEM + `SRG_EXTRA_TAPS) * `SRG_XCODE_W;
    localparam XC_W = `SRG_XC_DATA_W;
    localparam SLOT_LAT = `SRG_SLOT_RD_LAT;
    localparam XC_LAT = `SRG_XC_RD_LAT;
    localparam RD_LAT = (SLOT_LAT > XC_LAT) ? SLOT_LAT : XC_LAT;
    localparam FETCH_DEPTH = RD_LAT + 1;
    localparam SYM_HOLD = 1 + RD_LAT - SLOT_LAT;
    localparam XE_HOLD = 1 + RD_LAT - XC_LAT;
    localparam COUNT_W = `SRG_EQ_NB_W + `SRG_EQ_ZDIV_W;
    localparam WIN_W = COUNT_W - 3;
    localparam CYCLE_W = 8;
    localparam PERIOD = `SRG_WIN + `SRG_WARMUP;
    localparam GROUPS = `SRG_WIN / `SRG_SYMS_PER_WORD;
    localparam INFO_W = 7 + WORD_W;
    localparam LOWER = `SRG_EQ_LOWER;
    localparam LOWER_W = LOWER * PRIOR_W;
    localparam CONTEXT_W = `SRG_EQ_CONTEXT_W;
    localparam PAIRS = `SRG_EXTRA_TAPS;
    localparam WORD_PAIRS = `SRG_SYMS_PER_WORD;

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
    localparam INFO_HIGH = 4;
    localparam INFO_WORD = 7;

    genvar k;
    genvar j;

    // QPSK schedule outputs
    wire                          qpsk_done;
    wire                          qpsk_busy;
    wire                          qpsk_table_start;
    wire                          qpsk_fwd_clear;
    wire [  STREAMS*SAMPLE_W-1:0] qpsk_sample;
    wire [   STREAMS*PRIOR_W-1:0] qpsk_prior;
    wire [     STREAMS*TAG_W-1:0] qpsk_tag;
    wire [ STREAMS*CONTEXT_W-1:0] qpsk_context;

    // 8PSK schedule outputs
    wire                          psk8_done;
    wire                          psk8_busy;
    wire [         SLOT_ADDR_W:0] psk8_sym_request;
    wire [              WORD_W:0] psk8_xe_request;
    wire [            2*XC_W-1:0] psk8_pending_data;
    wire                          psk8_table_start;
    wire                          psk8_fwd_clear;
    wire [  STREAMS*SAMPLE_W-1:0] psk8_sample;
    wire [   STREAMS*PRIOR_W-1:0] psk8_prior;
    wire [     STREAMS*TAG_W-1:0] psk8_tag;
    wire [STREAMS*CONTEXT8_W-1:0] psk8_context;
    wire [           STREAMS-1:0] psk8_sample_load;
    wire [                   1:0] psk8_gather_take;
    wire [            2*XC_W-1:0] psk8_gather_next;
    wire [                   1:0] psk8_pending_load;
    wire [          2*WORD_W-1:0] psk8_pending_addr;
    wire [      STREAMS*XC_W-1:0] psk8_low_next;
    wire                          psk8_copy_load;
    wire [            COPY_W-1:0] psk8_copy_next;
    wire [                   1:0] psk8_handoff_write;
    wire [                   1:0] psk8_handoff_entry;
    wire [       2*HANDOFF_W-1:0] psk8_handoff_data;

    // Registers of both schedules
    wire [    STREAMS*SLOT_W-1:0] slot_words;
    wire [      STREAMS*XC_W-1:0] low_words;
    wire [            2*XC_W-1:0] gather;
    reg  [                   1:0] pending_reg;
    reg  [          2*WORD_W-1:0] pending_word_reg;
    wire [                   1:0] issue;

    // Pass state
    reg  [           STATE_W-1:0] state_reg;
    reg  [           STATE_W-1:0] state_next;
    reg                           first_pass_reg;
    reg  [           COUNT_W-1:0] words_reg;
    reg  [             WIN_W-1:0] phase_reg;
    reg  [           CYCLE_W-1:0] cycle_reg;
    reg  [           COUNT_W-1:0] written_reg;
    wire                          start;
    wire                          pass_start;
    wire                          qpsk_start;
    wire                          running;
    wire                          busy;
    wire                          phase_end;
    wire                          run_end;
    wire [           COUNT_W-1:0] words_next;
    wire [             WIN_W-1:0] phase_next;
    wire [           CYCLE_W-1:0] cycle_next;
    wire [           COUNT_W-1:0] written_next;
    wire                          write_any;

    // Split the frame into windows
    wire [             WIN_W-1:0] windows;
    wire [             WIN_W-1:0] windows0;
    wire [             WIN_W-1:0] windows1;

    assign words_next = hdr_nb * hdr_zdiv;
    assign windows = words_reg[COUNT_W-1:3] + {{(WIN_W - 1) {1'b0}}, |words_reg[2:0]};
    assign windows0 = (windows + 1'b1) >> 1;
    assign windows1 = windows - windows0;

    assign start = (state_reg == STATE_IDLE) && eq_start;
    assign pass_start = idle && eq_start;
    assign qpsk_start = start && !start_psk8 && !psk8_busy;
    assign running = (state_reg == STATE_RUN);
    assign busy = (state_reg != STATE_IDLE);
    assign phase_end = (cycle_reg == PERIOD - 1);
    assign run_end   = running && (phase_reg == windows0 + 1'b1) && (cycle_reg == `SRG_SYMS_PER_WORD - 1);
    assign qpsk_done = (state_reg == STATE_DRAIN) && (written_reg == words_reg) && !eq_abort;
    assign qpsk_busy = busy;

    always @(*) begin
        state_next = state_reg;
        case (state_reg)
            STATE_IDLE: begin
                if (qpsk_start) begin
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
                if (qpsk_done) begin
                    state_next = STATE_IDLE;
                end
            end
        endcase
        if (eq_abort) begin
            state_next = STATE_IDLE;
        end
    end

    assign qpsk_table_start = qpsk_start && !eq_abort;
    assign qpsk_fwd_clear = (state_reg == STATE_TABLE) && table_done;

    // Step the phase and cycle counters
    assign cycle_next = !running ? {CYCLE_W{1'b0}} : (phase_end ? {CYCLE_W{1'b0}} : cycle_reg + 1'b1);
    assign phase_next = !running ? {WIN_W{1'b0}} : (phase_end ? phase_reg + 1'b1 : phase_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= STATE_IDLE;
            first_pass_reg <= 1'b0;
            words_reg      <= {COUNT_W{1'b0}};
            phase_reg      <= {WIN_W{1'b0}};
            cycle_reg      <= {CYCLE_W{1'b0}};
        end else begin
            state_reg <= state_next;
            phase_reg <= phase_next;
            cycle_reg <= cycle_next;
            if (pass_start) begin
                first_pass_reg <= eq_first_pass;
                words_reg      <= words_next;
            end
        end
    end

    // Fetch one group for one stream in each of the first four cycles of 16
    //
    // Streams 0 to 3 are engine 0 forward, engine 0 backward, engine 1
    // forward and engine 1 backward. Each is served every 16 cycles and runs
    // behind the counters by its own fixed delay.
    //
    // Cycles 5 and 7 of a group read the lower context of backward streams 1
    // and 3, the exchange word below the one just fetched. Cycle 0 of the
    // pass reads the lower context of engine 1's forward warm-up instead of
    // the engine 0 forward fetch, which never fetches in group 0.
    wire               warmup_read;
    wire               lower_read;
    wire               extra_read;
    wire               fetch_lowest;
    wire               fetch_slot;
    wire [        1:0] fetch_stream;
    wire               fetch_engine;
    wire               fetch_backward;
    wire [        3:0] group;
    wire [COUNT_W-1:0] group_wide;
    wire               has_window;
    wire [  WIN_W-1:0] window_local;
    wire [  WIN_W-1:0] window_count;
    wire [  WIN_W-1:0] window_global;
    wire               in_range;
    wire [COUNT_W-1:0] window_word;
    wire [COUNT_W-1:0] fetch_word;
    wire               word_in_frame;
    wire               forward_ok;
    wire               fetch_valid;
    wire               fetch_window;
    wire               fetch_first;
    wire               fetch_bank;
    wire [        2:0] fetch_high;
    wire               fetch_copy;
    wire               fetch_capture;

    assign warmup_read = running && (phase_reg == {WIN_W{1'b0}}) && (cycle_reg == {CYCLE_W{1'b0}});
    assign lower_read = running && (cycle_reg[3:2] == 2'd1) && cycle_reg[0];
    assign extra_read = warmup_read || lower_read;
    assign fetch_slot = running && (cycle_reg[3:2] == 2'd0) && !warmup_read;
    assign fetch_stream = warmup_read ? 2'd2 : (lower_read ? {cycle_reg[1], 1'b1} : cycle_reg[1:0]);
    assign fetch_engine = fetch_stream[1];
    assign fetch_backward = fetch_stream[0];
    assign group = cycle_reg[7:4];
    assign group_wide = {{(COUNT_W - 4) {1'b0}}, group};

    assign has_window = !(fetch_backward && phase_reg == {WIN_W{1'b0}});
    assign window_local = phase_reg - fetch_backward;
    assign window_count = fetch_engine ? windows1 : windows0;
    assign window_global = (fetch_engine ? windows0 : {WIN_W{1'b0}}) + window_local;
    assign in_range = has_window && (window_local < window_count);
    assign window_word = {window_global, 3'b000};
    assign fetch_word    = fetch_backward ? window_word + GROUPS - group_wide : window_word + group_wide - 1'b1;
    assign word_in_frame = (fetch_word < words_reg);

    // Engine 1 starts with a forward warm-up over the group before its first window
    assign forward_ok = (group != 4'd0) || (fetch_engine && phase_reg == {WIN_W{1'b0}});
    assign fetch_valid = in_range && word_in_frame && (fetch_backward || forward_ok);
    assign fetch_window = (group != 4'd0);
    assign fetch_first = fetch_backward && (group == 4'd0) && (phase_reg <= windows0);
    assign fetch_bank = fetch_backward ? !phase_reg[0] : phase_reg[0];
    assign fetch_high = fetch_backward ? 3'd0 - group[2:0] : group[2:0] - 3'd1;
    assign fetch_lowest = fetch_backward && (group_wide == GROUPS);

    // Keep the a-priori word that engine 1 overwrites before engine 0 reads it
    assign fetch_copy    = fetch_backward && !fetch_engine && (group == 4'd0)
                         && (windows1 != {WIN_W{1'b0}}) && (window_local == windows0 - 1'b1);
    assign fetch_capture = !fetch_backward && fetch_engine && (phase_reg == {WIN_W{1'b0}}) && (group == 4'd1);

    // Register the read requests
    //
    // The port with the shorter read latency is asked later, so the sample
    // and a-priori words arrive in the same cycle.
    localparam REQUEST_W = 1 + WORD_W;

    wire                 flush;
    wire [REQUEST_W-1:0] qpsk_sym_request;
    wire [REQUEST_W-1:0] qpsk_xe_request;
    wire [REQUEST_W-1:0] sym_request;
    wire [REQUEST_W-1:0] xe_request;
    wire [REQUEST_W-1:0] sym_asked;
    wire [REQUEST_W-1:0] xe_asked;
    wire                 xe_fetch;
    wire                 xe_extra;

    assign flush = !rst_n || eq_abort;
    assign xe_fetch = fetch_slot && !fetch_copy;
    assign xe_extra = extra_read && !fetch_lowest;

    assign qpsk_sym_request = {fetch_word[WORD_W-1:0], fetch_slot && fetch_valid};
    assign qpsk_xe_request = {
        fetch_word[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}}, extra_read},
        (xe_fetch || xe_extra) && fetch_valid && !first_pass_reg
    };

    // Take the requests of the pass's schedule
    assign sym_request = psk8 ? psk8_sym_request : qpsk_sym_request;
    assign xe_request = psk8 ? psk8_xe_request : qpsk_xe_request;

    srg_delay #(
        .WIDTH(REQUEST_W),
        .DEPTH(SYM_HOLD)
    ) u_sym_delay (
        .clk   (clk),
        .clear (flush),
        .s_data(sym_request),
        .m_data(sym_asked)
    );

    srg_delay #(
        .WIDTH(REQUEST_W),
        .DEPTH(XE_HOLD)
    ) u_xe_delay (
        .clk   (clk),
        .clear (flush),
        .s_data(xe_request),
        .m_data(xe_asked)
    );

    assign eq_sym_rd_en   = sym_asked[0];
    assign eq_sym_rd_addr = sym_asked[1+:WORD_W];
    assign xe_rd_en       = xe_asked[0];
    assign xe_rd_addr     = xe_asked[1+:WORD_W];

    // Carry the group information to the cycle the data arrives
    localparam FETCH_W = 7 + INFO_W;

    wire [FETCH_W-1:0] fetch_info;
    wire [FETCH_W-1:0] arrive;
    wire               arrive_load;
    wire [        1:0] arrive_stream;
    wire               arrive_copy;
    wire               arrive_capture;
    wire               arrive_extra;
    wire               arrive_lowest;
    wire [ INFO_W-1:0] arrive_info;

    assign fetch_info = {
        fetch_word[WORD_W-1:0],
        fetch_high,
        fetch_bank,
        fetch_first,
        fetch_window,
        fetch_valid,
        fetch_lowest,
        extra_read,
        fetch_capture && fetch_valid,
        fetch_copy,
        fetch_stream,
        fetch_slot
    };

    srg_delay #(
        .WIDTH(FETCH_W),
        .DEPTH(FETCH_DEPTH)
    ) u_fetch_delay (
        .clk   (clk),
        .clear (flush),
        .s_data(fetch_info),
        .m_data(arrive)
    );

    assign arrive_load    = arrive[0];
    assign arrive_stream  = arrive[2:1];
    assign arrive_copy    = arrive[3];
    assign arrive_capture = arrive[4];
    assign arrive_extra   = arrive[5];
    assign arrive_lowest  = arrive[6];
    assign arrive_info    = arrive[FETCH_W-1:7];

    // Copy of the boundary a-priori word, 48 codes of the 8PSK copy
    reg  [COPY_W-1:0] copy_reg;
    wire [  XC_W-1:0] prior_word;

    always @(posedge clk) begin
        if ((arrive_load && arrive_capture) || psk8_copy_load) begin
            copy_reg <= psk8 ? psk8_copy_next : {{(COPY_W - XC_W) {1'b0}}, xe_rd_data};
        end
    end

    assign prior_word = first_pass_reg ? {XC_W{1'b0}} : (arrive_copy ? copy_reg[0+:XC_W] : xe_rd_data);

    // Top pairs of the word below, the lower context of an extra read
    wire [LOWER_W-1:0] below_pairs;

    assign below_pairs = first_pass_reg ? {LOWER_W{1'b0}} : xe_rd_data[XC_W-LOWER_W+:LOWER_W];

    // Hand-off of the pairs below each window, two entries an engine
    //
    // In phase p the forward stream writes entry p mod 2 for local window p,
    // at the last step of the word below that window. The backward stream
    // of window p copies the entry in phase p + 1 with its lowest word, 11
    // cycles before the forward stream writes it again for window p + 2.
    // Engine 0's entry 0 stays zero for the frame's first window.
    //
    // The entries are 8PSK wide, 3(L+4) codes, and QPSK takes the low L+4
    // pairs of each.
    reg  [4*HANDOFF_W-1:0] handoff_reg;
    wire [4*HANDOFF_W-1:0] handoff_next;
    wire [            1:0] handoff_write;
    wire [  2*LOWER_W-1:0] handoff_data;

    // Stream registers
    generate
        for (k = 0; k < STREAMS; k = k + 1) begin : g_stream
            localparam DELAY = k + FETCH_DEPTH + 1;
            localparam ENGINE = k / 2;

            reg  [   SLOT_W-1:0] word_reg;
            reg  [     XC_W-1:0] prior_reg;
            reg  [   INFO_W-1:0] info_reg;
            wire                 load;
            wire                 lower_load;
            wire [   INFO_W-1:0] info_next;
            wire [          3:0] step;
            wire [          3:0] offset;
            wire [  PRIOR_W-1:0] prior;
            wire [CONTEXT_W-1:0] context_pairs;

            assign load       = arrive_load && (arrive_stream == k);
            assign lower_load = arrive_extra && (arrive_stream == k);
            assign info_next  = !busy ? {INFO_W{1'b0}} : (load ? arrive_info : info_reg);

            always @(posedge clk) begin
                if (!rst_n || eq_abort) begin
                    info_reg <= {INFO_W{1'b0}};
                end else begin
                    info_reg <= info_next;
                end
            end

            // Load the slot word for either schedule, only the running one asks
            always @(posedge clk) begin
                if (load || psk8_sample_load[k]) begin
                    word_reg <= eq_sym_rd_data;
                end
            end

            // The a-priori word is the 8PSK stream's lower word
            always @(posedge clk) begin
                if (load || psk8_sample_load[k]) begin
                    prior_reg <= psk8 ? psk8_low_next[k*XC_W+:XC_W] : prior_word;
                end
            end

            assign slot_words[k*SLOT_W+:SLOT_W] = word_reg;
            assign low_words[k*XC_W+:XC_W] = prior_reg;

            // Pick the sample of this cycle, in reverse for the backward streams
            assign step = cycle_reg[3:0] - DELAY;
            assign offset = (k % 2 == 1) ? ~step : step;
            assign prior = prior_reg[offset*PRIOR_W+:PRIOR_W];

            assign qpsk_sample[k*SAMPLE_W+:SAMPLE_W] = word_reg[offset*SAMPLE_W+:SAMPLE_W];
            assign qpsk_prior[k*PRIOR_W+:PRIOR_W] = prior;

            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_VALID] = info_reg[INFO_VALID];
            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_WINDOW] = info_reg[INFO_WINDOW];
            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_FIRST] = info_reg[INFO_FIRST] && (step == 4'd0);
            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_BANK] = info_reg[INFO_BANK];
            assign qpsk_tag[k*TAG_W+4+:4] = offset;
            assign qpsk_tag[k*TAG_W+8+:3] = info_reg[INFO_HIGH+:3];
            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_WORD_LSB+:WORD_W] = info_reg[INFO_WORD+:WORD_W];
            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_PRIOR_LSB+:PRIOR_W] = prior;
            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_HALF] = 1'b0;
            assign qpsk_tag[k*TAG_W+`SRG_EQ_TAG_PRIOR2_LSB+:CODE_W] = {CODE_W{1'b0}};

            // Cancellation context, pair i is symbol n-L-4+i here
            if (k % 2 == 0) begin : g_forward
                reg  [LOWER_W-1:0] history_reg;
                wire               frame_start;
                wire               warmup_load;
                wire               handoff_step;

                // Start engine 0 on zero pairs, engine 1 on its warm-up read
                assign frame_start = (ENGINE == 0) && start;
                assign warmup_load = (ENGINE == 1) && lower_load;

                // Shift in each valid step, the oldest pair drops out
                always @(posedge clk) begin
                    if (frame_start) begin
                        history_reg <= {LOWER_W{1'b0}};
                    end else if (warmup_load) begin
                        history_reg <= below_pairs;
                    end else if (info_reg[INFO_VALID]) begin
                        history_reg <= {prior, history_reg[LOWER_W-1:PRIOR_W]};
                    end
                end

                assign context_pairs = history_reg[0+:CONTEXT_W];

                // Offer the top pairs of the last word below a window
                assign handoff_step = info_reg[INFO_VALID] && (step == 4'd15)
                                    && (info_reg[INFO_WORD+:3] == 3'd7);

                assign handoff_write[ENGINE] = handoff_step;
                assign handoff_data[ENGINE*LOWER_W+:LOWER_W] = prior_reg[XC_W-LOWER_W+:LOWER_W];
            end else begin : g_backward
                reg  [  LOWER_W-1:0] lower_reg;
                reg  [CONTEXT_W-1:0] context_reg;
                wire [  LOWER_W-1:0] handoff_pairs;
                wire [     XC_W-1:0] reach;
                wire [          3:0] reach_offset;
                wire [  PRIOR_W-1:0] reach_pair;

                // Load the pairs below the word, from the hand-off for a lowest word
                assign handoff_pairs = phase_reg[0] ? handoff_reg[2*ENGINE*HANDOFF_W+:LOWER_W]
                                                    : handoff_reg[(2*ENGINE+1)*HANDOFF_W+:LOWER_W];

                always @(posedge clk) begin
                    if (lower_load) begin
                        lower_reg <= arrive_lowest ? handoff_pairs : below_pairs;
                    end
                end

                // Step the context down one symbol a cycle, a new word sets it whole
                assign reach = {prior_reg[0+:XC_W-LOWER_W], lower_reg};
                assign reach_offset = 4'd14 - step;
                assign reach_pair = reach[reach_offset*PRIOR_W+:PRIOR_W];

                always @(posedge clk) begin
                    if (load) begin
                        context_reg <= prior_word[(WORD_PAIRS-1-LOWER)*PRIOR_W+:CONTEXT_W];
                    end else begin
                        context_reg <= {context_reg[0+:CONTEXT_W-PRIOR_W], reach_pair};
                    end
                end

                assign context_pairs = context_reg;
            end

            // Put pair j on symbol n-L-1-j
            for (j = 0; j < PAIRS; j = j + 1) begin : g_pair
                assign qpsk_context[k*CONTEXT_W+j*PRIOR_W+:PRIOR_W] = context_pairs[(PAIRS-1-j)*PRIOR_W+:PRIOR_W];
            end
        end
    endgenerate

    // Rotate the hand-off entries, entry p of engine e at 2e+p
    //
    // Only engine 0's entry 0 is read before a QPSK pass writes it, so only
    // that entry is cleared at the start. An 8PSK pass writes every entry
    // before it reads it.
    generate
        for (k = 0; k < 4; k = k + 1) begin : g_handoff
            localparam [0:0] PARITY = (k % 2 == 1);

            wire write;
            wire write8;
            wire clear;

            assign write = handoff_write[k/2] && (phase_reg[0] == PARITY);
            assign write8 = psk8_handoff_write[k/2] && (psk8_handoff_entry[k/2] == PARITY);
            assign clear = (k == 0) && qpsk_start;
            assign handoff_next[k*HANDOFF_W+:HANDOFF_W] = clear ? {HANDOFF_W{1'b0}}
                : write ? {{(HANDOFF_W - LOWER_W) {1'b0}}, handoff_data[(k/2)*LOWER_W+:LOWER_W]}
                : write8 ? psk8_handoff_data[(k/2)*HANDOFF_W+:HANDOFF_W]
                : handoff_reg[k*HANDOFF_W+:HANDOFF_W];
        end
    endgenerate

    always @(posedge clk) begin
        handoff_reg <= handoff_next;
    end

    // Replace one code pair of a word
    function [XC_W-1:0] put_pair;
        input [XC_W-1:0] data;
        input [3:0] at;
        input [PRIOR_W-1:0] pair;
        reg [XC_W-1:0] result;
        begin
            result = data;
            result[at*PRIOR_W+:PRIOR_W] = pair;
            put_pair = result;
        end
    endfunction

    // Gather extrinsic codes into words and write them
    //
    // The gather words, pending flags and word addresses serve both
    // schedules. The 8PSK schedule gives their loads and keeps the data of a
    // word that waits for the port, because its gather goes on meanwhile.
    assign issue[0] = pending_reg[0];
    assign issue[1] = pending_reg[1] && !pending_reg[0];

    generate
        for (k = 0; k < 2; k = k + 1) begin : g_gather
            reg  [XC_W-1:0] gather_reg;
            wire            take;
            wire [     3:0] offset;
            wire            word_end;
            wire            word_load;
            wire            pending_next;

            assign take     = llr_valid[k] && (running || state_reg == STATE_DRAIN);
            assign offset   = llr_offset[k*4+:4];
            assign word_end = take && (offset == 4'd0);

            always @(posedge clk) begin
                if (take || psk8_gather_take[k]) begin
                    gather_reg <= psk8 ? psk8_gather_next[k*XC_W+:XC_W] :
                        put_pair(gather_reg, offset, llr_ext[k*EXT_W+:PRIOR_W]);
                end
            end

            // Hold a word until it is written, 8PSK engine 1 may wait a cycle
            assign word_load = psk8 ? psk8_pending_load[k] : word_end;
            assign pending_next = psk8 ? psk8_pending_load[k] || (pending_reg[k] && !issue[k]) : word_end;

            always @(posedge clk) begin
                if (word_load) begin
                    pending_word_reg[k*WORD_W+:WORD_W] <= psk8 ? psk8_pending_addr[k*WORD_W+:WORD_W]
                                                               : llr_word[k*WORD_W+:WORD_W];
                end
            end

            always @(posedge clk) begin
                if (!rst_n || eq_abort) begin
                    pending_reg[k] <= 1'b0;
                end else begin
                    pending_reg[k] <= pending_next;
                end
            end

            assign gather[k*XC_W+:XC_W] = gather_reg;
        end
    endgenerate

    assign write_any = pending_reg[0] || pending_reg[1];
    assign xe_wr_en = write_any;
    assign xe_wr_addr = issue[0] ? pending_word_reg[0+:WORD_W] : pending_word_reg[WORD_W+:WORD_W];
    assign xe_wr_data = issue[0] ? (psk8 ? psk8_pending_data[0+:XC_W] : gather[0+:XC_W])
                                 : (psk8 ? psk8_pending_data[XC_W+:XC_W] : gather[XC_W+:XC_W]);

    // Count the written words of either schedule
    assign written_next = pass_start ? {COUNT_W{1'b0}} : written_reg + write_any;

    always @(posedge clk) begin
        if (!rst_n) begin
            written_reg <= {COUNT_W{1'b0}};
        end else begin
            written_reg <= written_next;
        end
    end

    // 8PSK schedule
    srg_bcjr_psk8 u_psk8 (
        .clk            (clk),
        .rst_n          (rst_n),
        .eq_start       (pass_start && start_psk8),
        .eq_abort       (eq_abort),
        .eq_done        (psk8_done),
        .eq_busy        (psk8_busy),
        .first_pass     (first_pass_reg),
        .words          (words_reg),
        .written        (written_reg),
        .sym_request    (psk8_sym_request),
        .xe_request     (psk8_xe_request),
        .xe_rd_data     (xe_rd_data),
        .table_start    (psk8_table_start),
        .table_done     (table_done),
        .fwd_clear      (psk8_fwd_clear),
        .m_sample       (psk8_sample),
        .m_prior        (psk8_prior),
        .m_tag          (psk8_tag),
        .m_context      (psk8_context),
        .sample_load    (psk8_sample_load),
        .sample_words   (slot_words),
        .low_next_words (psk8_low_next),
        .low_words      (low_words),
        .copy_load      (psk8_copy_load),
        .copy_next      (psk8_copy_next),
        .copy           (copy_reg),
        .handoff_write  (psk8_handoff_write),
        .handoff_entry  (psk8_handoff_entry),
        .handoff_data   (psk8_handoff_data),
        .handoff_entries(handoff_reg),
        .llr_valid      (llr_valid),
        .llr_word       (llr_word),
        .llr_offset     (llr_offset),
        .llr_ext        (llr_ext),
        .gather_take    (psk8_gather_take),
        .gather_next    (psk8_gather_next),
        .gather         (gather),
        .pending_load   (psk8_pending_load),
        .pending_addr   (psk8_pending_addr),
        .pending_data   (psk8_pending_data)
    );

    // Select the schedule of the pass's modulation
    //
    // The mode register of srg_eq loads in the start cycle, so the energy
    // table start of that cycle is taken from either schedule.
    assign eq_done     = psk8 ? psk8_done : qpsk_done;
    assign eq_busy     = psk8 ? psk8_busy : qpsk_busy;
    assign table_start = psk8_table_start || qpsk_table_start;
    assign fwd_clear   = psk8 ? psk8_fwd_clear : qpsk_fwd_clear;
    assign m_sample    = psk8 ? psk8_sample : qpsk_sample;
    assign m_prior     = psk8 ? psk8_prior : qpsk_prior;
    assign m_tag       = psk8 ? psk8_tag : qpsk_tag;
    assign m_context   = psk8 ? {(STREAMS * CONTEXT_W) {1'b0}} : qpsk_context;
    assign m_context8  = psk8 ? psk8_context : {(STREAMS * CONTEXT8_W) {1'b0}};
    assign idle        = !qpsk_busy && !psk8_busy;

endmodule
