// Pilot tap estimator

`include "srg_defs.vh"

module srg_pilot (
    input wire clk,
    input wire rst_n,
    input wire abort,

    input wire                        pilot_valid,
    input wire                        pilot_first,
    input wire                        pilot_last,
    input wire [                15:0] pilot_data,
    input wire [`SRG_PILOT_SEQ_W-1:0] pilot_seq,
    input wire [                 1:0] pilot_periods,
    input wire [                 1:0] pilot_mode,
    input wire [  `SRG_SLOT_ID_W-1:0] pilot_slot,
    input wire [                15:0] pilot_tag,

    output wire                      est_valid,
    output wire [`SRG_SLOT_ID_W-1:0] est_slot,
    output wire [               1:0] est_mode,
    output wire [  `SRG_TAPS*16-1:0] est_taps,
    output wire [  `SRG_EXTRA_W-1:0] est_extra,
    output wire                      est_sat,
    output wire [              15:0] est_tag
);

    localparam TAPS = `SRG_EST_TAPS;
    localparam MAIN_TAPS = `SRG_TAPS;
    localparam SAMPLE_W = `SRG_SAMPLE_W;
    localparam TAP_W = `SRG_TAP_W;
    localparam ACC_W = `SRG_EST_ACC_W;
    localparam SUM_W = SAMPLE_W + 1;
    localparam ROUND_W = ACC_W + 1;
    localparam SHIFT_MIN = 4;
    localparam SHIFTED_W = ROUND_W - SHIFT_MIN;
    localparam PERIOD = `SRG_PILOT_PERIOD;
    localparam PREFIX = `SRG_PILOT_PREFIX;
    localparam SEQ_W = `SRG_PILOT_SEQ_W;
    localparam SLOT_W = `SRG_SLOT_ID_W;
    localparam TAG_W = 16;
    localparam COUNT_W = 4;
    localparam [COUNT_W-1:0] COUNT_ONE = 1;
    localparam [COUNT_W-1:0] COUNT_WARM = PREFIX;
    localparam signed [SHIFTED_W-1:0] LIMIT_HIGH = 127;
    localparam signed [SHIFTED_W-1:0] LIMIT_LOW = -128;
    localparam [ROUND_W-1:0] HALF_PERIOD = PERIOD / 2;

    // Round and limit one correlation sum
    //
    // Returns the 8-bit estimate and, above it, the limit flag.
    function [TAP_W:0] round_limit;
        input [ACC_W-1:0] sum;
        input [1:0] periods;
        reg signed [  ROUND_W-1:0] rounded;
        reg signed [SHIFTED_W-1:0] shifted;
        begin
            rounded = $signed({sum[ACC_W-1], sum}) + $signed(HALF_PERIOD << periods);
            case (periods)
                2'd0:    shifted = rounded[ROUND_W-1:SHIFT_MIN];
                2'd1:    shifted = {{1{rounded[ROUND_W-1]}}, rounded[ROUND_W-1:SHIFT_MIN+1]};
                2'd2:    shifted = {{2{rounded[ROUND_W-1]}}, rounded[ROUND_W-1:SHIFT_MIN+2]};
                default: shifted = {{3{rounded[ROUND_W-1]}}, rounded[ROUND_W-1:SHIFT_MIN+3]};
            endcase
            if (shifted > LIMIT_HIGH) begin
                round_limit = {1'b1, LIMIT_HIGH[TAP_W-1:0]};
            end else if (shifted < LIMIT_LOW) begin
                round_limit = {1'b1, LIMIT_LOW[TAP_W-1:0]};
            end else begin
                round_limit = {1'b0, shifted[TAP_W-1:0]};
            end
        end
    endfunction

    genvar k;
    genvar c;

    // Sample transfer events
    wire take;
    wire take_first;
    wire take_last;
    wire clear;

    assign take       = pilot_valid && !abort;
    assign take_first = take && pilot_first;
    assign take_last  = take && pilot_last;
    assign clear      = !rst_n || abort || take_first;

    // Count the prefix samples
    reg  [COUNT_W-1:0] count_reg;
    reg  [COUNT_W-1:0] count_next;
    wire               accumulate;

    always @(*) begin
        count_next = count_reg;
        if (take_first) begin
            count_next = COUNT_ONE;
        end else if (take && count_reg != COUNT_WARM) begin
            count_next = count_reg + COUNT_ONE;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg <= {COUNT_W{1'b0}};
        end else begin
            count_reg <= count_next;
        end
    end

    assign accumulate = take && !pilot_first && (count_reg == COUNT_WARM);

    // Rotate the pilot sequence
    //
    // Symbol d of window_reg is the pilot symbol d steps before the next
    // sample. Sample 0 loads the window of sample 1, whose symbol d is
    // sequence symbol (9 - d) mod 16, and each later sample rotates it by one.
    reg  [SEQ_W-1:0] window_reg;
    wire [SEQ_W-1:0] window_start;

    generate
        for (k = 0; k < PERIOD; k = k + 1) begin : g_window
            localparam SOURCE = (PERIOD + PREFIX + 1 - k) % PERIOD;

            assign window_start[2*k+:2] = pilot_seq[2*SOURCE+:2];
        end
    endgenerate

    always @(posedge clk) begin
        if (take_first) begin
            window_reg <= window_start;
        end else if (take) begin
            window_reg <= {window_reg[SEQ_W-3:0], window_reg[SEQ_W-1:SEQ_W-2]};
        end
    end

    // Form the shared sums
    wire signed [SAMPLE_W-1:0] sample_i;
    wire signed [SAMPLE_W-1:0] sample_q;
    wire signed [   SUM_W-1:0] sum_plus;
    wire signed [   SUM_W-1:0] sum_minus;
    wire        [   ACC_W-1:0] plus_wide;
    wire        [   ACC_W-1:0] minus_wide;

    assign sample_i   = pilot_data[SAMPLE_W-1:0];
    assign sample_q   = pilot_data[2*SAMPLE_W-1:SAMPLE_W];
    assign sum_plus   = sample_i + sample_q;
    assign sum_minus  = sample_i - sample_q;
    assign plus_wide  = {{(ACC_W - SUM_W) {sum_plus[SUM_W-1]}}, sum_plus};
    assign minus_wide = {{(ACC_W - SUM_W) {sum_minus[SUM_W-1]}}, sum_minus};

    // Accumulate the correlations
    //
    // Symbol u = b_I + 2 b_Q adds +S, -D, +D, -S to cI and -D, -S, +S, +D
    // to cQ (S = yI + yQ, D = yI - yQ). A negative term is the inverse plus
    // a carry into the accumulator.
    wire [2*TAPS*ACC_W-1:0] total;

    generate
        for (k = 0; k < TAPS; k = k + 1) begin : g_tap
            wire [1:0] symbol;

            assign symbol = window_reg[2*k+:2];

            for (c = 0; c < 2; c = c + 1) begin : g_component
                localparam LSB = (2 * k + c) * ACC_W;

                reg  [ACC_W-1:0] acc_reg;
                wire             use_plus;
                wire             negative;
                wire [ACC_W-1:0] term;

                if (c == 0) begin : g_i
                    assign use_plus = (symbol[0] == symbol[1]);
                    assign negative = symbol[0];
                end else begin : g_q
                    assign use_plus = (symbol[0] != symbol[1]);
                    assign negative = !symbol[1];
                end

                assign term = (use_plus ? plus_wide : minus_wide) ^ {ACC_W{negative}};
                assign total[LSB+:ACC_W] = acc_reg + term + {{(ACC_W - 1) {1'b0}}, negative};

                always @(posedge clk) begin
                    if (clear) begin
                        acc_reg <= {ACC_W{1'b0}};
                    end else if (accumulate) begin
                        acc_reg <= total[LSB+:ACC_W];
                    end
                end
            end
        end
    endgenerate

    // Stage 1: final sums of the preamble
    //
    // The last sample is always past the prefix, so its terms are included.
    reg [2*TAPS*ACC_W-1:0] final_reg;
    reg [             1:0] periods1_reg;
    reg [             1:0] mode1_reg;
    reg [      SLOT_W-1:0] slot1_reg;
    reg [       TAG_W-1:0] tag1_reg;
    reg                    valid1_reg;

    always @(posedge clk) begin
        if (take_last) begin
            final_reg    <= total;
            periods1_reg <= pilot_periods;
            mode1_reg    <= pilot_mode;
            slot1_reg    <= pilot_slot;
            tag1_reg     <= pilot_tag;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid1_reg <= 1'b0;
        end else begin
            valid1_reg <= take_last;
        end
    end

    // Stage 2: rounded and limited taps
    wire [2*TAPS*TAP_W-1:0] taps_next;
    wire [      2*TAPS-1:0] limit_next;

    generate
        for (k = 0; k < 2 * TAPS; k = k + 1) begin : g_round
            wire [TAP_W:0] result;

            assign result = round_limit(final_reg[k*ACC_W+:ACC_W], periods1_reg);
            assign taps_next[k*TAP_W+:TAP_W] = result[TAP_W-1:0];
            assign limit_next[k] = result[TAP_W];
        end
    endgenerate

    reg [2*TAPS*TAP_W-1:0] taps2_reg;
    reg                    sat2_reg;
    reg [             1:0] mode2_reg;
    reg [      SLOT_W-1:0] slot2_reg;
    reg [       TAG_W-1:0] tag2_reg;
    reg                    valid2_reg;

    always @(posedge clk) begin
        if (valid1_reg) begin
            taps2_reg <= taps_next;
            sat2_reg  <= |limit_next;
            mode2_reg <= mode1_reg;
            slot2_reg <= slot1_reg;
            tag2_reg  <= tag1_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid2_reg <= 1'b0;
        end else begin
            valid2_reg <= valid1_reg && !abort;
        end
    end

    // Outputs
    //
    // An abort or reset in the publication cycle still drops the estimate,
    // so the pulse is gated here rather than only in the register.
    assign est_valid = valid2_reg && !abort && rst_n;
    assign est_slot  = slot2_reg;
    assign est_mode  = mode2_reg;
    assign est_taps  = taps2_reg[MAIN_TAPS*2*TAP_W-1:0];
    assign est_extra = taps2_reg[TAPS*2*TAP_W-1:MAIN_TAPS*2*TAP_W];
    assign est_sat   = sat2_reg;
    assign est_tag   = tag2_reg;

endmodule
