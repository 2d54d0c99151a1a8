// Branch metric unit testbench

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module tb_srg_bmu;

  `include "srg_dpi.svh"

  import "DPI-C" function int bmu_dpi_qpsk_energy(
    input int taps_lo,
    input int taps_hi,
    input int sigma,
    input int taps,
    input int energy_class
  );
  import "DPI-C" function int bmu_dpi_qpsk_branch(
    input int sample,
    input int taps_lo,
    input int taps_hi,
    input int sigma,
    input int taps,
    input int code0,
    input int code1,
    input int branch
  );

  localparam int Streams = `SRG_EQ_STREAMS;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int SampleW = `SRG_EQ_SAMPLE_W;
  localparam int PriorW = `SRG_EQ_PRIOR_W;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int BmW = `SRG_BM_W;
  localparam int GammaW = `SRG_EQ_GAMMA_W;
  localparam int Branches = `SRG_BRANCHES;
  localparam int States = `SRG_STATES;
  localparam int Taps = `SRG_TAPS;
  localparam int Classes = `SRG_EQ_CLASSES;
  localparam int EnergyW = `SRG_EQ_ENERGY_W;
  localparam int RotW = `SRG_ROT_TAP_W;
  localparam int Psk8Mem = `SRG_PSK8_MEM;
  localparam int Psk8Taps = Psk8Mem + 1;
  localparam int Psk8States = `SRG_PSK8_STATES;
  localparam int HalfTurn = (Psk8Mem == 2) ? 'h124 : 'h24;
  localparam int WordLsb = `SRG_EQ_TAG_WORD_LSB;
  localparam int WordW = `SRG_EQ_TAG_WORD_W;
  localparam int Latency = 5;
  localparam int Steps = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic table_start = 1'b0;
  wire table_done;
  logic psk8 = 1'b0;
  logic [`SRG_SCALE_W-1:0] sigma = '0;
  logic [`SRG_TAPS_W-1:0] taps = '0;
  logic [Streams*SampleW-1:0] s_sample = '0;
  logic [Streams*PriorW-1:0] s_prior = '0;
  logic [Streams*TagW-1:0] s_tag = '0;
  wire [Streams*TagW-1:0] m_tag;
  wire [Streams*GammaW-1:0] m_gamma;

  always #5 clk = ~clk;

  srg_bmu dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .table_start(table_start),
      .table_done (table_done),
      .psk8       (psk8),
      .sigma      (sigma),
      .taps       (taps),
      .s_sample   (s_sample),
      .s_prior    (s_prior),
      .s_tag      (s_tag),
      .m_tag      (m_tag),
      .m_gamma    (m_gamma)
  );

  int errors = 0;
  int checked = 0;
  int cycle = 0;
  int table_cycles[2] = '{-1, -1};

  // Inputs of each step, indexed by the step number carried in the tag
  int step_sample[Streams][1024];
  int step_code[Streams][1024][3];
  int step_cycle[Streams][1024];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int taps_lo();
    return int'(taps[31:0]);
  endfunction

  function automatic int taps_hi();
    return int'(taps[63:32]);
  endfunction

  // Branch held by position p of a stream in cycle h of an 8PSK step, -1 when unused
  function automatic int psk8_branch(int stream, int p, int h);
    int s;
    int j;
    int b;
    if (stream % 2 == 0) begin
      s = p % States;
      j = p / States;
      if (s >= Psk8States) return -1;
      b = s + Psk8States * j;
    end else begin
      s = p / 4;
      j = p % 4;
      if (s >= Psk8States) return -1;
      b = j + 8 * s;
    end
    return (h != 0) ? (b ^ HalfTurn) : b;
  endfunction

  // Compare every position of a step's metrics with the reference
  task automatic check_metrics(int stream, int step, int h, logic [GammaW-1:0] gamma);
    int sample = step_sample[stream][step];
    int expected;
    int b;
    for (int p = 0; p < Branches; p++) begin
      logic [BmW-1:0] got = gamma[p*BmW+:BmW];
      if (psk8) begin
        b = psk8_branch(stream, p, h);
        if (b < 0) begin
          if ($isunknown(got)) begin
            errors++;
            if (errors < 20) $display("tb_srg_bmu: ERROR unused position %0d of stream %0d is X", p, stream);
          end
          continue;
        end
        expected = srg_dpi_psk8_branch(sample, taps_lo(), taps_hi(), int'(sigma), step_code[stream][step][0],
                                       step_code[stream][step][1], step_code[stream][step][2], b);
      end else begin
        expected = bmu_dpi_qpsk_branch(sample, taps_lo(), taps_hi(), int'(sigma), Taps,
                                       step_code[stream][step][0], step_code[stream][step][1], p);
      end
      checked++;
      if ($isunknown(got) || int'(got) != expected) begin
        errors++;
        if (errors < 20)
          $display("tb_srg_bmu: ERROR %s stream %0d step %0d half %0d position %0d branch %0d: %0d, expected %0d",
                   psk8 ? "8PSK" : "QPSK", stream, step, h, p, psk8 ? b : p, got, expected);
      end
    end
  endtask

  // Check the metrics one cycle after their tag
  logic [Streams*TagW-1:0] tag_seen = '0;

  always @(posedge clk) begin
    tag_seen <= m_tag;
    for (int k = 0; k < Streams; k++) begin
      if (rst_n && tag_seen[k*TagW+`SRG_EQ_TAG_VALID]) begin
        automatic int step = int'(tag_seen[k*TagW+WordLsb+:WordW]);
        automatic int h = int'(tag_seen[k*TagW+`SRG_EQ_TAG_HALF]);
        if (cycle - 1 - step_cycle[k][step] - h != Latency) begin
          errors++;
          $display("tb_srg_bmu: ERROR stream %0d step %0d tag latency %0d, expected %0d", k, step,
                   cycle - 1 - step_cycle[k][step] - h, Latency);
        end
        check_metrics(k, step, h, m_gamma[k*GammaW+:GammaW]);
      end
    end
  end

  // Load the tables of a pass and check them
  task automatic start_pass(logic mode, logic [7:0] scale, logic [63:0] tap_word);
    int start;
    int expected;
    int rot_i;
    int rot_q;
    @(negedge clk);
    psk8 = mode;
    sigma = scale;
    taps = tap_word;
    table_start = 1'b1;
    start = cycle;
    @(negedge clk);
    table_start = 1'b0;
    while (!table_done) @(negedge clk);
    if (table_cycles[mode] >= 0 && table_cycles[mode] != cycle - start) begin
      errors++;
      $display("tb_srg_bmu: ERROR table took %0d cycles, before %0d", cycle - start, table_cycles[mode]);
    end
    table_cycles[mode] = cycle - start;
    @(negedge clk);

    // Rotated taps, checked in both modes
    for (int k = 0; k < Psk8Taps; k++) begin
      for (int odd = 0; odd < 2; odd++) begin
        logic signed [RotW-1:0] got_i;
        logic signed [RotW-1:0] got_q;
        srg_dpi_psk8_rot_tap(int'(taps[16*k+:8]), int'(taps[16*k+8+:8]), odd, rot_i, rot_q);
        got_i = (odd != 0) ? dut.rot_odd_reg[2*k*RotW+:RotW] : dut.rot_even_reg[2*k*RotW+:RotW];
        got_q = (odd != 0) ? dut.rot_odd_reg[(2*k+1)*RotW+:RotW] : dut.rot_even_reg[(2*k+1)*RotW+:RotW];
        checked++;
        if (int'(got_i) != rot_i || int'(got_q) != rot_q) begin
          errors++;
          $display("tb_srg_bmu: ERROR rotated tap %0d odd %0d: (%0d, %0d), expected (%0d, %0d)", k, odd,
                   got_i, got_q, rot_i, rot_q);
        end
      end
    end

    // Energy table
    for (int c = 0; c < (mode ? Psk8States : Classes); c++) begin
      logic [EnergyW-1:0] got = dut.energy_reg[c*EnergyW+:EnergyW];
      if (mode) expected = srg_dpi_psk8_energy(taps_lo(), taps_hi(), int'(sigma), c);
      else expected = bmu_dpi_qpsk_energy(taps_lo(), taps_hi(), int'(sigma), Taps, c);
      checked++;
      if ($isunknown(got) || int'(got) != expected) begin
        errors++;
        $display("tb_srg_bmu: ERROR %s energy class %0d: %0d, expected %0d", mode ? "8PSK" : "QPSK", c,
                 got, expected);
      end
    end
  endtask

  // Draw a sample, often at a rail
  function automatic logic [7:0] draw_component();
    case ($urandom % 4)
      0: return 8'h80;
      1: return 8'h7f;
      default: return 8'($urandom);
    endcase
  endfunction

  // Draw an exchange code, sometimes the pad value +31
  function automatic int draw_code();
    return ($urandom % 4 == 0) ? 15 : int'($urandom % 32);
  endfunction

  // Run steps on every stream, back to back, then let the pipeline drain
  task automatic run_steps();
    for (int step = 0; step < Steps; step++) begin
      for (int h = 0; h < (psk8 ? 2 : 1); h++) begin
        @(negedge clk);
        for (int k = 0; k < Streams; k++) begin
          logic [TagW-1:0] tag = '0;
          if (h == 0) begin
            step_sample[k][step] = int'({draw_component(), draw_component()});
            for (int c = 0; c < 3; c++) step_code[k][step][c] = draw_code();
            step_cycle[k][step] = cycle;
          end
          tag[`SRG_EQ_TAG_VALID] = 1'b1;
          tag[WordLsb+:WordW] = WordW'(step);
          tag[`SRG_EQ_TAG_HALF] = 1'(h);
          tag[`SRG_EQ_TAG_PRIOR2_LSB+:CodeW] = CodeW'(step_code[k][step][2]);
          s_tag[k*TagW+:TagW] = tag;
          s_sample[k*SampleW+:SampleW] = SampleW'(step_sample[k][step]);
          s_prior[k*PriorW+:PriorW] = {CodeW'(step_code[k][step][1]), CodeW'(step_code[k][step][0])};
        end
      end
    end
    @(negedge clk);
    s_tag = '0;
    repeat (Latency + 3) @(negedge clk);
  endtask

  task automatic run_case(string name, logic mode, logic [7:0] scale, logic [63:0] tap_word);
    int errors_before = errors;
    int checked_before = checked;
    start_pass(mode, scale, tap_word);
    run_steps();
    $display("tb_srg_bmu: %s %s sigma %0d taps %h, %0d values checked, %0d errors", mode ? "8PSK" : "QPSK",
             name, scale, tap_word, checked - checked_before, errors - errors_before);
  endtask

  // Taps of magnitude near 127 sqrt(2) on both axes
  function automatic logic [63:0] corner_taps(int which);
    logic [15:0] tap;
    case (which)
      0: tap = {8'h7f, 8'h7f};
      1: tap = {8'h80, 8'h80};
      default: tap = {8'h80, 8'h7f};
    endcase
    return {tap, tap, tap, tap};
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    srg_dpi_build(`SRG_ISI_MEM, `SRG_NMAX);
    $display("tb_srg_bmu: build L = %0d, %0d positions a stream, seed %0d", `SRG_ISI_MEM, Branches, seed);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int mode = 0; mode < 2; mode++) begin
      for (int n = 0; n < 3; n++) run_case("random", 1'(mode), 8'($urandom), {$urandom, $urandom});
      for (int n = 0; n < 3; n++) run_case("corner", 1'(mode), 8'd255, corner_taps(n));
      run_case("mixed corner", 1'(mode), 8'd255, {16'h807f, 16'h8080, 16'h7f80, 16'h7f7f});
    end

    // Back to QPSK after 8PSK
    run_case("random", 1'b0, 8'd255, {$urandom, $urandom});

    $display("tb_srg_bmu: table of %0d cycles in QPSK and %0d in 8PSK", table_cycles[0], table_cycles[1]);
    if (table_cycles[0] != table_cycles[1]) begin
      errors++;
      $display("tb_srg_bmu: ERROR the table takes different cycle counts in the two modes");
    end
    if (checked == 0) begin
      errors++;
      $display("tb_srg_bmu: ERROR nothing was checked");
    end
    if (errors != 0) $error("tb_srg_bmu: FAIL, %0d errors in %0d checks", errors, checked);
    else $display("tb_srg_bmu: PASS, %0d checks", checked);
    $finish;
  end

  // Stop a hung run
  initial begin
    #50_000_000;
    $error("tb_srg_bmu: FAIL, cycle watchdog");
    $finish;
  end

endmodule
