// Exchange coder and expander unit testbench

`include "srg_defs.vh"
`include "srg_xc_dir.svh"

module tb_xcode;

  import "DPI-C" function int xcode_dpi_index_bits();
  import "DPI-C" function int xcode_dpi_spec_level(
    input int direction,
    input int q
  );
  import "DPI-C" function int xcode_dpi_spec_in_force(input int direction);
  import "DPI-C" function int xcode_dpi_code(
    input int direction,
    input int value
  );
  import "DPI-C" function int xcode_dpi_expand(
    input int direction,
    input int code
  );

  localparam int LlrW = `SRG_LLR_W;
  localparam int LlrMax = `SRG_LLR_MAX;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int IndexW = `SRG_XCODE_IDX_W;
  localparam int Levels = `SRG_XCODE_LEVELS;
  localparam int MagW = `SRG_XCODE_MAG_W;
  localparam int TableW = `SRG_XCODE_TABLE_W;
  localparam int NegativeZero = 1 << `SRG_XCODE_SIGN;
  localparam logic [TableW-1:0] LambdaE = `SRG_LAMBDA_E;
  localparam logic [TableW-1:0] LambdaD = `SRG_LAMBDA_D;
  localparam string TableNames[2] = '{"lambda_E", "lambda_D"};

  // One coder and one expander a table
  logic [LlrW-1:0] value[2];
  wire [CodeW-1:0] code[2];
  logic [CodeW-1:0] stored[2];
  wire [LlrW-1:0] expanded[2];

  srg_xc_coder #(
      .LEVELS(LambdaE)
  ) coder_e (
      .value(value[0]),
      .code (code[0])
  );

  srg_xc_coder #(
      .LEVELS(LambdaD)
  ) coder_d (
      .value(value[1]),
      .code (code[1])
  );

  srg_xc_expander #(
      .LEVELS(LambdaE)
  ) expander_e (
      .code (stored[0]),
      .value(expanded[0])
  );

  srg_xc_expander #(
      .LEVELS(LambdaD)
  ) expander_d (
      .code (stored[1]),
      .value(expanded[1])
  );

  int errors = 0;

  // Count an error and report the first ones
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
    else if (errors == 21) $display("tb_xcode: further errors are counted only");
  endfunction

  function automatic int table_level(input int direction, input int q);
    logic [TableW-1:0] levels;
    levels = direction == `SRG_XC_FROM_EQ ? LambdaE : LambdaD;
    return int'(levels[q*MagW+:MagW]);
  endfunction

  // Compare the tables with those of the model
  task automatic check_tables();
    int model_bits;
    model_bits = xcode_dpi_index_bits();
    if (model_bits != IndexW) begin
      fail($sformatf("index width %0d in the RTL, %0d in the model", IndexW, model_bits));
    end
    for (int direction = `SRG_XC_FROM_EQ; direction <= `SRG_XC_FROM_DEC; direction++) begin
      string name = TableNames[direction];
      string levels = "";
      if (xcode_dpi_spec_in_force(direction) != 1) begin
        fail($sformatf("%s: the model codes with other tables than its specification", name));
      end
      for (int q = 0; q < Levels; q++) begin
        int rtl_level;
        int model_level;
        rtl_level = table_level(direction, q);
        model_level = xcode_dpi_spec_level(direction, q);
        levels = {levels, $sformatf(" %0d", rtl_level)};
        if (rtl_level != model_level) begin
          fail($sformatf("%s: level %0d is %0d, model %0d", name, q, rtl_level, model_level));
        end
      end
      $display("tb_xcode: %s levels%s", name, levels);
    end
  endtask

  // Every value through both coders
  task automatic check_coders();
    for (int direction = `SRG_XC_FROM_EQ; direction <= `SRG_XC_FROM_DEC; direction++) begin
      string name = TableNames[direction];
      for (int v = -LlrMax; v <= LlrMax; v++) begin
        int want;
        value[direction] = LlrW'(v);
        #1;
        want = xcode_dpi_code(direction, v);
        if (code[direction] !== CodeW'(want)) begin
          fail($sformatf("%s coder: %0d gives %0d, model %0d", name, v, code[direction], want));
        end
        if (code[direction] === CodeW'(NegativeZero)) begin
          fail($sformatf("%s coder: value %0d gives the negative zero", name, v));
        end
      end
      $display("tb_xcode: %s coder, values %0d to %0d compared", name, -LlrMax, LlrMax);
    end
  endtask

  // Every code through both expanders
  task automatic check_expanders();
    for (int direction = `SRG_XC_FROM_EQ; direction <= `SRG_XC_FROM_DEC; direction++) begin
      string name = TableNames[direction];
      for (int c = 0; c < (1 << CodeW); c++) begin
        int want;
        logic signed [LlrW-1:0] got;
        stored[direction] = CodeW'(c);
        #1;
        want = xcode_dpi_expand(direction, c);
        got  = expanded[direction];
        if (expanded[direction] !== LlrW'(want)) begin
          fail($sformatf("%s expander: code %0d gives %0d, model %0d", name, c, got, want));
        end
        if (c == NegativeZero && expanded[direction] !== '0) begin
          fail($sformatf("%s expander: the negative zero gives %0d", name, got));
        end
      end
      $display("tb_xcode: %s expander, codes 0 to %0d compared", name, (1 << CodeW) - 1);
    end
  endtask

  initial begin
    value  = '{default: '0};
    stored = '{default: '0};
    $display("tb_xcode: %0d-bit codes, %0d levels", CodeW, Levels);
    check_tables();
    check_coders();
    check_expanders();

    if (errors == 0) $display("tb_xcode: PASS");
    else $error("tb_xcode: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
