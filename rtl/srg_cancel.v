// Interference cancellation front end

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_cancel (
    input wire clk,
    input wire rst_n,

    input wire                    table_start,
    input wire                    psk8,
    input wire [`SRG_EXTRA_W-1:0] extra,
    input wire [2*`SRG_TAP_W-1:0] main_tap,

    input wire [  `SRG_EQ_SAMPLE_W-1:0] s_sample,
    input wire [   `SRG_EQ_PRIOR_W-1:0] s_prior,
    input wire [     `SRG_EQ_TAG_W-1:0] s_tag,
    input wire [ `SRG_EQ_CONTEXT_W-1:0] s_context,
    input wire [`SRG_EQ_CONTEXT8_W-1:0] s_context8,

    output wire [`SRG_EQ_SAMPLE_W-1:0] m_sample,
    output wire [ `SRG_EQ_PRIOR_W-1:0] m_prior,
    output wire [   `SRG_EQ_TAG_W-1:0] m_tag
);

    localparam TAPS = `SRG_EXTRA_TAPS;
    localparam TAP_W = `SRG_TAP_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam IDX_W = `SRG_XCODE_IDX_W;
    localparam CODES = `SRG_XCODE_LEVELS;
    localparam MAG_W = `SRG_XCODE_MAG_W;
    localparam SAMPLE_W = `SRG_SAMPLE_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam TAG_W = `SRG_EQ_TAG_W;
    localparam VALID = `SRG_EQ_TAG_VALID;
    localparam DATA_W = TAG_W - VALID - 1;
    localparam SUM_W = `SRG_CANCEL_W;
    localparam SHIFT = `SRG_SOFT_FRAC + 1;
    localparam SHIFTED_W = SUM_W - SHIFT;
    localparam BITS = 2 * TAPS;
    localparam PRODUCTS = 2 * TAPS;
    localparam PARTS = 2 * PRODUCTS;
    localparam LEVEL_W = 3;
    localparam DIGITS_W = 7;
    localparam FINE_LSB = 0;
    localparam COARSE_LSB = 3;
    localparam FINE_NEGATIVE = 6;
    localparam [SHIFT-1:0] ROUND = (1 << (SHIFT - 1)) - 1;
    localparam signed [SHIFTED_W-1:0] LIMIT_HIGH = `SRG_SAMPLE_MAX;
    localparam signed [SHIFTED_W-1:0] LIMIT_LOW = `SRG_SAMPLE_MIN;
    localparam HALF = `SRG_EQ_TAG_HALF;
    localparam SYMBOLS8 = `SRG_PSK8_CANCEL_TAPS;
    localparam MAG8_W = 5;
    localparam TABLE8_W = 2 * LEVEL_W + 1;
    localparam SOFT8_SHIFT = `SRG_PSK8_SOFT_FRAC + `SRG_SOFT_FRAC;
    localparam SOFT8_HALF = 1 << (SOFT8_SHIFT - 1);
    localparam SOFT8_BASE = (1 << `SRG_SOFT_FRAC) * `SRG_PSK8_SOFT_C;
    localparam DIGITS8 = 3;
    localparam DIGIT_W = 3;
    localparam DIGITS8_W = DIGITS8 * DIGIT_W;
    localparam DIGIT_ONE = 0;
    localparam DIGIT_TWO = 1;
    localparam DIGIT_NEGATIVE = 2;
    localparam PARTS8 = SYMBOLS8 * 2 * DIGITS8;

    // Soft value level of an a-priori magnitude
    //
    // Levels 0 to 7 stand for T(|A|) = 0, 4, 7, 10, 12, 14, 15 and 16.
    function [LEVEL_W-1:0] soft_level;
        input [MAG_W-1:0] magnitude;
        begin
            case (magnitude)
                5'd0:       soft_level = 3'd0;
                5'd1:       soft_level = 3'd1;
                5'd2:       soft_level = 3'd2;
                5'd3:       soft_level = 3'd3;
                5'd4:       soft_level = 3'd4;
                5'd5, 5'd6: soft_level = 3'd5;
                5'd7, 5'd8: soft_level = 3'd6;
                default:    soft_level = 3'd7;
            endcase
        end
    endfunction

    // Level of each magnitude index of the decoder's code table
    function [CODES*LEVEL_W-1:0] index_levels;
        input [`SRG_XCODE_TABLE_W-1:0] magnitudes;
        integer q;
        begin
            index_levels = {(CODES * LEVEL_W) {1'b0}};
            for (q = 0; q < CODES; q = q + 1) begin
                index_levels[q*LEVEL_W+:LEVEL_W] = soft_level(magnitudes[q*MAG_W+:MAG_W]);
            end
        end
    endfunction

    localparam [CODES*LEVEL_W-1:0] INDEX_LEVELS = index_levels(`SRG_LAMBDA_D);

    // Soft value of a level in sixteenths
    function integer level_value;
        input [LEVEL_W-1:0] level;
        begin
            case (level)
                3'd0:    level_value = 0;
                3'd1:    level_value = 4;
                3'd2:    level_value = 7;
                3'd3:    level_value = 10;
                3'd4:    level_value = 12;
                3'd5:    level_value = 14;
                3'd6:    level_value = 15;
                default: level_value = 16;
            endcase
        end
    endfunction

    // 8PSK soft magnitudes
    //
    // Entry {level, flip, level2} is the I magnitude of a bit at level and a
    // third bit at level2, the third bit negative when flip is set. The Q
    // magnitude takes the same table with flip inverted.
    function [(1<<TABLE8_W)*MAG8_W-1:0] psk8_magnitudes;
        input integer cosine;
        input integer sine;
        integer entry;
        integer outer;
        integer third;
        integer rounded;
        begin
            psk8_magnitudes = {((1 << TABLE8_W) * MAG8_W) {1'b0}};
            for (entry = 0; entry < (1 << TABLE8_W); entry = entry + 1) begin
                outer = level_value(entry[2*LEVEL_W:LEVEL_W+1]);
                third = level_value(entry[LEVEL_W-1:0]);
                if (entry[LEVEL_W]) begin
                    third = -third;
                end
                rounded = (outer * (cosine + sine * third) + SOFT8_HALF) >> SOFT8_SHIFT;
                psk8_magnitudes[entry*MAG8_W+:MAG8_W] = rounded[MAG8_W-1:0];
            end
        end
    endfunction

    localparam [(1<<TABLE8_W)*MAG8_W-1:0] PSK8_MAGNITUDES = psk8_magnitudes(
        SOFT8_BASE, `SRG_PSK8_SOFT_D
    );

    // Radix-4 digits of the 8PSK soft magnitudes
    //
    // Digit i of an entry has the weight 4^i and the value -2 to 2, held as
    // {negative, two, one}. Magnitudes stay below 32, so three digits hold
    // each of them exactly.
    function [(1<<TABLE8_W)*DIGITS8_W-1:0] psk8_digits;
        input [(1<<TABLE8_W)*MAG8_W-1:0] magnitudes;
        integer entry;
        integer q;
        reg [MAG8_W+1:0] bits;
        reg [DIGIT_W-1:0] digit;
        begin
            psk8_digits = {((1 << TABLE8_W) * DIGITS8_W) {1'b0}};
            for (entry = 0; entry < (1 << TABLE8_W); entry = entry + 1) begin
                bits = {1'b0, magnitudes[entry*MAG8_W+:MAG8_W], 1'b0};
                for (q = 0; q < DIGITS8; q = q + 1) begin
                    case (bits[2*q+:3])
                        3'b001, 3'b010: digit = 3'b001;
                        3'b011:         digit = 3'b010;
                        3'b100:         digit = 3'b110;
                        3'b101, 3'b110: digit = 3'b101;
                        default:        digit = 3'b000;
                    endcase
                    psk8_digits[(entry*DIGITS8+q)*DIGIT_W+:DIGIT_W] = digit;
                end
            end
        end
    endfunction

    localparam [(1<<TABLE8_W)*DIGITS8_W-1:0] PSK8_DIGITS = psk8_digits(PSK8_MAGNITUDES);

    // Signed digits of a level
    //
    // Each soft value is a coarse digit (4, 8 or 16) plus or minus a fine
    // digit (1, 2 or 4), so a product takes two shifted taps and no
    // multiplier.
    function [DIGITS_W-1:0] level_digits;
        input [LEVEL_W-1:0] level;
        begin
            case (level)
                3'd0:    level_digits = 7'b0_000_000;  // 0
                3'd1:    level_digits = 7'b0_001_000;  // 4
                3'd2:    level_digits = 7'b1_010_001;  // 8 - 1
                3'd3:    level_digits = 7'b0_010_010;  // 8 + 2
                3'd4:    level_digits = 7'b0_010_100;  // 8 + 4
                3'd5:    level_digits = 7'b1_100_010;  // 16 - 2
                3'd6:    level_digits = 7'b1_100_001;  // 16 - 1
                default: level_digits = 7'b0_100_000;  // 16
            endcase
        end
    endfunction

    // Sum the partial products and their carries
    function [SUM_W-1:0] sum_parts;
        input [PARTS*SUM_W-1:0] parts;
        input [PARTS-1:0] carries;
        integer n;
        begin
            sum_parts = {SUM_W{1'b0}};
            for (n = 0; n < PARTS; n = n + 1) begin
                sum_parts = sum_parts + parts[n*SUM_W+:SUM_W] + {{(SUM_W - 1) {1'b0}}, carries[n]};
            end
        end
    endfunction

    function [SUM_W-1:0] sum_parts8;
        input [PARTS8*SUM_W-1:0] parts;
        input [PARTS8-1:0] carries;
        integer n;
        begin
            sum_parts8 = {SUM_W{1'b0}};
            for (n = 0; n < PARTS8; n = n + 1) begin
                sum_parts8 = sum_parts8 + parts[n*SUM_W+:SUM_W] + {{(SUM_W - 1) {1'b0}}, carries[n]};
            end
        end
    endfunction

    genvar k;
    genvar c;
    genvar p;
    genvar m;
    genvar i;

    // Capture the extra taps of the pass
    reg [`SRG_EXTRA_W-1:0] extra_reg;

    always @(posedge clk) begin
        if (table_start) begin
            extra_reg <= extra;
        end
    end

    // Capture tap L for 8PSK
    reg [2*TAP_W-1:0] main_tap_reg;

    always @(posedge clk) begin
        if (table_start) begin
            main_tap_reg <= main_tap;
        end
    end

    // Stage 1: soft value levels and signs of the context codes
    reg  [BITS*LEVEL_W-1:0] level_reg;
    reg  [        BITS-1:0] sign_reg;
    reg  [  2*SAMPLE_W-1:0] sample1_reg;
    reg  [     PRIOR_W-1:0] prior1_reg;
    reg  [      DATA_W-1:0] tag1_reg;
    reg                     valid1_reg;
    wire [BITS*LEVEL_W-1:0] level_next;
    wire [        BITS-1:0] sign_next;

    generate
        for (k = 0; k < BITS; k = k + 1) begin : g_level
            wire [IDX_W-1:0] index;

            assign index = s_context[k*CODE_W+:IDX_W];
            assign level_next[k*LEVEL_W+:LEVEL_W] = INDEX_LEVELS[index*LEVEL_W+:LEVEL_W];
            assign sign_next[k] = s_context[k*CODE_W+`SRG_XCODE_SIGN];
        end
    endgenerate

    always @(posedge clk) begin
        level_reg   <= level_next;
        sign_reg    <= sign_next;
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

    // Stage 2: products, cancelled sample and limit
    //
    // y - ((I + 16) >> 5) equals (32 y + 15 - I) >> 5, so the rounding and
    // the subtraction join the sum of the products. Component 0 (I) adds
    // gQ xsQ and subtracts gI xsI, component 1 (Q) subtracts gI xsQ and
    // gQ xsI, for each extra tap j. Product p takes tap j = p / 2 and the
    // soft symbol of context pair j.
    wire [2*SAMPLE_W-1:0] sample_next;
    wire [           1:0] limit_next;

    generate
        for (c = 0; c < 2; c = c + 1) begin : g_component
            wire        [PARTS*SUM_W-1:0] parts;
            wire        [      PARTS-1:0] carries;
            wire signed [   SAMPLE_W-1:0] y;
            wire signed [      SUM_W-1:0] y_wide;
            wire signed [      SUM_W-1:0] sum;
            wire signed [  SHIFTED_W-1:0] shifted;
            wire                          above;
            wire                          below;

            for (p = 0; p < PRODUCTS; p = p + 1) begin : g_product
                localparam J = p / 2;
                localparam Q_BIT = (p % 2 == 0) ? 1 : 0;
                localparam Q_TAP = (p % 2 == c) ? 1 : 0;
                localparam TAP = 2 * J + Q_TAP;
                localparam BIT = 2 * J + Q_BIT;
                localparam [0:0] NEGATE = (c == 0 && Q_BIT == 1) ? 1'b0 : 1'b1;

                wire [   TAP_W-1:0] tap;
                wire [   SUM_W-1:0] tap_wide;
                wire [DIGITS_W-1:0] digits;
                wire [   SUM_W-1:0] coarse;
                wire [   SUM_W-1:0] fine;
                wire                coarse_negative;
                wire                fine_negative;

                assign tap = extra_reg[TAP*TAP_W+:TAP_W];
                assign tap_wide = {{(SUM_W - TAP_W) {tap[TAP_W-1]}}, tap};
                assign digits = level_digits(level_reg[BIT*LEVEL_W+:LEVEL_W]);

                // Select the shifted taps
                assign coarse = (digits[COARSE_LSB] ? tap_wide << 2 : {SUM_W{1'b0}})
                              | (digits[COARSE_LSB+1] ? tap_wide << 3 : {SUM_W{1'b0}})
                              | (digits[COARSE_LSB+2] ? tap_wide << 4 : {SUM_W{1'b0}});
                assign fine = (digits[FINE_LSB] ? tap_wide : {SUM_W{1'b0}})
                            | (digits[FINE_LSB+1] ? tap_wide << 1 : {SUM_W{1'b0}})
                            | (digits[FINE_LSB+2] ? tap_wide << 2 : {SUM_W{1'b0}});

                // Negate as the inverse plus a carry
                assign coarse_negative = sign_reg[BIT] ^ NEGATE;
                assign fine_negative = coarse_negative ^ digits[FINE_NEGATIVE];

                assign parts[2*p*SUM_W+:SUM_W] = coarse ^ {SUM_W{coarse_negative}};
                assign parts[(2*p+1)*SUM_W+:SUM_W] = fine ^ {SUM_W{fine_negative}};
                assign carries[2*p] = coarse_negative;
                assign carries[2*p+1] = fine_negative;
            end

            assign y = sample1_reg[c*SAMPLE_W+:SAMPLE_W];
            assign y_wide = {{(SUM_W - SAMPLE_W - SHIFT) {y[SAMPLE_W-1]}}, y, ROUND};

            assign sum = y_wide + sum_parts(parts, carries);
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

    // 8PSK soft symbols of the context as digits
    //
    // Symbol m of the context is symbol n-L-m. Its I value takes the
    // magnitude of code 3m scaled by code 3m+2 and the sign of code 3m, its Q
    // value likewise with code 3m+1 and the third bit negated. The sign of the
    // code flips the negative bit of every digit, so no negation follows the
    // table.
    wire [SYMBOLS8*2*DIGITS8_W-1:0] digits8;

    generate
        for (m = 0; m < SYMBOLS8; m = m + 1) begin : g_soft8
            wire [ CODE_W-1:0] third;
            wire [LEVEL_W-1:0] third_level;

            assign third = s_context8[(3*m+2)*CODE_W+:CODE_W];
            assign third_level = INDEX_LEVELS[third[IDX_W-1:0]*LEVEL_W+:LEVEL_W];

            for (c = 0; c < 2; c = c + 1) begin : g_axis
                localparam [0:0] FLIP = (c == 1) ? 1'b1 : 1'b0;

                wire [   CODE_W-1:0] code;
                wire [  LEVEL_W-1:0] level;
                wire [ TABLE8_W-1:0] entry;
                wire [DIGITS8_W-1:0] magnitude_digits;

                assign code = s_context8[(3*m+c)*CODE_W+:CODE_W];
                assign level = INDEX_LEVELS[code[IDX_W-1:0]*LEVEL_W+:LEVEL_W];
                assign entry = {level, third[`SRG_XCODE_SIGN] ^ FLIP, third_level};
                assign magnitude_digits = PSK8_DIGITS[entry*DIGITS8_W+:DIGITS8_W];

                for (i = 0; i < DIGITS8; i = i + 1) begin : g_digit
                    localparam AT = ((2 * m + c) * DIGITS8 + i) * DIGIT_W;

                    assign digits8[AT+DIGIT_ONE] = magnitude_digits[i*DIGIT_W+DIGIT_ONE];
                    assign digits8[AT+DIGIT_TWO] = magnitude_digits[i*DIGIT_W+DIGIT_TWO];
                    assign digits8[AT+DIGIT_NEGATIVE] = magnitude_digits[i*DIGIT_W+DIGIT_NEGATIVE]
                                                      ^ code[`SRG_XCODE_SIGN];
                end
            end
        end
    endgenerate

    // Keep the digits of the first half
    reg [SYMBOLS8*2*DIGITS8_W-1:0] digits8_reg;

    always @(posedge clk) begin
        digits8_reg <= digits8;
    end

    // 8PSK sum, cancelled sample and limit
    //
    // The first cycle of a step only reads the context, and the second cycle
    // takes all five taps from the registered digits, so the context input
    // reaches no adder. Component 0 (I) adds gQ xsQ and subtracts gI xsI,
    // component 1 (Q) subtracts gI xsQ and gQ xsI, for each tap k = L+m
    // and context symbol m. Product p takes tap component p and, for p = 1,
    // the other soft axis, and each of its digits selects the tap shifted by
    // the digit's weight.
    wire                            second;
    wire [2*TAPS*TAP_W+2*TAP_W-1:0] taps8;
    wire [          2*SAMPLE_W-1:0] sample8_next;
    wire [                     1:0] limit8_next;

    assign second = psk8 && valid1_reg && !tag1_reg[HALF-VALID-1];
    assign taps8  = {extra_reg, main_tap_reg};

    generate
        for (c = 0; c < 2; c = c + 1) begin : g_component8
            wire        [PARTS8*SUM_W-1:0] parts;
            wire        [      PARTS8-1:0] carries;
            wire signed [    SAMPLE_W-1:0] y;
            wire signed [       SUM_W-1:0] y_wide;
            wire signed [       SUM_W-1:0] total;
            wire signed [   SHIFTED_W-1:0] shifted;
            wire                           above;
            wire                           below;

            for (m = 0; m < SYMBOLS8; m = m + 1) begin : g_symbol
                for (p = 0; p < 2; p = p + 1) begin : g_product
                    localparam AXIS = 2 * m + ((p == 0) ? c : 1 - c);
                    localparam [0:0] NEGATE = (p == 0 || c == 1) ? 1'b1 : 1'b0;

                    wire [TAP_W-1:0] tap;
                    wire [SUM_W-1:0] tap_wide;

                    assign tap = taps8[(2*m+p)*TAP_W+:TAP_W];
                    assign tap_wide = {{(SUM_W - TAP_W) {tap[TAP_W-1]}}, tap};

                    for (i = 0; i < DIGITS8; i = i + 1) begin : g_digit
                        localparam PART = (2 * m + p) * DIGITS8 + i;

                        wire [DIGIT_W-1:0] digit;
                        wire [  SUM_W-1:0] chosen;
                        wire               negative;

                        assign digit = digits8_reg[(AXIS*DIGITS8+i)*DIGIT_W+:DIGIT_W];

                        // Select the tap at the digit's weight
                        assign chosen = (digit[DIGIT_ONE] ? tap_wide << (2 * i) : {SUM_W{1'b0}})
                                      | (digit[DIGIT_TWO] ? tap_wide << (2 * i + 1) : {SUM_W{1'b0}});

                        // Negate as the inverse plus a carry
                        assign negative = digit[DIGIT_NEGATIVE] ^ NEGATE;

                        assign parts[PART*SUM_W+:SUM_W] = chosen ^ {SUM_W{negative}};
                        assign carries[PART] = negative;
                    end
                end
            end

            assign y = sample1_reg[c*SAMPLE_W+:SAMPLE_W];
            assign y_wide = {{(SUM_W - SAMPLE_W - SHIFT) {y[SAMPLE_W-1]}}, y, ROUND};

            assign total = y_wide + sum_parts8(parts, carries);
            assign shifted = total[SUM_W-1:SHIFT];
            assign above = (shifted > LIMIT_HIGH);
            assign below = (shifted < LIMIT_LOW);

            assign sample8_next[c*SAMPLE_W+:SAMPLE_W] = above ? LIMIT_HIGH[SAMPLE_W-1:0]
                                                      : below ? LIMIT_LOW[SAMPLE_W-1:0]
                                                      : shifted[SAMPLE_W-1:0];
            assign limit8_next[c] = above || below;
        end
    endgenerate

    // Keep the sample for both halves of the step
    reg [2*SAMPLE_W-1:0] sample8_reg;
    reg                  limited8_reg;

    always @(posedge clk) begin
        if (second) begin
            sample8_reg  <= sample8_next;
            limited8_reg <= |limit8_next;
        end
    end

    // Outputs
    wire sample_limited;

    assign sample_limited = valid2_reg && (psk8 ? limited8_reg : limited_reg);

    assign m_sample = psk8 ? sample8_reg : sample2_reg;
    assign m_prior = prior2_reg;
    assign m_tag = {tag2_reg, valid2_reg};

endmodule
