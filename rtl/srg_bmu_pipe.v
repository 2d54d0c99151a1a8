// Branch metric pipeline

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_bmu_pipe #(
    parameter BACKWARD = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                                                psk8,
    input wire [                            `SRG_SCALE_W-1:0] sigma,
    input wire [        2*`SRG_TAPS*(`SRG_EQ_SCALED_W+1)-1:0] scaled_taps,
    input wire [2*(`SRG_PSK8_MEM+1)*(`SRG_EQ_SCALED_W+1)-1:0] scaled_odd,
    input wire [        `SRG_EQ_CLASSES*`SRG_EQ_ENERGY_W-1:0] energy,

    input wire [`SRG_EQ_SAMPLE_W-1:0] s_sample,
    input wire [ `SRG_EQ_PRIOR_W-1:0] s_prior,
    input wire [   `SRG_EQ_TAG_W-1:0] s_tag,

    output wire [  `SRG_EQ_TAG_W-1:0] m_tag,
    output wire [`SRG_EQ_GAMMA_W-1:0] m_gamma
);

    localparam TAPS = `SRG_TAPS;
    localparam BRANCHES = `SRG_BRANCHES;
    localparam SAMPLE_W = `SRG_SAMPLE_W;
    localparam SCALED_W = `SRG_EQ_SCALED_W + 1;
    localparam STATES = `SRG_STATES;
    localparam PSK8_MEM = `SRG_PSK8_MEM;
    localparam PSK8_TAPS = PSK8_MEM + 1;
    localparam PSK8_STATES = `SRG_PSK8_STATES;
    localparam HALF = `SRG_EQ_TAG_HALF;
    localparam ENERGY_W = `SRG_EQ_ENERGY_W;
    localparam LLR_W = `SRG_LLR_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam BM_W = `SRG_BM_W;
    localparam TAG_W = `SRG_EQ_TAG_W;
    localparam PRODUCT_W = SAMPLE_W + SCALED_W - 1;
    localparam CORR_W = PRODUCT_W + 2;
    localparam TERM_W = CORR_W - `SRG_CORR_SHIFT;
    localparam SQUARE_W = 2 * SAMPLE_W;
    localparam POWER_W = SQUARE_W + `SRG_SCALE_W;
    localparam V_W = POWER_W - `SRG_CORR_SHIFT;
    localparam PEN_W = LLR_W + 2;
    localparam PAIR_W = TERM_W + 3;
    localparam PAIRS = 16;
    localparam HIGH_TAPS = TAPS - 2;
    localparam HIGHS = 1 << (2 * HIGH_TAPS);
    localparam METRIC_W = PAIR_W + 2;
    localparam LOWS = 64;
    localparam PSK8_HIGHS = (PSK8_MEM == 2) ? 8 : 0;
    localparam HIGH_SLOTS = (HIGHS > PSK8_HIGHS) ? HIGHS : PSK8_HIGHS;
    localparam LABELS = 8;

    // Symbol i of the 8PSK branch at a position in cycle 0 of a step
    function integer psk8_symbol;
        input integer position;
        input integer index;
        integer state;
        integer fold;
        integer symbols;
        begin
            if (BACKWARD != 0) begin
                state = (position / 4) % PSK8_STATES;
                fold = position % 4;
                symbols = fold + 8 * state;
            end else begin
                state = (position % STATES) % PSK8_STATES;
                fold = position / STATES;
                symbols = state + PSK8_STATES * fold;
            end
            psk8_symbol = (symbols >> (3 * index)) & 7;
        end
    endfunction

    // Whether a position carries an 8PSK branch, which it does not at s >= 8 in the reduced build
    function integer psk8_used;
        input integer position;
        begin
            if (BACKWARD != 0) begin
                psk8_used = ((position / 4) < PSK8_STATES) ? 1 : 0;
            end else begin
                psk8_used = ((position % STATES) < PSK8_STATES) ? 1 : 0;
            end
        end
    endfunction

    // Energy class of an 8PSK branch, the offsets of the older symbols from u_0
    function integer psk8_class;
        input integer position;
        integer tap;
        integer result;
        begin
            result = 0;
            for (tap = 1; tap <= PSK8_MEM; tap = tap + 1) begin
                result = result | (((psk8_symbol(position, tap) - psk8_symbol(position, 0)) & 7) <<
                                   (3 * (tap - 1)));
            end
            psk8_class = result;
        end
    endfunction

    // Label b0 + 2 b1 + 4 b2 of an 8PSK symbol
    function integer psk8_label;
        input integer u;
        begin
            case (u)
                0:       psk8_label = 0;
                1:       psk8_label = 4;
                2:       psk8_label = 5;
                3:       psk8_label = 1;
                4:       psk8_label = 3;
                5:       psk8_label = 7;
                6:       psk8_label = 6;
                default: psk8_label = 2;
            endcase
        end
    endfunction

    // Rotate a symbol by a quarter turn
    function integer quarter_turn;
        input integer u;
        begin
            case (u)
                0:       quarter_turn = 1;
                1:       quarter_turn = 3;
                3:       quarter_turn = 2;
                default: quarter_turn = 0;
            endcase
        end
    endfunction

    // Energy table entry of a branch
    //
    // A common quarter turn of every symbol leaves |S_b| unchanged, so the
    // table holds only branches with u_0 = 0, indexed by u_1 .. u_L.
    function integer energy_class;
        input integer branch;
        integer turns;
        integer tap;
        integer turn;
        integer symbol;
        integer result;
        begin
            case (branch & 3)
                0:       turns = 0;
                2:       turns = 1;
                3:       turns = 2;
                default: turns = 3;
            endcase
            result = 0;
            for (tap = 1; tap < TAPS; tap = tap + 1) begin
                symbol = (branch >> (2 * tap)) & 3;
                for (turn = 0; turn < turns; turn = turn + 1) begin
                    symbol = quarter_turn(symbol);
                end
                result = result | (symbol << (2 * (tap - 1)));
            end
            energy_class = result;
        end
    endfunction

    genvar k;
    genvar i;
    genvar b;

    // Stage 1: input registers
    //
    // An 8PSK step takes its sample and codes in cycle 0 and holds them for cycle 1.
    reg  [`SRG_EQ_SAMPLE_W-1:0] sample_reg;
    reg  [         PRIOR_W-1:0] prior_reg;
    reg  [          CODE_W-1:0] prior2_reg;
    reg  [           TAG_W-1:0] tag1_reg;
    wire                        sample_load;

    assign sample_load = !(psk8 && s_tag[HALF]);

    always @(posedge clk) begin
        if (sample_load) begin
            sample_reg <= s_sample;
            prior_reg  <= s_prior;
            prior2_reg <= s_tag[`SRG_EQ_TAG_PRIOR2_LSB+:CODE_W];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            tag1_reg <= {TAG_W{1'b0}};
        end else begin
            tag1_reg <= s_tag;
        end
    end

    wire signed [SAMPLE_W-1:0] y_i;
    wire signed [SAMPLE_W-1:0] y_q;
    wire signed [   LLR_W-1:0] prior_i;
    wire signed [   LLR_W-1:0] prior_q;
    wire signed [   LLR_W-1:0] prior_2;

    assign y_i = sample_reg[SAMPLE_W-1:0];
    assign y_q = sample_reg[2*SAMPLE_W-1:SAMPLE_W];

    // Expand the a-priori codes
    srg_xc_expander #(
        .LEVELS(`SRG_LAMBDA_D)
    ) u_expand_i (
        .code (prior_reg[0+:CODE_W]),
        .value(prior_i)
    );

    srg_xc_expander #(
        .LEVELS(`SRG_LAMBDA_D)
    ) u_expand_q (
        .code (prior_reg[CODE_W+:CODE_W]),
        .value(prior_q)
    );

    srg_xc_expander #(
        .LEVELS(`SRG_LAMBDA_D)
    ) u_expand_2 (
        .code (prior2_reg),
        .value(prior_2)
    );

    // Stage 2: products with the scaled taps
    //
    // In 8PSK the multipliers take the even rotation in cycle 0 and the odd one in cycle 1.
    reg  [TAPS*4*PRODUCT_W-1:0] product_reg;
    reg  [        SQUARE_W-1:0] square_reg;
    reg  [    LABELS*PEN_W-1:0] pen2_reg;
    reg  [           TAG_W-1:0] tag2_reg;
    wire [TAPS*4*PRODUCT_W-1:0] product_next;
    wire [        SQUARE_W-1:0] square_next;
    wire [    LABELS*PEN_W-1:0] pen_next;
    wire                        odd_taps;

    assign odd_taps = psk8 && tag1_reg[HALF];

    generate
        for (k = 0; k < TAPS; k = k + 1) begin : g_product
            wire signed [ SCALED_W-1:0] g_i;
            wire signed [ SCALED_W-1:0] g_q;
            wire signed [PRODUCT_W-1:0] ii;
            wire signed [PRODUCT_W-1:0] qq;
            wire signed [PRODUCT_W-1:0] qi;
            wire signed [PRODUCT_W-1:0] iq;

            if (k < PSK8_TAPS) begin : g_turned
                assign g_i = odd_taps ? scaled_odd[2*k*SCALED_W+:SCALED_W] : scaled_taps[2*k*SCALED_W+:SCALED_W];
                assign g_q = odd_taps ? scaled_odd[(2*k+1)*SCALED_W+:SCALED_W] : scaled_taps[(2*k+1)*SCALED_W+:SCALED_W];
            end else begin : g_plain
                assign g_i = scaled_taps[2*k*SCALED_W+:SCALED_W];
                assign g_q = scaled_taps[(2*k+1)*SCALED_W+:SCALED_W];
            end
            assign ii = y_i * g_i;
            assign qq = y_q * g_q;
            assign qi = y_q * g_i;
            assign iq = y_i * g_q;

            assign product_next[(4*k+0)*PRODUCT_W+:PRODUCT_W] = ii;
            assign product_next[(4*k+1)*PRODUCT_W+:PRODUCT_W] = qq;
            assign product_next[(4*k+2)*PRODUCT_W+:PRODUCT_W] = qi;
            assign product_next[(4*k+3)*PRODUCT_W+:PRODUCT_W] = iq;
        end
    endgenerate

    wire [SQUARE_W-2:0] square_i;
    wire [SQUARE_W-2:0] square_q;

    assign square_i    = y_i * y_i;
    assign square_q    = y_q * y_q;
    assign square_next = square_i + square_q;

    // Compute the a-priori penalty of each new symbol
    wire [LLR_W:0] pen_i0;
    wire [LLR_W:0] pen_i1;
    wire [LLR_W:0] pen_q0;
    wire [LLR_W:0] pen_q1;

    assign pen_i0 = prior_i[LLR_W-1] ? -{prior_i[LLR_W-1], prior_i} : {(LLR_W + 1) {1'b0}};
    assign pen_i1 = prior_i[LLR_W-1] ? {(LLR_W + 1) {1'b0}} : {prior_i[LLR_W-1], prior_i};
    assign pen_q0 = prior_q[LLR_W-1] ? -{prior_q[LLR_W-1], prior_q} : {(LLR_W + 1) {1'b0}};
    assign pen_q1 = prior_q[LLR_W-1] ? {(LLR_W + 1) {1'b0}} : {prior_q[LLR_W-1], prior_q};

    wire [LLR_W:0] pen_20;
    wire [LLR_W:0] pen_21;

    assign pen_20 = prior_2[LLR_W-1] ? -{prior_2[LLR_W-1], prior_2} : {(LLR_W + 1) {1'b0}};
    assign pen_21 = prior_2[LLR_W-1] ? {(LLR_W + 1) {1'b0}} : {prior_2[LLR_W-1], prior_2};

    // Sum the penalties of each 8PSK label, b0 and b1 swapped in cycle 1
    wire [LABELS*PEN_W-1:0] pen8;
    wire                    swap;

    assign swap = tag1_reg[HALF];

    generate
        for (b = 0; b < LABELS; b = b + 1) begin : g_label
            wire [  LLR_W:0] pen_b0;
            wire [  LLR_W:0] pen_b1;
            wire [  LLR_W:0] pen_b2;
            wire [PEN_W-2:0] pen_sum;

            if (b % 2 == 0) begin : g_b0_zero
                assign pen_b0 = swap ? pen_i1 : pen_i0;
            end else begin : g_b0_one
                assign pen_b0 = swap ? pen_i0 : pen_i1;
            end

            if ((b / 2) % 2 == 0) begin : g_b1_zero
                assign pen_b1 = swap ? pen_q1 : pen_q0;
            end else begin : g_b1_one
                assign pen_b1 = swap ? pen_q0 : pen_q1;
            end

            if (b / 4 == 0) begin : g_b2_zero
                assign pen_b2 = pen_20;
            end else begin : g_b2_one
                assign pen_b2 = pen_21;
            end

            assign pen_sum = pen_b0 + pen_b1 + pen_b2;
            assign pen8[b*PEN_W+:PEN_W] = {pen_sum, 1'b0};
        end
    endgenerate

    assign pen_next[0*PEN_W+:PEN_W] = psk8 ? pen8[0*PEN_W+:PEN_W] : {pen_i0 + pen_q0, 1'b0};
    assign pen_next[1*PEN_W+:PEN_W] = psk8 ? pen8[1*PEN_W+:PEN_W] : {pen_i1 + pen_q0, 1'b0};
    assign pen_next[2*PEN_W+:PEN_W] = psk8 ? pen8[2*PEN_W+:PEN_W] : {pen_i0 + pen_q1, 1'b0};
    assign pen_next[3*PEN_W+:PEN_W] = psk8 ? pen8[3*PEN_W+:PEN_W] : {pen_i1 + pen_q1, 1'b0};
    assign pen_next[LABELS*PEN_W-1:4*PEN_W] = pen8[LABELS*PEN_W-1:4*PEN_W];

    always @(posedge clk) begin
        product_reg <= product_next;
        square_reg  <= square_next;
        pen2_reg    <= pen_next;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            tag2_reg <= {TAG_W{1'b0}};
        end else begin
            tag2_reg <= tag1_reg;
        end
    end

    // Stage 3: correlations and sample energy
    reg  [TAPS*2*CORR_W-1:0] corr_reg;
    reg  [          V_W-1:0] v_reg;
    reg  [ LABELS*PEN_W-1:0] pen3_reg;
    reg  [        TAG_W-1:0] tag3_reg;
    wire [TAPS*2*CORR_W-1:0] corr_next;
    wire [      POWER_W-1:0] power;

    generate
        for (k = 0; k < TAPS; k = k + 1) begin : g_corr
            wire signed [PRODUCT_W-1:0] ii;
            wire signed [PRODUCT_W-1:0] qq;
            wire signed [PRODUCT_W-1:0] qi;
            wire signed [PRODUCT_W-1:0] iq;
            wire signed [CORR_W-1:0]    ii_wide;
            wire signed [CORR_W-1:0]    qq_wide;
            wire signed [CORR_W-1:0]    qi_wide;
            wire signed [CORR_W-1:0]    iq_wide;
            wire signed [CORR_W-1:0]    sum;
            wire signed [CORR_W-1:0]    difference;

            assign ii = product_reg[(4*k+0)*PRODUCT_W+:PRODUCT_W];
            assign qq = product_reg[(4*k+1)*PRODUCT_W+:PRODUCT_W];
            assign qi = product_reg[(4*k+2)*PRODUCT_W+:PRODUCT_W];
            assign iq = product_reg[(4*k+3)*PRODUCT_W+:PRODUCT_W];

            assign ii_wide = {{(CORR_W - PRODUCT_W) {ii[PRODUCT_W-1]}}, ii};
            assign qq_wide = {{(CORR_W - PRODUCT_W) {qq[PRODUCT_W-1]}}, qq};
            assign qi_wide = {{(CORR_W - PRODUCT_W) {qi[PRODUCT_W-1]}}, qi};
            assign iq_wide = {{(CORR_W - PRODUCT_W) {iq[PRODUCT_W-1]}}, iq};

            // Add sigma c_I and sigma c_Q of both signs
            assign sum = ii_wide + qq_wide + qi_wide - iq_wide;
            assign difference = ii_wide + qq_wide - qi_wide + iq_wide;

            assign corr_next[(2*k+0)*CORR_W+:CORR_W] = sum;
            assign corr_next[(2*k+1)*CORR_W+:CORR_W] = difference;
        end
    endgenerate

    assign power = square_reg * sigma;

    always @(posedge clk) begin
        corr_reg <= corr_next;
        v_reg    <= power[POWER_W-1:`SRG_CORR_SHIFT];
        pen3_reg <= pen2_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            tag3_reg <= {TAG_W{1'b0}};
        end else begin
            tag3_reg <= tag2_reg;
        end
    end

    // Stage 4: hold the correlations of a step
    //
    // Both modes take one cycle here, so the latency does not depend on the mode.
    // In 8PSK the even correlations of cycle 0 are held for both cycles and the odd
    // ones of cycle 1 are held for the second.
    reg  [     TAPS*2*CORR_W-1:0] corr_even_reg;
    reg  [PSK8_TAPS*2*CORR_W-1:0] corr_odd_reg;
    reg  [               V_W-1:0] v4_reg;
    reg  [      LABELS*PEN_W-1:0] pen4_reg;
    reg  [             TAG_W-1:0] tag4_reg;
    wire                          even_load;

    assign even_load = !(psk8 && tag3_reg[HALF]);

    always @(posedge clk) begin
        if (even_load) begin
            corr_even_reg <= corr_reg;
        end
        corr_odd_reg <= corr_reg[PSK8_TAPS*2*CORR_W-1:0];
        v4_reg       <= v_reg;
        pen4_reg     <= pen3_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            tag4_reg <= {TAG_W{1'b0}};
        end else begin
            tag4_reg <= tag3_reg;
        end
    end

    // Stage 5: correlation terms and their pair sums
    //
    // The negative terms are rounded as floor(-x / 1024), which is the
    // complement of floor((x - 1) / 1024). That is floor(x / 1024) less one
    // exactly when the ten low bits of x are zero.
    localparam SHIFT = `SRG_CORR_SHIFT;

    function [TERM_W-1:0] negated_term;
        input [CORR_W-1:0] value;
        reg [TERM_W-1:0] high;
        reg              exact;
        begin
            high = value[CORR_W-1:SHIFT];
            exact = (value[SHIFT-1:0] == {SHIFT{1'b0}});
            negated_term = ~(high -{{(TERM_W - 1) {1'b0}}, exact});
        end
    endfunction

    wire [     TAPS*4*TERM_W-1:0] term;
    wire [PSK8_TAPS*8*TERM_W-1:0] term8;
    wire [PSK8_TAPS*2*CORR_W-1:0] corr_odd;
    wire                          half;

    assign half     = tag4_reg[HALF];
    assign corr_odd = half ? corr_odd_reg : corr_reg[PSK8_TAPS*2*CORR_W-1:0];

    generate
        for (k = 0; k < TAPS; k = k + 1) begin : g_term
            wire [CORR_W-1:0] sum;
            wire [CORR_W-1:0] difference;

            assign sum = corr_even_reg[(2*k+0)*CORR_W+:CORR_W];
            assign difference = corr_even_reg[(2*k+1)*CORR_W+:CORR_W];

            assign term[(4*k+0)*TERM_W+:TERM_W] = sum[CORR_W-1:SHIFT];
            assign term[(4*k+1)*TERM_W+:TERM_W] = negated_term(difference);
            assign term[(4*k+2)*TERM_W+:TERM_W] = difference[CORR_W-1:SHIFT];
            assign term[(4*k+3)*TERM_W+:TERM_W] = negated_term(sum);

            // Order the 8PSK terms by symbol, u = 2m + parity for the QPSK point m
            //
            // Cycle 1 takes t(u + 4), the term of the negated correlation, by
            // selecting between the two roundings rather than negating again.
            if (k < PSK8_TAPS) begin : g_psk8
                wire [CORR_W-1:0] odd_sum;
                wire [CORR_W-1:0] odd_difference;
                wire [TERM_W-1:0] odd_sum_high;
                wire [TERM_W-1:0] odd_difference_high;
                wire [TERM_W-1:0] odd_sum_low;
                wire [TERM_W-1:0] odd_difference_low;

                assign odd_sum = corr_odd[(2*k+0)*CORR_W+:CORR_W];
                assign odd_difference = corr_odd[(2*k+1)*CORR_W+:CORR_W];
                assign odd_sum_high = odd_sum[CORR_W-1:SHIFT];
                assign odd_difference_high = odd_difference[CORR_W-1:SHIFT];
                assign odd_sum_low = negated_term(odd_sum);
                assign odd_difference_low = negated_term(odd_difference);

                assign term8[(8*k+0)*TERM_W+:TERM_W] = half ? term[(4*k+3)*TERM_W+:TERM_W] : term[(4*k+0)*TERM_W+:TERM_W];
                assign term8[(8*k+1)*TERM_W+:TERM_W] = half ? odd_sum_low : odd_sum_high;
                assign term8[(8*k+2)*TERM_W+:TERM_W] = half ? term[(4*k+2)*TERM_W+:TERM_W] : term[(4*k+1)*TERM_W+:TERM_W];
                assign term8[(8*k+3)*TERM_W+:TERM_W] = half ? odd_difference_high : odd_difference_low;
                assign term8[(8*k+4)*TERM_W+:TERM_W] = half ? term[(4*k+0)*TERM_W+:TERM_W] : term[(4*k+3)*TERM_W+:TERM_W];
                assign term8[(8*k+5)*TERM_W+:TERM_W] = half ? odd_sum_high : odd_sum_low;
                assign term8[(8*k+6)*TERM_W+:TERM_W] = half ? term[(4*k+1)*TERM_W+:TERM_W] : term[(4*k+2)*TERM_W+:TERM_W];
                assign term8[(8*k+7)*TERM_W+:TERM_W] = half ? odd_difference_low : odd_difference_high;
            end
        end
    endgenerate

    reg  [      LOWS*PAIR_W-1:0] low_reg;
    reg  [HIGH_SLOTS*PAIR_W-1:0] high_reg;
    reg  [     LABELS*PEN_W-1:0] pen5_reg;
    reg  [            TAG_W-1:0] tag5_reg;
    wire [      LOWS*PAIR_W-1:0] low_next;
    wire [HIGH_SLOTS*PAIR_W-1:0] high_next;
    wire [           PAIR_W-1:0] v_wide;

    assign v_wide = {{(PAIR_W - V_W) {1'b0}}, v4_reg};

    // Add v and the terms of taps 0 and 1, in 8PSK u_0 + 8 u_1
    generate
        for (i = 0; i < LOWS; i = i + 1) begin : g_low
            wire [TERM_W-1:0] psk8_term0;
            wire [TERM_W-1:0] psk8_term1;
            wire [PAIR_W-1:0] psk8_term0_wide;
            wire [PAIR_W-1:0] psk8_term1_wide;
            wire [PAIR_W-1:0] psk8_low;

            assign psk8_term0      = term8[(8*0+(i%8))*TERM_W+:TERM_W];
            assign psk8_term1      = term8[(8*1+(i/8))*TERM_W+:TERM_W];
            assign psk8_term0_wide = {{(PAIR_W - TERM_W) {psk8_term0[TERM_W-1]}}, psk8_term0};
            assign psk8_term1_wide = {{(PAIR_W - TERM_W) {psk8_term1[TERM_W-1]}}, psk8_term1};
            assign psk8_low        = v_wide - psk8_term0_wide - psk8_term1_wide;

            if (i < PAIRS) begin : g_shared
                wire [TERM_W-1:0] term0;
                wire [TERM_W-1:0] term1;
                wire [PAIR_W-1:0] term0_wide;
                wire [PAIR_W-1:0] term1_wide;

                assign term0 = term[(4*0+(i%4))*TERM_W+:TERM_W];
                assign term1 = term[(4*1+(i/4))*TERM_W+:TERM_W];
                assign term0_wide = {{(PAIR_W - TERM_W) {term0[TERM_W-1]}}, term0};
                assign term1_wide = {{(PAIR_W - TERM_W) {term1[TERM_W-1]}}, term1};

                assign low_next[i*PAIR_W+:PAIR_W] = psk8 ? psk8_low : v_wide - term0_wide - term1_wide;
            end else begin : g_psk8
                assign low_next[i*PAIR_W+:PAIR_W] = psk8_low;
            end
        end
    endgenerate

    // Add the terms of the remaining taps, in 8PSK -t_2(u_2) at the full size
    generate
        for (i = 0; i < HIGH_SLOTS; i = i + 1) begin : g_high
            wire [PAIR_W-1:0] qpsk_high;
            wire [PAIR_W-1:0] psk8_high;

            if (i >= HIGHS) begin : g_none
                assign qpsk_high = {PAIR_W{1'b0}};
            end else if (HIGH_TAPS == 1) begin : g_one
                wire [TERM_W-1:0] term2;
                wire [PAIR_W-1:0] term2_wide;

                assign term2      = term[(4*2+(i%4))*TERM_W+:TERM_W];
                assign term2_wide = {{(PAIR_W - TERM_W) {term2[TERM_W-1]}}, term2};
                assign qpsk_high  = -term2_wide;
            end else begin : g_two
                wire [TERM_W-1:0] term2;
                wire [TERM_W-1:0] term3;
                wire [PAIR_W-1:0] term2_wide;
                wire [PAIR_W-1:0] term3_wide;

                assign term2      = term[(4*2+(i%4))*TERM_W+:TERM_W];
                assign term3      = term[(4*3+(i/4))*TERM_W+:TERM_W];
                assign term2_wide = {{(PAIR_W - TERM_W) {term2[TERM_W-1]}}, term2};
                assign term3_wide = {{(PAIR_W - TERM_W) {term3[TERM_W-1]}}, term3};
                assign qpsk_high  = -term2_wide - term3_wide;
            end

            if (i < PSK8_HIGHS) begin : g_psk8
                wire [TERM_W-1:0] psk8_term2;
                wire [PAIR_W-1:0] psk8_term2_wide;

                assign psk8_term2      = term8[(8*2+i)*TERM_W+:TERM_W];
                assign psk8_term2_wide = {{(PAIR_W - TERM_W) {psk8_term2[TERM_W-1]}}, psk8_term2};
                assign psk8_high       = -psk8_term2_wide;
            end else begin : g_zero
                assign psk8_high = {PAIR_W{1'b0}};
            end

            assign high_next[i*PAIR_W+:PAIR_W] = psk8 ? psk8_high : qpsk_high;
        end
    endgenerate

    always @(posedge clk) begin
        low_reg  <= low_next;
        high_reg <= high_next;
        pen5_reg <= pen4_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            tag5_reg <= {TAG_W{1'b0}};
        end else begin
            tag5_reg <= tag4_reg;
        end
    end

    // The tag leaves one cycle ahead of the metrics, so the consumer can
    // address its RAM for the same step.
    assign m_tag = tag5_reg;

    // Stage 6: branch metrics
    reg  [`SRG_EQ_GAMMA_W-1:0] gamma_reg;
    wire [`SRG_EQ_GAMMA_W-1:0] gamma_next;

    generate
        for (b = 0; b < BRANCHES; b = b + 1) begin : g_branch
            // Unused 8PSK positions keep their QPSK selections, which need no multiplexer
            localparam CLASS = energy_class(b);
            localparam USED = psk8_used(b) != 0;
            localparam PSK8_CLASS = USED ? psk8_class(b) : CLASS;
            localparam PSK8_LOW = USED ? psk8_symbol(b, 0) + 8 * psk8_symbol(b, 1) : b % PAIRS;
            localparam PSK8_OLDEST = (PSK8_MEM == 2) ? psk8_symbol(b, 2) : 0;
            localparam PSK8_HIGH = USED ? PSK8_OLDEST : b / PAIRS;
            localparam PSK8_PEN = USED ? psk8_label(psk8_symbol(b, 0)) : b % 4;

            wire [  PAIR_W-1:0] low;
            wire [  PAIR_W-1:0] high;
            wire [ENERGY_W-1:0] branch_energy;
            wire [   PEN_W-1:0] pen;
            wire [METRIC_W-1:0] low_wide;
            wire [METRIC_W-1:0] high_wide;
            wire [METRIC_W-1:0] energy_wide;
            wire [METRIC_W-1:0] metric;
            wire                negative;
            wire                saturated;
            wire [    BM_W-1:0] channel;
            wire [      BM_W:0] total;

            // Select the pair sums, energy entry and penalty of the mode
            assign low = psk8 ? low_reg[PSK8_LOW*PAIR_W+:PAIR_W] : low_reg[(b%PAIRS)*PAIR_W+:PAIR_W];
            assign high = psk8 ? high_reg[PSK8_HIGH*PAIR_W+:PAIR_W] : high_reg[(b/PAIRS)*PAIR_W+:PAIR_W];
            assign branch_energy = psk8 ? energy[PSK8_CLASS*ENERGY_W+:ENERGY_W] : energy[CLASS*ENERGY_W+:ENERGY_W];
            assign pen = psk8 ? pen5_reg[PSK8_PEN*PEN_W+:PEN_W] : pen5_reg[(b%4)*PEN_W+:PEN_W];
            assign low_wide = {{(METRIC_W - PAIR_W) {low[PAIR_W-1]}}, low};
            assign high_wide = {{(METRIC_W - PAIR_W) {high[PAIR_W-1]}}, high};
            assign energy_wide = {{(METRIC_W - ENERGY_W) {1'b0}}, branch_energy};
            assign metric = low_wide + high_wide + energy_wide;

            // Limit the channel metric, then add the penalty
            assign negative = metric[METRIC_W-1];
            assign saturated = !negative && (|metric[METRIC_W-2:BM_W]);
            assign channel = negative ? {BM_W{1'b0}} : metric[BM_W-1:0];
            assign total = {1'b0, channel} + {{(BM_W + 1 - PEN_W) {1'b0}}, pen};

            assign gamma_next[b*BM_W +: BM_W] = (saturated || total[BM_W]) ? `SRG_BM_MAX : total[BM_W-1:0];
        end
    endgenerate

    always @(posedge clk) begin
        gamma_reg <= gamma_next;
    end

    assign m_gamma = gamma_reg;

endmodule
