// Bit LLRs and extrinsic output

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_llr (
    input wire clk,
    input wire rst_n,

    input wire psk8,

    input wire                          s_valid,
    input wire                          s_window,
    input wire                          s_half,
    input wire [`SRG_EQ_TAG_WORD_W-1:0] s_word,
    input wire [                   3:0] s_offset,
    input wire [     `SRG_EQ_EXT_W-1:0] s_prior,
    input wire [   `SRG_EQ_ALPHA_W-1:0] s_alpha,
    input wire [   `SRG_EQ_ALPHA_W-1:0] s_beta,
    input wire [   `SRG_EQ_GAMMA_W-1:0] s_gamma,

    output wire                          m_valid,
    output wire [`SRG_EQ_TAG_WORD_W-1:0] m_word,
    output wire [                   3:0] m_offset,
    output wire [     `SRG_EQ_EXT_W-1:0] m_ext
);

    localparam STATES = `SRG_STATES;
    localparam BRANCHES = `SRG_BRANCHES;
    localparam SM_W = `SRG_SM_W;
    localparam BM_W = `SRG_BM_W;
    localparam LLR_W = `SRG_LLR_W;
    localparam LAMBDA_W = SM_W + 2;
    localparam BIT_W = LAMBDA_W + 1;
    localparam LEVELS = 2 * `SRG_ISI_MEM;
    localparam WORD_W = `SRG_EQ_TAG_WORD_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam EXT_W = `SRG_EQ_EXT_W;
    localparam DELAY = 2 + LEVELS / 2;
    localparam NODES = 2 * STATES;
    localparam PSK8_STATES = `SRG_PSK8_STATES;
    localparam HALF_TURN = `SRG_PSK8_HALF_TURN;
    localparam LAMBDA_MAX = (1 << (LAMBDA_W - 1)) - 1;

    // Height of a node of the minimum tree above the leaves
    function integer node_height;
        input integer node;
        integer depth;
        begin
            depth = 0;
            while ((node >> (depth + 1)) > 0) begin
                depth = depth + 1;
            end
            node_height = LEVELS - depth;
        end
    endfunction

    // New 8PSK state of the branch at a first-cycle position
    function integer psk8_next;
        input integer position;
        begin
            psk8_next = position % 4 + 8 * ((position / 4) % (PSK8_STATES / 8));
        end
    endfunction

    genvar b;
    genvar u;
    genvar n;
    genvar x;

    // Carry the step's fields down the pipeline
    //
    // An 8PSK step leaves with the fields of its second cycle, one stage
    // later than a QPSK step. The hold bit marks the first cycle.
    localparam STEP_W = 2 + WORD_W + 4;

    wire                        step_last;
    wire                        step_first;
    wire [          STEP_W-1:0] step_in;
    reg  [(DELAY+1)*STEP_W-1:0] step_reg;
    reg  [     DELAY*EXT_W-1:0] prior_reg;

    assign step_last = s_valid && s_window && (!psk8 || s_half);
    assign step_first = s_valid && s_window && psk8 && !s_half;
    assign step_in = {step_first, s_offset, s_word, step_last};

    always @(posedge clk) begin
        if (!rst_n) begin
            step_reg <= {((DELAY + 1) * STEP_W) {1'b0}};
        end else begin
            step_reg <= {step_reg[DELAY*STEP_W-1:0], step_in};
        end
    end

    always @(posedge clk) begin
        prior_reg <= {prior_reg[(DELAY-1)*EXT_W-1:0], s_prior};
    end

    // Re-reference the state metrics to state 0
    //
    // Both metrics are taken relative to state 0, which removes their
    // modulo wrap and adds the same offset to every branch. The second 8PSK
    // cycle holds the half-turned branches, so both vectors are half-turned
    // there.
    wire                   turn;
    wire [STATES*SM_W-1:0] alpha_rel;
    wire [STATES*SM_W-1:0] beta_rel;

    assign turn = psk8 && s_half;

    generate
        for (x = 0; x < STATES; x = x + 1) begin : g_state
            wire [SM_W-1:0] alpha_pick;
            wire [SM_W-1:0] beta_pick;

            assign alpha_pick = turn ? s_alpha[(x^HALF_TURN)*SM_W+:SM_W] : s_alpha[x*SM_W+:SM_W];
            assign beta_pick = turn ? s_beta[(x^HALF_TURN)*SM_W+:SM_W] : s_beta[x*SM_W+:SM_W];
            assign alpha_rel[x*SM_W+:SM_W] = alpha_pick - s_alpha[0+:SM_W];
            assign beta_rel[x*SM_W+:SM_W] = beta_pick - s_beta[0+:SM_W];
        end
    endgenerate

    // Sum alpha, gamma and beta of every branch
    //
    // Position 4 s + j leaves old state s in both modes. An 8PSK position
    // whose state lies beyond the 8PSK trellis is parked at the largest sum.
    wire [BRANCHES*LAMBDA_W-1:0] lambda;

    generate
        for (b = 0; b < BRANCHES; b = b + 1) begin : g_branch
            localparam NEXT = psk8_next(b);

            wire        [    SM_W-1:0] alpha_sel;
            wire        [    SM_W-1:0] beta_sel;
            wire signed [LAMBDA_W-1:0] alpha_ext;
            wire signed [LAMBDA_W-1:0] beta_ext;
            wire signed [LAMBDA_W-1:0] gamma_ext;
            wire signed [LAMBDA_W-1:0] sum;

            assign alpha_sel = alpha_rel[(b>>2)*SM_W+:SM_W];

            if (NEXT == b % STATES) begin : g_same
                assign beta_sel = beta_rel[(b%STATES)*SM_W+:SM_W];
            end else begin : g_mode
                assign beta_sel = psk8 ? beta_rel[NEXT*SM_W+:SM_W] : beta_rel[(b%STATES)*SM_W+:SM_W];
            end

            assign alpha_ext = {{(LAMBDA_W - SM_W) {alpha_sel[SM_W-1]}}, alpha_sel};
            assign beta_ext = {{(LAMBDA_W - SM_W) {beta_sel[SM_W-1]}}, beta_sel};
            assign gamma_ext = {{(LAMBDA_W - BM_W) {1'b0}}, s_gamma[b*BM_W+:BM_W]};
            assign sum = alpha_ext + beta_ext + gamma_ext;

            if ((b >> 2) >= PSK8_STATES) begin : g_park
                assign lambda[b*LAMBDA_W+:LAMBDA_W] = psk8 ? LAMBDA_MAX[LAMBDA_W-1:0] : sum;
            end else begin : g_used
                assign lambda[b*LAMBDA_W+:LAMBDA_W] = sum;
            end
        end
    endgenerate

    // Minimum over the branches of each new symbol
    //
    // Heap order from node 1, leaves at STATES .. 2 STATES - 1. The first
    // level and every second level after it are registered, which keeps the
    // register count at half the branches.
    wire [4*LAMBDA_W-1:0] root;

    generate
        for (u = 0; u < 4; u = u + 1) begin : g_tree
            wire [(NODES-1)*LAMBDA_W-1:0] node;

            for (n = STATES; n < NODES; n = n + 1) begin : g_leaf
                assign node[(n-1)*LAMBDA_W+:LAMBDA_W] = lambda[(u+4*(n-STATES))*LAMBDA_W+:LAMBDA_W];
            end

            for (n = 1; n < STATES; n = n + 1) begin : g_node
                wire signed [LAMBDA_W-1:0] left;
                wire signed [LAMBDA_W-1:0] right;
                wire        [LAMBDA_W-1:0] lower;

                assign left  = node[(2*n-1)*LAMBDA_W+:LAMBDA_W];
                assign right = node[(2*n)*LAMBDA_W+:LAMBDA_W];
                assign lower = (right < left) ? right : left;

                if (node_height(n) % 2 == 1) begin : g_reg
                    reg [LAMBDA_W-1:0] lower_reg;

                    always @(posedge clk) begin
                        lower_reg <= lower;
                    end

                    assign node[(n-1)*LAMBDA_W+:LAMBDA_W] = lower_reg;
                end else begin : g_wire
                    assign node[(n-1)*LAMBDA_W+:LAMBDA_W] = lower;
                end
            end

            assign root[u*LAMBDA_W+:LAMBDA_W] = node[0+:LAMBDA_W];
        end
    endgenerate

    // Combine the symbol minima into bit LLRs
    wire signed [LAMBDA_W-1:0] min_u0;
    wire signed [LAMBDA_W-1:0] min_u1;
    wire signed [LAMBDA_W-1:0] min_u2;
    wire signed [LAMBDA_W-1:0] min_u3;
    wire signed [LAMBDA_W-1:0] min_i0;
    wire signed [LAMBDA_W-1:0] min_i1;
    wire signed [LAMBDA_W-1:0] min_q0;
    wire signed [LAMBDA_W-1:0] min_q1;
    wire signed [LAMBDA_W-1:0] min_d0;
    wire signed [LAMBDA_W-1:0] min_d1;

    assign min_u0 = root[0*LAMBDA_W+:LAMBDA_W];
    assign min_u1 = root[1*LAMBDA_W+:LAMBDA_W];
    assign min_u2 = root[2*LAMBDA_W+:LAMBDA_W];
    assign min_u3 = root[3*LAMBDA_W+:LAMBDA_W];
    assign min_i0 = (min_u2 < min_u0) ? min_u2 : min_u0;
    assign min_i1 = (min_u3 < min_u1) ? min_u3 : min_u1;
    assign min_q0 = (min_u1 < min_u0) ? min_u1 : min_u0;
    assign min_q1 = (min_u3 < min_u2) ? min_u3 : min_u2;
    assign min_d0 = (min_u3 < min_u0) ? min_u3 : min_u0;
    assign min_d1 = (min_u2 < min_u1) ? min_u2 : min_u1;

    // Keep the pair minima of both 8PSK cycles
    //
    // The first cycle holds symbols 0 to 3 and the second their half-turns
    // 4 to 7. Pairs (0, 1), (2, 3), (0, 3) and (1, 2) of each cycle are
    // enough for all three bits.
    wire                  hold;
    reg  [4*LAMBDA_W-1:0] first_reg;
    reg  [4*LAMBDA_W-1:0] second_reg;

    assign hold = step_reg[(DELAY-3)*STEP_W+STEP_W-1];

    always @(posedge clk) begin
        if (hold) begin
            first_reg <= {min_d1, min_d0, min_q1, min_q0};
        end
        second_reg <= {min_d1, min_d0, min_q1, min_q0};
    end

    // Take the best of four symbols on each side of every 8PSK bit
    //
    // Labels b0 b1 b2 of symbols 0 to 7: 000, 001, 101, 100, 110, 111, 011,
    // 010. Bit 1 is set exactly in the second cycle.
    wire signed [LAMBDA_W-1:0] first_q0;
    wire signed [LAMBDA_W-1:0] first_q1;
    wire signed [LAMBDA_W-1:0] first_d0;
    wire signed [LAMBDA_W-1:0] first_d1;
    wire signed [LAMBDA_W-1:0] second_q0;
    wire signed [LAMBDA_W-1:0] second_q1;
    wire signed [LAMBDA_W-1:0] second_d0;
    wire signed [LAMBDA_W-1:0] second_d1;
    wire signed [LAMBDA_W-1:0] min_b0_one;
    wire signed [LAMBDA_W-1:0] min_b0_zero;
    wire signed [LAMBDA_W-1:0] min_b1_one;
    wire signed [LAMBDA_W-1:0] min_b1_zero;
    wire signed [LAMBDA_W-1:0] min_b2_one;
    wire signed [LAMBDA_W-1:0] min_b2_zero;

    assign first_q0 = first_reg[0*LAMBDA_W+:LAMBDA_W];
    assign first_q1 = first_reg[1*LAMBDA_W+:LAMBDA_W];
    assign first_d0 = first_reg[2*LAMBDA_W+:LAMBDA_W];
    assign first_d1 = first_reg[3*LAMBDA_W+:LAMBDA_W];
    assign second_q0 = second_reg[0*LAMBDA_W+:LAMBDA_W];
    assign second_q1 = second_reg[1*LAMBDA_W+:LAMBDA_W];
    assign second_d0 = second_reg[2*LAMBDA_W+:LAMBDA_W];
    assign second_d1 = second_reg[3*LAMBDA_W+:LAMBDA_W];

    assign min_b0_one = (second_q0 < first_q1) ? second_q0 : first_q1;
    assign min_b0_zero = (second_q1 < first_q0) ? second_q1 : first_q0;
    assign min_b1_one = (second_q1 < second_q0) ? second_q1 : second_q0;
    assign min_b1_zero = (first_q1 < first_q0) ? first_q1 : first_q0;
    assign min_b2_one = (second_d1 < first_d1) ? second_d1 : first_d1;
    assign min_b2_zero = (second_d0 < first_d0) ? second_d0 : first_d0;

    // Form the bit LLRs
    //
    // A QPSK step takes its LLRs straight from the roots. An 8PSK step takes
    // them one cycle later from the held pairs, and bit 2 rests at zero in
    // QPSK.
    wire signed [BIT_W-1:0] qpsk_i;
    wire signed [BIT_W-1:0] qpsk_q;
    wire signed [BIT_W-1:0] psk8_i;
    wire signed [BIT_W-1:0] psk8_q;
    wire signed [BIT_W-1:0] psk8_axis;
    reg signed  [BIT_W-1:0] llr_i_reg;
    reg signed  [BIT_W-1:0] llr_q_reg;
    reg signed  [BIT_W-1:0] llr_axis_reg;

    assign qpsk_i = min_i1 - min_i0;
    assign qpsk_q = min_q1 - min_q0;
    assign psk8_i = min_b0_one - min_b0_zero;
    assign psk8_q = min_b1_one - min_b1_zero;
    assign psk8_axis = min_b2_one - min_b2_zero;

    always @(posedge clk) begin
        llr_i_reg <= psk8 ? psk8_i : qpsk_i;
        llr_q_reg <= psk8 ? psk8_q : qpsk_q;
        llr_axis_reg <= psk8 ? psk8_axis : {BIT_W{1'b0}};
    end

    // Expand the a-priori codes
    wire        [ EXT_W-1:0] prior;
    wire signed [ LLR_W-1:0] prior_i;
    wire signed [ LLR_W-1:0] prior_q;
    wire signed [ LLR_W-1:0] prior_axis;
    wire        [ LLR_W-1:0] ext_i;
    wire        [ LLR_W-1:0] ext_q;
    wire        [ LLR_W-1:0] ext_axis;
    wire        [CODE_W-1:0] code_i;
    wire        [CODE_W-1:0] code_q;
    wire        [CODE_W-1:0] code_axis;
    reg         [ EXT_W-1:0] ext_reg;

    assign prior = psk8 ? prior_reg[(DELAY-1)*EXT_W+:EXT_W] : prior_reg[(DELAY-2)*EXT_W+:EXT_W];

    srg_xc_expander #(
        .LEVELS(`SRG_LAMBDA_D)
    ) u_expand_i (
        .code (prior[0+:CODE_W]),
        .value(prior_i)
    );

    srg_xc_expander #(
        .LEVELS(`SRG_LAMBDA_D)
    ) u_expand_q (
        .code (prior[CODE_W+:CODE_W]),
        .value(prior_q)
    );

    srg_xc_expander #(
        .LEVELS(`SRG_LAMBDA_D)
    ) u_expand_axis (
        .code (prior[2*CODE_W+:CODE_W]),
        .value(prior_axis)
    );

    // Remove the a-priori part and limit
    srg_llr_ext u_ext_i (
        .llr  (llr_i_reg),
        .prior(prior_i),
        .ext  (ext_i)
    );

    srg_llr_ext u_ext_q (
        .llr  (llr_q_reg),
        .prior(prior_q),
        .ext  (ext_q)
    );

    srg_llr_ext u_ext_axis (
        .llr  (llr_axis_reg),
        .prior(prior_axis),
        .ext  (ext_axis)
    );

    // Code the extrinsic values for the exchange
    srg_xc_coder #(
        .LEVELS(`SRG_LAMBDA_E)
    ) u_code_i (
        .value(ext_i),
        .code (code_i)
    );

    srg_xc_coder #(
        .LEVELS(`SRG_LAMBDA_E)
    ) u_code_q (
        .value(ext_q),
        .code (code_q)
    );

    srg_xc_coder #(
        .LEVELS(`SRG_LAMBDA_E)
    ) u_code_axis (
        .value(ext_axis),
        .code (code_axis)
    );

    // Register the codes, the third forced to zero in QPSK
    always @(posedge clk) begin
        ext_reg <= {psk8 ? code_axis : {CODE_W{1'b0}}, code_q, code_i};
    end

    wire [STEP_W-2:0] step_out;

    assign step_out = psk8 ? step_reg[DELAY*STEP_W+:STEP_W-1] : step_reg[(DELAY-1)*STEP_W+:STEP_W-1];
    assign m_valid = step_out[0];
    assign m_word = step_out[1+:WORD_W];
    assign m_offset = step_out[1+WORD_W+:4];
    assign m_ext = ext_reg;

endmodule
