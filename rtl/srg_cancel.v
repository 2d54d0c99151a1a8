// Interference cancellation front end

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_cancel (
    input wire clk,
    input wire rst_n,

    input wire                    table_start,
    input wire [`SRG_EXTRA_W-1:0] extra,

    input wire [ `SRG_EQ_SAMPLE_W-1:0] s_sample,
    input wire [  `SRG_EQ_PRIOR_W-1:0] s_prior,
    input wire [    `SRG_EQ_TAG_W-1:0] s_tag,
    input wire [`SRG_EQ_CONTEXT_W-1:0] s_context,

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

    genvar k;
    genvar c;
    genvar p;

    // Capture the extra taps of the pass
    reg [`SRG_EXTRA_W-1:0] extra_reg;

    always @(posedge clk) begin
        if (table_start) begin
            extra_reg <= extra;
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

    // Outputs
    wire sample_limited;

    assign sample_limited = valid2_reg && limited_reg;

    assign m_sample = sample2_reg;
    assign m_prior = prior2_reg;
    assign m_tag = {tag2_reg, valid2_reg};

endmodule
