// Interference cancellation front end

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_cancel (
    input wire clk,
    input wire rst_n,

    input wire                    table_start,
    input wire [`SRG_EXTRA_W-1:0] extra,

    input wire [ `SRG_EQ_SAMPLE_W-1:0] s_sample,
    input wire [     2*`SRG_LLR_W-1:0] s_prior,
    input wire [    `SRG_EQ_TAG_W-1:0] s_tag,
    input wire [`SRG_EQ_CONTEXT_W-1:0] s_context,

    output wire [`SRG_EQ_SAMPLE_W-1:0] m_sample,
    output wire [    2*`SRG_LLR_W-1:0] m_prior,
    output wire [   `SRG_EQ_TAG_W-1:0] m_tag
);

    localparam TAPS = `SRG_EXTRA_TAPS;
    localparam TAP_W = `SRG_TAP_W;
    localparam LLR_W = `SRG_LLR_W;
    localparam SOFT_W = `SRG_SOFT_W;
    localparam SAMPLE_W = `SRG_SAMPLE_W;
    localparam PRIOR_W = 2 * `SRG_LLR_W;
    localparam TAG_W = `SRG_EQ_TAG_W;
    localparam VALID = `SRG_EQ_TAG_VALID;
    localparam DATA_W = TAG_W - VALID - 1;
    localparam SUM_W = `SRG_CANCEL_W;
    localparam SHIFT = `SRG_SOFT_FRAC + 1;
    localparam PRODUCT_W = TAP_W + SOFT_W - 1;
    localparam TERM_W = PRODUCT_W + 1;
    localparam HALF_W = PRODUCT_W + 2;
    localparam SHIFTED_W = SUM_W - SHIFT;
    localparam [SHIFT-1:0] ROUND = (1 << (SHIFT - 1)) - 1;
    localparam signed [SHIFTED_W-1:0] LIMIT_HIGH = `SRG_SAMPLE_MAX;
    localparam signed [SHIFTED_W-1:0] LIMIT_LOW = `SRG_SAMPLE_MIN;

    // Soft value table, sixteenths of tanh(a / 4)
    function [SOFT_W-1:0] soft_magnitude;
        input [LLR_W-1:0] magnitude;
        begin
            case (magnitude)
                6'd0:    soft_magnitude = 6'd0;
                6'd1:    soft_magnitude = 6'd4;
                6'd2:    soft_magnitude = 6'd7;
                6'd3:    soft_magnitude = 6'd10;
                6'd4:    soft_magnitude = 6'd12;
                6'd5:    soft_magnitude = 6'd14;
                6'd6:    soft_magnitude = 6'd14;
                6'd7:    soft_magnitude = 6'd15;
                6'd8:    soft_magnitude = 6'd15;
                default: soft_magnitude = 6'd16;
            endcase
        end
    endfunction

    // Soft value of an a-priori LLR
    function [SOFT_W-1:0] soft_value;
        input [LLR_W-1:0] llr;
        reg [ LLR_W-1:0] magnitude;
        reg [SOFT_W-1:0] value;
        begin
            magnitude  = llr[LLR_W-1] ? -llr : llr;
            value      = soft_magnitude(magnitude);
            soft_value = llr[LLR_W-1] ? -value : value;
        end
    endfunction

    genvar j;
    genvar c;

    // Capture the extra taps of the pass
    reg [`SRG_EXTRA_W-1:0] extra_reg;

    always @(posedge clk) begin
        if (table_start) begin
            extra_reg <= extra;
        end
    end

    // Stage 1: soft symbols, products and pair sums
    //
    // The terms carry the opposite sign of the interference, so stage 2
    // cancels it by adding.
    wire [2*TAPS*TERM_W-1:0] term;

    generate
        for (j = 0; j < TAPS; j = j + 1) begin : g_term
            wire signed [    TAP_W-1:0] tap_i;
            wire signed [    TAP_W-1:0] tap_q;
            wire signed [   SOFT_W-1:0] soft_i;
            wire signed [   SOFT_W-1:0] soft_q;
            wire signed [PRODUCT_W-1:0] ii;
            wire signed [PRODUCT_W-1:0] qq;
            wire signed [PRODUCT_W-1:0] iq;
            wire signed [PRODUCT_W-1:0] qi;
            wire signed [   TERM_W-1:0] ii_wide;
            wire signed [   TERM_W-1:0] qq_wide;
            wire signed [   TERM_W-1:0] iq_wide;
            wire signed [   TERM_W-1:0] qi_wide;

            assign tap_i = extra_reg[2*j*TAP_W+:TAP_W];
            assign tap_q = extra_reg[(2*j+1)*TAP_W+:TAP_W];
            assign soft_i = soft_value(s_context[2*j*LLR_W+:LLR_W]);
            assign soft_q = soft_value(s_context[(2*j+1)*LLR_W+:LLR_W]);

            assign ii = tap_i * soft_i;
            assign qq = tap_q * soft_q;
            assign iq = tap_i * soft_q;
            assign qi = tap_q * soft_i;
            assign ii_wide = {ii[PRODUCT_W-1], ii};
            assign qq_wide = {qq[PRODUCT_W-1], qq};
            assign iq_wide = {iq[PRODUCT_W-1], iq};
            assign qi_wide = {qi[PRODUCT_W-1], qi};

            assign term[j*TERM_W+:TERM_W] = qq_wide - ii_wide;
            assign term[(TAPS+j)*TERM_W+:TERM_W] = -iq_wide - qi_wide;
        end
    endgenerate

    reg  [  2*HALF_W-1:0] low_reg;
    reg  [  2*HALF_W-1:0] high_reg;
    reg  [2*SAMPLE_W-1:0] sample1_reg;
    reg  [   PRIOR_W-1:0] prior1_reg;
    reg  [    DATA_W-1:0] tag1_reg;
    reg                   valid1_reg;
    wire [  2*HALF_W-1:0] low_next;
    wire [  2*HALF_W-1:0] high_next;

    generate
        for (c = 0; c < 2; c = c + 1) begin : g_pair
            wire [TAPS*TERM_W-1:0] part;
            wire [     HALF_W-1:0] term0;
            wire [     HALF_W-1:0] term1;
            wire [     HALF_W-1:0] term2;
            wire [     HALF_W-1:0] term3;

            assign part = term[c*TAPS*TERM_W+:TAPS*TERM_W];
            assign term0 = {part[TERM_W-1], part[0+:TERM_W]};
            assign term1 = {part[2*TERM_W-1], part[TERM_W+:TERM_W]};
            assign term2 = {part[3*TERM_W-1], part[2*TERM_W+:TERM_W]};
            assign term3 = {part[4*TERM_W-1], part[3*TERM_W+:TERM_W]};

            assign low_next[c*HALF_W+:HALF_W] = term0 + term1;
            assign high_next[c*HALF_W+:HALF_W] = term2 + term3;
        end
    endgenerate

    always @(posedge clk) begin
        low_reg     <= low_next;
        high_reg    <= high_next;
        sample1_reg <= s_sample;
        prior1_reg  <= s_prior;
        tag1_reg    <= s_tag[TAG_W-1:VALID+1];
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid1_reg <= 1'b0;
        end else begin
            valid1_reg <= s_tag[VALID];
        end
    end

    // Stage 2: cancelled sample, rounded and limited
    //
    // y - ((I + 16) >> 5) equals (32 y - I + 15) >> 5, so the rounding and
    // the subtraction join the sum of the terms.
    wire [2*SAMPLE_W-1:0] sample_next;
    wire [           1:0] limit_next;

    generate
        for (c = 0; c < 2; c = c + 1) begin : g_limit
            wire signed [ SAMPLE_W-1:0] y;
            wire signed [   HALF_W-1:0] low;
            wire signed [   HALF_W-1:0] high;
            wire signed [    SUM_W-1:0] y_wide;
            wire signed [    SUM_W-1:0] low_wide;
            wire signed [    SUM_W-1:0] high_wide;
            wire signed [    SUM_W-1:0] sum;
            wire signed [SHIFTED_W-1:0] shifted;
            wire                        above;
            wire                        below;

            assign y = sample1_reg[c*SAMPLE_W+:SAMPLE_W];
            assign low = low_reg[c*HALF_W+:HALF_W];
            assign high = high_reg[c*HALF_W+:HALF_W];
            assign y_wide = {{(SUM_W - SAMPLE_W - SHIFT) {y[SAMPLE_W-1]}}, y, ROUND};
            assign low_wide = {{(SUM_W - HALF_W) {low[HALF_W-1]}}, low};
            assign high_wide = {{(SUM_W - HALF_W) {high[HALF_W-1]}}, high};

            assign sum = y_wide + low_wide + high_wide;
            assign shifted = sum[SUM_W-1:SHIFT];
            assign above = (shifted > LIMIT_HIGH);
            assign below = (shifted < LIMIT_LOW);

            assign sample_next[c*SAMPLE_W+:SAMPLE_W] = above ? LIMIT_HIGH[SAMPLE_W-1:0]
                                                     : below ? LIMIT_LOW[SAMPLE_W-1:0]
                                                     : shifted[SAMPLE_W-1:0];
            assign limit_next[c] = above || below;
        end
    endgenerate

    reg [2*SAMPLE_W-1:0] sample2_reg;
    reg [   PRIOR_W-1:0] prior2_reg;
    reg [    DATA_W-1:0] tag2_reg;
    reg                  valid2_reg;
    reg                  limited_reg;

    always @(posedge clk) begin
        sample2_reg <= sample_next;
        prior2_reg  <= prior1_reg;
        tag2_reg    <= tag1_reg;
        limited_reg <= |limit_next;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid2_reg <= 1'b0;
        end else begin
            valid2_reg <= valid1_reg;
        end
    end

    // Outputs
    wire sample_limited;

    assign sample_limited = valid2_reg && limited_reg;

    assign m_sample = sample2_reg;
    assign m_prior = prior2_reg;
    assign m_tag = {tag2_reg, valid2_reg};

endmodule
