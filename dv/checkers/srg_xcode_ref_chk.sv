// Exchange coder and expander checker

`include "srg_defs.vh"
`include "srg_chk.svh"
`include "srg_eq_tags.vh"
`include "srg_xc_dir.svh"

// Codes of the coders of one side against the model
//
// DIRECTION `SRG_XC_FROM_EQ names table LAMBDA_E and `SRG_XC_FROM_DEC table
// LAMBDA_D, as in the model. A coder is combinational, so its code is checked
// against the model's code of its input in every cycle with a known input.
// -32 lies outside the coding rule, and an unknown input has no code, so
// both are skipped while the side writes nothing and fail on a write.
module srg_xcode_coder_chk #(
    parameter DIRECTION = `SRG_XC_FROM_EQ,
    parameter CODERS    = 2
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            valid,
    input wire [   CODERS*`SRG_LLR_W-1:0] values,
    input wire [CODERS*`SRG_XCODE_W-1:0] codes
);

    import "DPI-C" function int srg_xc_code(
        input int direction,
        input int value
    );

    localparam LLR_W = `SRG_LLR_W;
    localparam CODE_W = `SRG_XCODE_W;
    localparam LLR_MAX = `SRG_LLR_MAX;

    // Fill the expected codes from the model
    logic [CODE_W-1:0] model_code[2*LLR_MAX+1];

    initial begin
        for (int v = -LLR_MAX; v <= LLR_MAX; v++) begin
            model_code[v+LLR_MAX] = CODE_W'(srg_xc_code(DIRECTION, v));
        end
    end

    // Find the coders whose code differs from the model's
    logic [CODERS-1:0] wrong;
    logic [CODERS-1:0] outside;
    logic [CODERS-1:0] unknown;

    always_comb begin
        for (int coder = 0; coder < CODERS; coder++) begin
            logic signed [LLR_W-1:0] value;
            value = values[coder*LLR_W+:LLR_W];
            wrong[coder] = 1'b0;
            outside[coder] = 1'b0;
            unknown[coder] = $isunknown(value);
            if (!unknown[coder]) begin
                if (value < -LLR_MAX) begin
                    outside[coder] = 1'b1;
                end else if (codes[coder*CODE_W+:CODE_W] !== model_code[value+LLR_MAX]) begin
                    wrong[coder] = 1'b1;
                end
            end
        end
    end

    // Check every code against the model and every written value in range
    a_code_model :
    assert property (@(posedge clk) disable iff (!rst_n) wrong == '0)
    else `SRG_CHK_FAIL($sformatf("%s coder: values %h give codes %h, which differ from the model's at coders %b",
                                 DIRECTION == `SRG_XC_FROM_EQ ? "LAMBDA_E" : "LAMBDA_D", $sampled(values), $sampled(codes), $sampled(wrong)))

    a_code_range :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> outside == '0)
    else `SRG_CHK_FAIL($sformatf("%s coder: written values %h lie below -%0d", DIRECTION == `SRG_XC_FROM_EQ ? "LAMBDA_E" : "LAMBDA_D",
                                 $sampled(values), LLR_MAX))

    a_code_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> unknown == '0)
    else `SRG_CHK_FAIL($sformatf("%s coder: written values %h hold unknown bits at coders %b",
                                 DIRECTION == `SRG_XC_FROM_EQ ? "LAMBDA_E" : "LAMBDA_D", $sampled(values), $sampled(unknown)))

endmodule

// Values of the expanders of one side against the model
//
// Every code, the negative zero included, has an expansion in the model, so
// each known code is checked in every cycle. An unknown code fails only in a
// cycle in which the unit uses the expanded value.
module srg_xcode_expander_chk #(
    parameter DIRECTION = `SRG_XC_FROM_EQ,
    parameter EXPANDERS = 2
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               valid,
    input wire [EXPANDERS*`SRG_XCODE_W-1:0] codes,
    input wire [   EXPANDERS*`SRG_LLR_W-1:0] values
);

    import "DPI-C" function int srg_xc_expand(
        input int direction,
        input int code
    );

    localparam LLR_W = `SRG_LLR_W;
    localparam CODE_W = `SRG_XCODE_W;

    // Fill the expected values from the model
    logic [LLR_W-1:0] model_value[1<<CODE_W];

    initial begin
        for (int c = 0; c < (1 << CODE_W); c++) begin
            model_value[c] = LLR_W'(srg_xc_expand(DIRECTION, c));
        end
    end

    // Find the expanders whose value differs from the model's
    logic [EXPANDERS-1:0] wrong;
    logic [EXPANDERS-1:0] unknown;

    always_comb begin
        for (int expander = 0; expander < EXPANDERS; expander++) begin
            logic [CODE_W-1:0] code;
            code = codes[expander*CODE_W+:CODE_W];
            unknown[expander] = $isunknown(code);
            wrong[expander] = !unknown[expander] && values[expander*LLR_W+:LLR_W] !== model_value[code];
        end
    end

    // Check every expansion against the model
    a_expand_model :
    assert property (@(posedge clk) disable iff (!rst_n) wrong == '0)
    else `SRG_CHK_FAIL($sformatf("%s expander: codes %h give values %h, which differ from the model's at expanders %b",
                                 DIRECTION == `SRG_XC_FROM_EQ ? "LAMBDA_E" : "LAMBDA_D", $sampled(codes), $sampled(values), $sampled(wrong)))

    a_expand_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> unknown == '0)
    else `SRG_CHK_FAIL($sformatf("%s expander: used codes %h hold unknown bits at expanders %b",
                                 DIRECTION == `SRG_XC_FROM_EQ ? "LAMBDA_E" : "LAMBDA_D", $sampled(codes), $sampled(unknown)))

endmodule

// Equalizer side: the coders and the a-priori expanders of each srg_llr
//
// An 8PSK step reaches its coders one stage later than a QPSK step.
bind srg_llr srg_xcode_coder_chk #(
    .DIRECTION(`SRG_XC_FROM_EQ),
    .CODERS   (3)
) u_xcode_coder_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (psk8 ? step_reg[(DELAY-1)*STEP_W] : step_reg[(DELAY-2)*STEP_W]),
    .values({u_code_axis.value, u_code_q.value, u_code_i.value}),
    .codes ({u_code_axis.code, u_code_q.code, u_code_i.code})
);

bind srg_llr srg_xcode_expander_chk #(
    .DIRECTION(`SRG_XC_FROM_DEC),
    .EXPANDERS(3)
) u_xcode_expander_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (psk8 ? step_reg[(DELAY-1)*STEP_W] : step_reg[(DELAY-2)*STEP_W]),
    .codes ({u_expand_axis.code, u_expand_q.code, u_expand_i.code}),
    .values({u_expand_axis.value, u_expand_q.value, u_expand_i.value})
);

// Equalizer side: the a-priori expanders of the branch metrics
bind srg_bmu_pipe srg_xcode_expander_chk #(
    .DIRECTION(`SRG_XC_FROM_DEC),
    .EXPANDERS(2)
) u_xcode_expander_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (tag1_reg[`SRG_EQ_TAG_VALID]),
    .codes ({u_expand_q.code, u_expand_i.code}),
    .values({u_expand_q.value, u_expand_i.value})
);

// Decoder side: the lane coders, on the cycle of the exchange write
bind srg_ldpc_dp srg_xcode_coder_chk #(
    .DIRECTION(`SRG_XC_FROM_DEC),
    .CODERS   (LANES)
) u_xcode_coder_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (xd_wr_en),
    .values(w4_ext_data),
    .codes (w4_ext_code)
);

// Decoder side: the channel expanders of the lanes, used by the first read
// of a rebuilt column, the extrinsic write and the load sweep
bind srg_ldpc_dp srg_xcode_expander_chk #(
    .DIRECTION(`SRG_XC_FROM_EQ),
    .EXPANDERS(LANES)
) u_xcode_expander_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .valid ((i2_valid_reg && i2_use_lambda) || xd_wr_en || ld2_valid_reg),
`ifdef SRG_REDUCED
    .codes ({
        g_lane[7].u_expand.code,
        g_lane[6].u_expand.code,
        g_lane[5].u_expand.code,
        g_lane[4].u_expand.code,
        g_lane[3].u_expand.code,
        g_lane[2].u_expand.code,
        g_lane[1].u_expand.code,
        g_lane[0].u_expand.code
    }),
    .values({
        g_lane[7].u_expand.value,
        g_lane[6].u_expand.value,
        g_lane[5].u_expand.value,
        g_lane[4].u_expand.value,
        g_lane[3].u_expand.value,
        g_lane[2].u_expand.value,
        g_lane[1].u_expand.value,
        g_lane[0].u_expand.value
    })
`else
    .codes ({
        g_lane[31].u_expand.code,
        g_lane[30].u_expand.code,
        g_lane[29].u_expand.code,
        g_lane[28].u_expand.code,
        g_lane[27].u_expand.code,
        g_lane[26].u_expand.code,
        g_lane[25].u_expand.code,
        g_lane[24].u_expand.code,
        g_lane[23].u_expand.code,
        g_lane[22].u_expand.code,
        g_lane[21].u_expand.code,
        g_lane[20].u_expand.code,
        g_lane[19].u_expand.code,
        g_lane[18].u_expand.code,
        g_lane[17].u_expand.code,
        g_lane[16].u_expand.code,
        g_lane[15].u_expand.code,
        g_lane[14].u_expand.code,
        g_lane[13].u_expand.code,
        g_lane[12].u_expand.code,
        g_lane[11].u_expand.code,
        g_lane[10].u_expand.code,
        g_lane[9].u_expand.code,
        g_lane[8].u_expand.code,
        g_lane[7].u_expand.code,
        g_lane[6].u_expand.code,
        g_lane[5].u_expand.code,
        g_lane[4].u_expand.code,
        g_lane[3].u_expand.code,
        g_lane[2].u_expand.code,
        g_lane[1].u_expand.code,
        g_lane[0].u_expand.code
    }),
    .values({
        g_lane[31].u_expand.value,
        g_lane[30].u_expand.value,
        g_lane[29].u_expand.value,
        g_lane[28].u_expand.value,
        g_lane[27].u_expand.value,
        g_lane[26].u_expand.value,
        g_lane[25].u_expand.value,
        g_lane[24].u_expand.value,
        g_lane[23].u_expand.value,
        g_lane[22].u_expand.value,
        g_lane[21].u_expand.value,
        g_lane[20].u_expand.value,
        g_lane[19].u_expand.value,
        g_lane[18].u_expand.value,
        g_lane[17].u_expand.value,
        g_lane[16].u_expand.value,
        g_lane[15].u_expand.value,
        g_lane[14].u_expand.value,
        g_lane[13].u_expand.value,
        g_lane[12].u_expand.value,
        g_lane[11].u_expand.value,
        g_lane[10].u_expand.value,
        g_lane[9].u_expand.value,
        g_lane[8].u_expand.value,
        g_lane[7].u_expand.value,
        g_lane[6].u_expand.value,
        g_lane[5].u_expand.value,
        g_lane[4].u_expand.value,
        g_lane[3].u_expand.value,
        g_lane[2].u_expand.value,
        g_lane[1].u_expand.value,
        g_lane[0].u_expand.value
    })
`endif
);
