// Cancellation front end unit testbench

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module tb_cancel;

  import "DPI-C" function void cancel_dpi_seed(input int seed);
  import "DPI-C" function int cancel_dpi_random(
    input int lo,
    input int hi
  );
  import "DPI-C" function int cancel_dpi_table_errors();
  import "DPI-C" function int cancel_dpi_soft(input int llr);
  import "DPI-C" function int cancel_dpi_code(input int llr);
  import "DPI-C" function int cancel_dpi_expand(input int code);
  import "DPI-C" function void cancel_dpi_taps(
    input int isi_mem,
    input longint extra
  );
  import "DPI-C" function int cancel_dpi_sample(
    input int sample,
    input longint context_word
  );
  import "DPI-C" function int cancel_dpi_formula(
    input int sample,
    input longint context_word
  );
  import "DPI-C" function void srg_dpi_psk8_soft(
    input int code0,
    input int code1,
    input int code2,
    output int soft_i,
    output int soft_q
  );

  localparam int IsiMem = `SRG_ISI_MEM;
  localparam int Lat = `SRG_CANCEL_LAT;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int SampleW = `SRG_EQ_SAMPLE_W;
  localparam int PriorW = `SRG_EQ_PRIOR_W;
  localparam int ContextW = `SRG_EQ_CONTEXT_W;
  localparam int ExtraW = `SRG_EXTRA_W;
  localparam int Taps = `SRG_EXTRA_TAPS;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int Codes = 1 << CodeW;
  localparam int LlrMax = `SRG_LLR_MAX;
  localparam int Context8W = `SRG_EQ_CONTEXT8_W;
  localparam int Symbols8 = `SRG_PSK8_CANCEL_TAPS;
  localparam int Digits8 = 3;
  localparam int Half = `SRG_EQ_TAG_HALF;
  localparam int MainW = 2 * `SRG_TAP_W;
  localparam int PadCode = (1 << `SRG_XCODE_IDX_W) - 1;
  localparam string ComponentNames[2] = '{"I", "Q"};
  localparam string RailNames[2] = '{"lower", "upper"};

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Front end ports
  logic                table_start = 1'b0;
  logic                psk8 = 1'b0;
  logic [  ExtraW-1:0] extra = '0;
  logic [   MainW-1:0] main_tap = '0;
  logic [ SampleW-1:0] s_sample = '0;
  logic [  PriorW-1:0] s_prior = '0;
  logic [    TagW-1:0] s_tag = '0;
  logic [ContextW-1:0] s_context = '0;
  logic [Context8W-1:0] s_context8 = '0;
  wire  [ SampleW-1:0] m_sample;
  wire  [  PriorW-1:0] m_prior;
  wire  [    TagW-1:0] m_tag;

  srg_cancel dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .table_start(table_start),
      .psk8       (psk8),
      .extra      (extra),
      .main_tap   (main_tap),
      .s_sample   (s_sample),
      .s_prior    (s_prior),
      .s_tag      (s_tag),
      .s_context  (s_context),
      .s_context8 (s_context8),
      .m_sample   (m_sample),
      .m_prior    (m_prior),
      .m_tag      (m_tag)
  );

  // Step as driven, with the expected output
  typedef struct {
    bit                         valid;
    logic [TagW-1:0]            tag;
    logic [PriorW-1:0]          prior;
    logic [SampleW-1:0] sample;
    bit                         limited;
  } step_t;

  step_t in_flight[$];

  int errors = 0;
  int steps = 0;
  int compared = 0;
  int limited_steps = 0;

  // Cover counts of the directed cases
  int code_hits[Codes];
  int rail_limited[2][2];
  int rail_exact[2][2];
  int tap_low_hits[2*Taps];
  int tap_high_hits[2*Taps];
  logic [ExtraW-1:0] taps_now = '0;

  // 8PSK state and cover counts
  logic [MainW-1:0] main_now = '0;
  bit mode8 = 1'b0;
  int steps8 = 0;
  int limited8_steps = 0;
  int code8_hits[Codes];
  int pad8_steps = 0;
  int rail8_limited[2][2];
  int rail8_exact[2][2];
  int tap8_low_hits[2*Symbols8];
  int tap8_high_hits[2*Symbols8];
  bit soft_pending = 1'b0;
  logic [Context8W-1:0] soft_context = '0;

  // Count an error and report the first ones
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
    else if (errors == 21) $display("tb_cancel: further errors are counted only");
  endfunction

  function automatic logic [31:0] random_word();
    return {16'(cancel_dpi_random(0, 65535)), 16'(cancel_dpi_random(0, 65535))};
  endfunction

  // Code of an LLR as the decoder writes it
  function automatic logic [CodeW-1:0] code_of(input int llr);
    return CodeW'(cancel_dpi_code(llr));
  endfunction

  function automatic int llr_of(input logic [CodeW-1:0] code);
    return cancel_dpi_expand(int'(code));
  endfunction

  function automatic logic [ContextW-1:0] random_context();
    logic [ContextW-1:0] context_value;
    for (int i = 0; i < 2 * Taps; i++) begin
      context_value[i*CodeW+:CodeW] = code_of(cancel_dpi_random(-LlrMax, LlrMax));
    end
    return context_value;
  endfunction

  // Count the cases that a valid step reaches
  function automatic void count_step(input logic [ContextW-1:0] context_value, input int formula);
    for (int i = 0; i < 2 * Taps; i++) code_hits[int'(context_value[i*CodeW+:CodeW])]++;

    // A tap reaches the sum through the soft values of both bits of its pair
    for (int j = 0; j < Taps; j++) begin
      bit active;
      active = cancel_dpi_soft(llr_of(context_value[2*j*CodeW+:CodeW])) != 0 ||
          cancel_dpi_soft(llr_of(context_value[(2*j+1)*CodeW+:CodeW])) != 0;
      for (int c = 0; c < 2; c++) begin
        int tap;
        tap = int'($signed(taps_now[16*j+8*c+:8]));
        if (active && tap == -128) tap_low_hits[2*j+c]++;
        if (active && tap == 127) tap_high_hits[2*j+c]++;
      end
    end

    for (int c = 0; c < 2; c++) begin
      int out;
      out = int'($signed(formula[16+8*c+:8]));
      if (formula[c]) rail_limited[c][out>0]++;
      else if (out == `SRG_SAMPLE_MIN || out == `SRG_SAMPLE_MAX) rail_exact[c][out>0]++;
    end
  endfunction

  // Tap k of the five 8PSK taps, component c
  function automatic int tap8(input int k, input int c);
    if (k == 0) return int'($signed(main_now[8*c+:8]));
    return int'($signed(taps_now[16*(k-1)+8*c+:8]));
  endfunction

  function automatic logic [CodeW-1:0] code8(input logic [Context8W-1:0] context_value,
                                             input int m, input int i);
    return context_value[(3*m+i)*CodeW+:CodeW];
  endfunction

  // Expected 8PSK sample from the model's soft symbols and the formula
  task automatic psk8_expected(input logic [SampleW-1:0] sample,
                               input logic [Context8W-1:0] context_value,
                               output logic [SampleW-1:0] result, output bit limited);
    int interference[2];
    interference = '{0, 0};
    limited = 1'b0;
    for (int m = 0; m < Symbols8; m++) begin
      int soft_i;
      int soft_q;
      srg_dpi_psk8_soft(int'(code8(context_value, m, 0)), int'(code8(context_value, m, 1)),
                        int'(code8(context_value, m, 2)), soft_i, soft_q);
      interference[0] += tap8(m, 0) * soft_i - tap8(m, 1) * soft_q;
      interference[1] += tap8(m, 0) * soft_q + tap8(m, 1) * soft_i;

      // Count the codes and the taps at their rails that reach the sum
      for (int i = 0; i < 3; i++) code8_hits[int'(code8(context_value, m, i))]++;
      for (int c = 0; c < 2; c++) begin
        if (soft_i != 0 || soft_q != 0) begin
          if (tap8(m, c) == -128) tap8_low_hits[2*m+c]++;
          if (tap8(m, c) == 127) tap8_high_hits[2*m+c]++;
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      int y;
      int out;
      y = int'($signed(sample[8*c+:8]));
      out = y - ((interference[c] + 16) >>> 5);
      if (out < `SRG_SAMPLE_MIN || out > `SRG_SAMPLE_MAX) begin
        limited = 1'b1;
        rail8_limited[c][out>0]++;
      end else if (out == `SRG_SAMPLE_MIN || out == `SRG_SAMPLE_MAX) begin
        rail8_exact[c][out>0]++;
      end
      out = out < `SRG_SAMPLE_MIN ? `SRG_SAMPLE_MIN : (out > `SRG_SAMPLE_MAX ? `SRG_SAMPLE_MAX : out);
      result[8*c+:8] = 8'(out);
    end
  endtask

  // Value of one axis of the unit's 8PSK soft symbols
  //
  // Each axis is held as three radix-4 digits of {negative, two, one}.
  function automatic int soft8_value(input int axis);
    int value;
    int weight;
    logic [2:0] digit;
    value = 0;
    weight = 1;
    for (int i = 0; i < Digits8; i++) begin
      digit = dut.digits8[(axis*Digits8+i)*3+:3];
      if (digit[1:0] == 2'b11) begin
        fail($sformatf("axis %0d digit %0d holds both one and two", axis, i));
      end
      value += (digit[2] ? -1 : 1) * (digit[1] ? 2 : int'(digit[0])) * weight;
      weight *= 4;
    end
    return value;
  endfunction

  // Compare the unit's soft symbols of the context driven last with the model's
  task automatic check_soft8();
    if (!soft_pending) return;
    soft_pending = 1'b0;
    for (int m = 0; m < Symbols8; m++) begin
      int soft_i;
      int soft_q;
      int unit_i;
      int unit_q;
      srg_dpi_psk8_soft(int'(code8(soft_context, m, 0)), int'(code8(soft_context, m, 1)),
                        int'(code8(soft_context, m, 2)), soft_i, soft_q);
      unit_i = soft8_value(2 * m);
      unit_q = soft8_value(2 * m + 1);
      if (unit_i != soft_i || unit_q != soft_q) begin
        fail($sformatf("symbol %0d of context %h: soft symbol (%0d, %0d), model (%0d, %0d)", m,
                       soft_context, unit_i, unit_q, soft_i, soft_q));
      end
    end
  endtask

  // Compare the outputs with the step driven Lat cycles ago
  task automatic compare_outputs();
    step_t expected;
    check_soft8();
    if (in_flight.size() < Lat) return;
    expected = in_flight.pop_front();
    compared++;
    if (m_tag[`SRG_EQ_TAG_VALID] !== expected.valid) begin
      fail($sformatf("output valid %b, expected %b", m_tag[`SRG_EQ_TAG_VALID], expected.valid));
    end
    if (dut.sample_limited !== (expected.valid && expected.limited)) begin
      fail($sformatf("sample_limited %b, tag valid %b", dut.sample_limited, expected.valid));
    end
    if (expected.valid) begin
      if (m_tag !== expected.tag) begin
        fail($sformatf("m_tag %h, expected %h", m_tag, expected.tag));
      end
      if (m_prior !== expected.prior) begin
        fail($sformatf("m_prior %h, expected %h", m_prior, expected.prior));
      end
      if (m_sample !== expected.sample) begin
        fail($sformatf("m_sample %h, expected %h", m_sample, expected.sample));
      end
    end
  endtask

  // Drive one cycle: a step, a bubble or a table start
  //
  // The testbench drives and samples at the falling edge, away from the edge
  // the unit uses. Data of a bubble is random, and so is the taps bus outside
  // a table start, because the unit must read it only at table_start.
  task automatic drive(input bit valid, input logic [SampleW-1:0] sample,
                       input logic [ContextW-1:0] context_value, input bit start,
                       input logic [ExtraW-1:0] taps);
    step_t next;
    compare_outputs();

    // Drop the steps that a reset edge will meet
    if (!rst_n) foreach (in_flight[i]) in_flight[i].valid = 1'b0;

    next.valid = valid && rst_n;
    next.tag = TagW'(random_word());
    next.tag[`SRG_EQ_TAG_VALID] = valid;
    next.prior = PriorW'(random_word());
    next.limited = 1'b0;
    next.sample = 'x;
    if (valid) begin
      int formula;
      int model;
      formula = cancel_dpi_formula(int'(sample), longint'(context_value));
      model = cancel_dpi_sample(int'(sample), longint'(context_value));
      next.sample = SampleW'(model);
      next.limited = formula[0] || formula[1];
      if (formula[31:16] != model[15:0]) begin
        fail($sformatf(
             "model %h and formula %h differ for sample %h, context %h",
             model[15:0],
             formula[31:16],
             sample,
             context_value
             ));
      end
      count_step(context_value, formula);
      steps++;
      if (next.limited) limited_steps++;
    end

    table_start = start;
    psk8 = mode8;
    extra = start ? taps : {random_word(), random_word()};
    main_tap = start ? main_now : MainW'(random_word());
    s_context8 = Context8W'({random_word(), random_word(), random_word()});
    s_sample = valid ? sample : SampleW'(random_word());
    s_context = valid ? context_value : ContextW'({random_word(), random_word()});
    s_prior = next.prior;
    s_tag = next.tag;
    in_flight.push_back(next);
    @(negedge clk);
  endtask

  task automatic bubble();
    drive(1'b0, '0, '0, 1'b0, '0);
  endtask

  task automatic step(input logic [SampleW-1:0] sample, input logic [ContextW-1:0] context_value);
    drive(1'b1, sample, context_value, 1'b0, '0);
  endtask

  // Drive an 8PSK step, two cycles with one expected sample
  //
  // The second half carries the step's sample and context when hold is set,
  // as the stream controller does, and random data otherwise, which the unit
  // must not read.
  task automatic step8(input logic [SampleW-1:0] sample, input logic [Context8W-1:0] context_value,
                       input bit hold);
    logic [SampleW-1:0] expected;
    bit limited;
    psk8_expected(sample, context_value, expected, limited);
    steps8++;
    if (limited) limited8_steps++;
    for (int h = 0; h < 2; h++) begin
      step_t next;
      compare_outputs();
      next.valid = rst_n;
      next.tag = TagW'(random_word());
      next.tag[`SRG_EQ_TAG_VALID] = 1'b1;
      next.tag[Half] = h[0];
      next.prior = PriorW'(random_word());
      next.sample = expected;
      next.limited = limited;
      table_start = 1'b0;
      psk8 = 1'b1;
      extra = {random_word(), random_word()};
      main_tap = MainW'(random_word());
      s_sample = (h == 0 || hold) ? sample : SampleW'(random_word());
      s_context8 = (h == 0 || hold) ? context_value
                                    : Context8W'({random_word(), random_word(), random_word()});
      s_context = ContextW'({random_word(), random_word()});
      s_prior = next.prior;
      s_tag = next.tag;
      soft_pending = 1'b1;
      soft_context = s_context8;
      in_flight.push_back(next);
      @(negedge clk);
    end
  endtask

  function automatic logic [Context8W-1:0] random_context8();
    logic [Context8W-1:0] context_value;
    for (int i = 0; i < 3 * Symbols8; i++) begin
      context_value[i*CodeW+:CodeW] = code_of(cancel_dpi_random(-LlrMax, LlrMax));
    end
    return context_value;
  endfunction

  // Load 8PSK taps with the unit drained, then wait one to three cycles
  task automatic load_taps8(input logic [ExtraW-1:0] taps, input logic [MainW-1:0] main);
    repeat (Lat) bubble();
    mode8 = 1'b1;
    taps_now = taps;
    main_now = main;
    drive(1'b0, '0, '0, 1'b1, taps);
    repeat (cancel_dpi_random(1, 3)) bubble();
  endtask

  // Load new taps with the unit drained, then wait one to three cycles
  task automatic load_taps(input logic [ExtraW-1:0] taps);
    repeat (Lat) bubble();
    mode8 = 1'b0;
    main_now = MainW'(random_word());
    cancel_dpi_taps(IsiMem, longint'(taps));
    taps_now = taps;
    drive(1'b0, '0, '0, 1'b1, taps);
    repeat (cancel_dpi_random(1, 3)) bubble();
  endtask

  function automatic logic [ExtraW-1:0] random_taps();
    return {random_word(), random_word()};
  endfunction

  // Reset in mid traffic, dropping the steps in flight
  task automatic reset_pulse(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) bubble();
    rst_n = 1'b1;
  endtask

  string test;
  int seed;

  function automatic bit selected(input string name);
    return test == "all" || test == name;
  endfunction

  initial begin
    logic [ContextW-1:0] context_value;
    logic [  ExtraW-1:0] taps;

    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    cancel_dpi_seed(seed);
    $display("tb_cancel: ISI memory %0d, latency %0d, test %s, seed %0d", IsiMem, Lat, test, seed);

    if (cancel_dpi_table_errors() != 0) begin
      fail("the model's soft values differ from round(16 tanh(A / 4))");
    end

    // Reset with random data and no valid step
    repeat (2) @(negedge clk);
    reset_pulse(4);
    repeat (Lat + 1) bubble();

    // Zero taps pass the sample through
    if (selected("zero")) begin
      load_taps('0);
      repeat (300) step(SampleW'(random_word()), random_context());
      $display("tb_cancel: zero taps, %0d steps", steps);
    end

    // Every code in every pair position, on taps at both limits
    //
    // The negative zero is never written, but it is driven too and must
    // cancel nothing.
    if (selected("table")) begin
      load_taps(64'h807f_7f80_7f7f_8080);
      for (int position = 0; position < 2 * Taps; position++) begin
        for (int code = 0; code < Codes; code++) begin
          context_value = '0;
          context_value[position*CodeW+:CodeW] = CodeW'(code);
          step(SampleW'(random_word()), context_value);
        end
      end
      load_taps(random_taps());
      for (int code = 0; code < Codes; code++) begin
        for (int i = 0; i < 2 * Taps; i++) context_value[i*CodeW+:CodeW] = CodeW'(code);
        step(SampleW'(random_word()), context_value);
      end
      $display("tb_cancel: soft table, %0d steps so far", steps);
    end

    // Rails: taps at -128 and 127, contexts at +-31, samples at the rails
    if (selected("rails")) begin
      logic [7:0] patterns[4];
      patterns = '{8'h00, 8'hff, 8'h55, 8'h96};
      for (int p = 0; p < 4; p++) begin
        for (int f = 0; f < 2 * Taps; f++) taps[8*f+:8] = patterns[p][f] ? 8'sd127 : -8'sd128;
        load_taps(taps);
        for (int signs = 0; signs < 256; signs++) begin
          for (int i = 0; i < 2 * Taps; i++) begin
            context_value[i*CodeW+:CodeW] = signs[i] ? code_of(-LlrMax) : code_of(LlrMax);
          end
          step({8'h7f, 8'h80}, context_value);
          step({8'h80, 8'h7f}, context_value);
          step(SampleW'(random_word()), context_value);
        end
      end
      $display("tb_cancel: rails, %0d steps so far", steps);
    end

    // Each component across its limits, shifted by 16 either way
    if (selected("edges")) begin
      logic [ExtraW-1:0] edge_taps[4];
      edge_taps = '{
          64'h0000_0000_0000_0020,
          64'h0000_0000_0000_00e0,
          64'h0000_0000_0000_2000,
          64'h0000_0000_0000_e000
      };
      context_value = '0;
      context_value[0+:CodeW] = code_of(LlrMax);
      for (int e = 0; e < 4; e++) begin
        load_taps(edge_taps[e]);
        for (int y = -128; y <= 127; y++) begin
          logic [7:0] other;
          other = 8'(cancel_dpi_random(0, 255));
          step(e < 2 ? {other, 8'(y)} : {8'(y), other}, context_value);
        end
      end
      $display("tb_cancel: limit edges, %0d steps so far", steps);
    end

    // Random steps, bubbles, tap loads and a reset in mid traffic
    if (selected("random")) begin
      load_taps(random_taps());
      for (int i = 0; i < 6000; i++) begin
        int choice;
        choice = cancel_dpi_random(0, 99);
        if (choice < 70) begin
          context_value = random_context();
          for (int f = 0; f < 2 * Taps; f++) begin
            if (cancel_dpi_random(0, 7) == 0) begin
              context_value[f*CodeW+:CodeW] = code_of(cancel_dpi_random(0, 1) != 0 ? LlrMax : -LlrMax);
            end
          end
          step(SampleW'(random_word()), context_value);
        end else if (choice < 98) begin
          bubble();
        end else if (choice == 98) begin
          load_taps(random_taps());
        end else if (i > 3000 && i < 3100) begin
          reset_pulse(cancel_dpi_random(1, 3));
          load_taps(random_taps());
        end
      end
      $display("tb_cancel: random, %0d steps so far", steps);
    end

    // 8PSK: every code in every position, on taps at both rails
    if (selected("psk8_table")) begin
      logic [Context8W-1:0] context8;
      load_taps8(64'h807f_7f80_7f7f_8080, 16'h7f80);
      for (int position = 0; position < 3 * Symbols8; position++) begin
        for (int code = 0; code < Codes; code++) begin
          // Give each symbol strong first bits, so the third bit shows in the magnitudes
          for (int i = 0; i < 3 * Symbols8; i++) begin
            context8[i*CodeW+:CodeW] = (i % 3 == 2) ? CodeW'(0) : code_of(cancel_dpi_random(0, 1) != 0 ? LlrMax : -LlrMax);
          end
          context8[position*CodeW+:CodeW] = CodeW'(code);
          step8(SampleW'(random_word()), context8, 1'b1);
        end
      end
      load_taps8(random_taps(), MainW'(random_word()));
      for (int code = 0; code < Codes; code++) begin
        for (int i = 0; i < 3 * Symbols8; i++) context8[i*CodeW+:CodeW] = CodeW'(code);
        step8(SampleW'(random_word()), context8, 1'b1);
      end
      $display("tb_cancel: 8PSK soft table, %0d 8PSK steps so far", steps8);
    end

    // 8PSK pads: the last one or two codes of a symbol read +31
    if (selected("psk8_pads")) begin
      logic [Context8W-1:0] context8;
      load_taps8(random_taps(), MainW'(random_word()));
      for (int i = 0; i < 200; i++) begin
        context8 = random_context8();
        for (int m = 0; m < Symbols8; m++) begin
          int pads;
          pads = cancel_dpi_random(0, 2);
          if (pads >= 1) context8[(3*m+2)*CodeW+:CodeW] = CodeW'(PadCode);
          if (pads == 2) context8[(3*m+1)*CodeW+:CodeW] = CodeW'(PadCode);
        end
        step8(SampleW'(random_word()), context8, 1'b1);
        pad8_steps++;
      end
      $display("tb_cancel: 8PSK pads, %0d 8PSK steps so far", steps8);
    end

    // 8PSK rails: taps at -128 and 127, codes at +-31, samples at the rails
    if (selected("psk8_rails")) begin
      logic [Context8W-1:0] context8;
      logic [9:0] patterns[4];
      logic [MainW-1:0] main;
      patterns = '{10'h000, 10'h3ff, 10'h155, 10'h2aa};
      for (int p = 0; p < 4; p++) begin
        for (int f = 0; f < 2; f++) main[8*f+:8] = patterns[p][f] ? 8'sd127 : -8'sd128;
        for (int f = 0; f < 2 * Taps; f++) taps[8*f+:8] = patterns[p][f+2] ? 8'sd127 : -8'sd128;
        load_taps8(taps, main);
        for (int signs = 0; signs < 512; signs++) begin
          logic [14:0] bits;
          bits = {signs[8:0], 6'(cancel_dpi_random(0, 63))};
          for (int i = 0; i < 3 * Symbols8; i++) begin
            context8[i*CodeW+:CodeW] = bits[i] ? code_of(-LlrMax) : code_of(LlrMax);
          end
          step8({8'h7f, 8'h80}, context8, 1'b1);
          step8({8'h80, 8'h7f}, context8, 1'b0);
          step8(SampleW'(random_word()), context8, 1'b1);
        end
      end
      $display("tb_cancel: 8PSK rails, %0d 8PSK steps so far", steps8);
    end

    // 8PSK limit edges: one tap of 32 or -32 against a soft value of 21
    if (selected("psk8_edges")) begin
      logic [Context8W-1:0] context8;
      logic [MainW-1:0] main;
      for (int e = 0; e < 8; e++) begin
        int k;
        int component;
        logic [7:0] value;
        k = (e < 4) ? 0 : 4;
        component = (e / 2) % 2;
        value = e[0] ? 8'he0 : 8'h20;
        taps = '0;
        main = '0;
        if (k == 0) main[8*component+:8] = value;
        else taps[16*(k-1)+8*component+:8] = value;
        load_taps8(taps, main);
        context8 = '0;
        context8[(3*k)*CodeW+:CodeW] = code_of(LlrMax);
        context8[(3*k+1)*CodeW+:CodeW] = code_of(LlrMax);
        context8[(3*k+2)*CodeW+:CodeW] = code_of(LlrMax);
        for (int y = -128; y <= 127; y++) begin
          logic [7:0] other;
          other = 8'(cancel_dpi_random(0, 255));
          step8({8'(y), 8'(y)}, context8, 1'b1);
          step8({other, 8'(y)}, context8, 1'b0);
        end
      end
      $display("tb_cancel: 8PSK limit edges, %0d 8PSK steps so far", steps8);
    end

    // 8PSK random steps, bubbles, tap loads and a reset between steps
    if (selected("psk8_random")) begin
      logic [Context8W-1:0] context8;
      load_taps8(random_taps(), MainW'(random_word()));
      for (int i = 0; i < 4000; i++) begin
        int choice;
        choice = cancel_dpi_random(0, 99);
        if (choice < 70) begin
          context8 = random_context8();
          for (int f = 0; f < 3 * Symbols8; f++) begin
            if (cancel_dpi_random(0, 7) == 0) begin
              context8[f*CodeW+:CodeW] = code_of(cancel_dpi_random(0, 1) != 0 ? LlrMax : -LlrMax);
            end
          end
          step8(SampleW'(random_word()), context8, cancel_dpi_random(0, 1) != 0);
        end else if (choice < 98) begin
          bubble();
        end else if (choice == 98) begin
          load_taps8(random_taps(), MainW'(random_word()));
        end else if (i > 2000 && i < 2100) begin
          reset_pulse(cancel_dpi_random(1, 3));
          load_taps8(random_taps(), MainW'(random_word()));
        end
      end
      $display("tb_cancel: 8PSK random, %0d 8PSK steps so far", steps8);
    end

    // Back to QPSK after 8PSK
    if (selected("psk8_back")) begin
      load_taps(random_taps());
      repeat (200) step(SampleW'(random_word()), random_context());
      $display("tb_cancel: QPSK after 8PSK, %0d steps", steps);
    end

    repeat (Lat + 2) bubble();

    // Check the directed cases were reached
    if (test == "all") begin
      for (int code = 0; code < Codes; code++) begin
        if (code_hits[code] == 0) begin
          fail($sformatf("no step with the code %h", code));
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int high = 0; high < 2; high++) begin
          $display("tb_cancel: %s %s rail: %0d limited, %0d exact", ComponentNames[c],
                   RailNames[high], rail_limited[c][high], rail_exact[c][high]);
          if (rail_limited[c][high] == 0 || rail_exact[c][high] == 0) begin
            fail($sformatf(
                 "%s %s rail not both limited and met exactly", ComponentNames[c], RailNames[high]
                 ));
          end
        end
      end
      for (int f = 0; f < 2 * Taps; f++) begin
        if (tap_low_hits[f] == 0 || tap_high_hits[f] == 0) begin
          fail($sformatf("extra tap field %0d not used at both -128 and 127", f));
        end
      end

      // The same for 8PSK, with tap L as field 0 and 1
      for (int code = 0; code < Codes; code++) begin
        if (code8_hits[code] == 0) fail($sformatf("no 8PSK step with the code %h", code));
      end
      for (int c = 0; c < 2; c++) begin
        for (int high = 0; high < 2; high++) begin
          $display("tb_cancel: 8PSK %s %s rail: %0d limited, %0d exact", ComponentNames[c],
                   RailNames[high], rail8_limited[c][high], rail8_exact[c][high]);
          if (rail8_limited[c][high] == 0 || rail8_exact[c][high] == 0) begin
            fail($sformatf(
                 "8PSK %s %s rail not both limited and met exactly", ComponentNames[c], RailNames[high]
                 ));
          end
        end
      end
      for (int f = 0; f < 2 * Symbols8; f++) begin
        if (tap8_low_hits[f] == 0 || tap8_high_hits[f] == 0) begin
          fail($sformatf("8PSK tap field %0d not used at both -128 and 127", f));
        end
      end
      if (pad8_steps == 0) fail("no 8PSK step with pads");
    end

    $display("tb_cancel: %0d steps, %0d limited, %0d cycles compared", steps, limited_steps,
             compared);
    $display("tb_cancel: %0d 8PSK steps, %0d limited", steps8, limited8_steps);
    if (srg_chk_pkg::failures != 0) begin
      fail($sformatf("%0d bound checker failures", srg_chk_pkg::failures));
    end
    if (steps == 0 && steps8 == 0) begin
      fail($sformatf("no step ran for test %s", test));
    end
    if (errors == 0) $display("tb_cancel: PASS");
    else $error("tb_cancel: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
