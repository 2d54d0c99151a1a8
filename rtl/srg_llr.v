// Bit LLRs and extrinsic output

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module srg_llr (
    input wire clk,
    input wire rst_n,

    input wire                          s_valid,
    input wire                          s_window,
    input wire [`SRG_EQ_TAG_WORD_W-1:0] s_word,
    input wire [                   3:0] s_offset,
    input wire [   `SRG_EQ_PRIOR_W-1:0] s_prior,
    input wire [   `SRG_EQ_ALPHA_W-1:0] s_alpha,
    input wire [   `SRG_EQ_ALPHA_W-1:0] s_beta,
    input wire [   `SRG_EQ_GAMMA_W-1:0] s_gamma,

    output wire                          m_valid,
    output wire [`SRG_EQ_TAG_WORD_W-1:0] m_word,
    output wire [                   3:0] m_offset,
    output wire [   `SRG_EQ_PRIOR_W-1:0] m_ext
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
    localparam PRIOR_W = `SRG_EQ_PRIOR_W;
    localparam DELAY = 2 + LEVELS / 2;
    localparam NODES = 2 * STATES;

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

    genvar b;
    genvar u;
    genvar n;

    // Carry the step's fields down the pipeline
    localparam STEP_W = 1 + WORD_W + 4;

    wire [           STEP_W-1:0] step_in;
    reg  [     DELAY*STEP_W-1:0] step_reg;
    reg  [(DELAY-1)*PRIOR_W-1:0] prior_reg;

    assign step_in = {s_offset, s_word, s_valid && s_window};

    always @(posedge clk) begin
        if (!rst_n) begin
            step_reg <= {(DELAY * STEP_W) {1'b0}};
        end else begin
            step_reg <= {step_reg[(DELAY-1)*STEP_W-1:0], step_in};
        end
    end

    always @(posedge clk) begin
        prior_reg <= {prior_reg[(DELAY-2)*PRIOR_W-1:0], s_prior};
    end

    // Sum alpha, gamma and beta of every branch
    //
    // Both metrics are taken relative to state 0, which removes their
    // modulo wrap and adds the same offset to every branch.
    wire [BRANCHES*LAMBDA_W-1:0] lambda;

    generate
        for (b = 0; b < BRANCHES; b = b + 1) begin : g_branch
            wire        [    SM_W-1:0] alpha_rel;
            wire        [    SM_W-1:0] beta_rel;
            wire signed [LAMBDA_W-1:0] alpha_ext;
            wire signed [LAMBDA_W-1:0] beta_ext;
            wire signed [LAMBDA_W-1:0] gamma_ext;

            assign alpha_rel = s_alpha[(b>>2)*SM_W+:SM_W] - s_alpha[0+:SM_W];
            assign beta_rel = s_beta[(b%STATES)*SM_W+:SM_W] - s_beta[0+:SM_W];
            assign alpha_ext = {{(LAMBDA_W - SM_W) {alpha_rel[SM_W-1]}}, alpha_rel};
            assign beta_ext = {{(LAMBDA_W - SM_W) {beta_rel[SM_W-1]}}, beta_rel};
            assign gamma_ext = {{(LAMBDA_W - BM_W) {1'b0}}, s_gamma[b*BM_W+:BM_W]};

            assign lambda[b*LAMBDA_W+:LAMBDA_W] = alpha_ext + beta_ext + gamma_ext;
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
    reg signed  [   BIT_W-1:0] llr_i_reg;
    reg signed  [   BIT_W-1:0] llr_q_reg;

    assign min_u0 = root[0*LAMBDA_W+:LAMBDA_W];
    assign min_u1 = root[1*LAMBDA_W+:LAMBDA_W];
    assign min_u2 = root[2*LAMBDA_W+:LAMBDA_W];
    assign min_u3 = root[3*LAMBDA_W+:LAMBDA_W];
    assign min_i0 = (min_u2 < min_u0) ? min_u2 : min_u0;
    assign min_i1 = (min_u3 < min_u1) ? min_u3 : min_u1;
    assign min_q0 = (min_u1 < min_u0) ? min_u1 : min_u0;
    assign min_q1 = (min_u3 < min_u2) ? min_u3 : min_u2;

    always @(posedge clk) begin
        llr_i_reg <= min_i1 - min_i0;
        llr_q_reg <= min_q1 - min_q0;
    end

    // Expand the a-priori codes
    wire        [PRIOR_W-1:0] prior;
    wire signed [  LLR_W-1:0] prior_i;
    wire signed [  LLR_W-1:0] prior_q;
    wire        [  LLR_W-1:0] ext_i;
    wire        [  LLR_W-1:0] ext_q;
    wire        [ CODE_W-1:0] code_i;
    wire        [ CODE_W-1:0] code_q;
    reg         [PRIOR_W-1:0] ext_reg;

    assign prior = prior_reg[(DELAY-2)*PRIOR_W+:PRIOR_W];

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

    always @(posedge clk) begin
        ext_reg <= {code_q, code_i};
    end

    wire [STEP_W-1:0] step_out;

    assign step_out = step_reg[(DELAY-1)*STEP_W+:STEP_W];
    assign m_valid  = step_out[0];
    assign m_word   = step_out[1+:WORD_W];
    assign m_offset = step_out[1+WORD_W+:4];
    assign m_ext    = ext_reg;

endmodule
