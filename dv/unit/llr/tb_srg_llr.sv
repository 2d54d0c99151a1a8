// LLR unit testbench

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module tb_srg_llr;

  localparam int IsiMem = `SRG_ISI_MEM;
  localparam int States = `SRG_STATES;
  localparam int Branches = `SRG_BRANCHES;
  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int ExtW = `SRG_EQ_EXT_W;
  localparam int WordW = `SRG_EQ_TAG_WORD_W;
  localparam int AlphaW = `SRG_EQ_ALPHA_W;
  localparam int GammaW = `SRG_EQ_GAMMA_W;
  localparam int LlrMax = 31;
  localparam int GammaMax = 511;

  // 8PSK trellis: memory L-1, state u_1 + 8 u_2, branch u_0 + 8 u_1 + 64 u_2
  localparam int Mem8 = IsiMem - 1;
  localparam int States8 = 1 << (3 * Mem8);
  localparam int Branches8 = 8 * States8;

  // Cycles from the sampled input of a step (its second cycle in 8PSK) to m_valid
  localparam int QpskLatency = IsiMem + 2;
  localparam int Psk8Latency = IsiMem + 3;

  localparam int WatchdogCycles = 400000;

  // Tables of the exchange codes and the 8PSK labels (b0 + 2 b1 + 4 b2)
  localparam int LambdaE[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 9, 11, 13, 15, 18, 21, 25, 31};
  localparam int LambdaD[16] = '{0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 31};
  localparam int Label8[8] = '{0, 4, 5, 1, 3, 7, 6, 2};

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Unit ports
  logic              psk8 = 1'b0;
  logic              s_valid = 1'b0;
  logic              s_window = 1'b0;
  logic              s_half = 1'b0;
  logic [ WordW-1:0] s_word = '0;
  logic [       3:0] s_offset = '0;
  logic [  ExtW-1:0] s_prior = '0;
  logic [AlphaW-1:0] s_alpha = '0;
  logic [AlphaW-1:0] s_beta = '0;
  logic [GammaW-1:0] s_gamma = '0;
  wire               m_valid;
  wire  [ WordW-1:0] m_word;
  wire  [       3:0] m_offset;
  wire  [  ExtW-1:0] m_ext;

  srg_llr dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .psk8    (psk8),
      .s_valid (s_valid),
      .s_window(s_window),
      .s_half  (s_half),
      .s_word  (s_word),
      .s_offset(s_offset),
      .s_prior (s_prior),
      .s_alpha (s_alpha),
      .s_beta  (s_beta),
      .s_gamma (s_gamma),
      .m_valid (m_valid),
      .m_word  (m_word),
      .m_offset(m_offset),
      .m_ext   (m_ext)
  );

  // Random numbers of the testbench's own, the same in every simulator
  longint unsigned state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return int'(state[47:16]);
  endfunction

  function automatic int below(input int limit);
    return int'(next_random() % limit);
  endfunction

  // Results and counters
  int errors = 0;
  int steps = 0;
  int compared = 0;
  int cycle = 0;
  int ties[3];
  int saturated_high[3];
  int saturated_low[3];
  int code_hits[3][32];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("tb_srg_llr: %s", message);
  endfunction

  // Reference from the definitions
  function automatic int expand_d(input int code);
    int magnitude;
    magnitude = LambdaD[code%16];
    return (code >= 16) ? -magnitude : magnitude;
  endfunction

  function automatic int code_e(input int value);
    int magnitude;
    int index;
    magnitude = (value < 0) ? -value : value;
    index = 0;
    for (int k = 1; k < 16; k++) begin
      if (2 * magnitude > LambdaE[k-1] + LambdaE[k]) index++;
    end
    return (value < 0 && index != 0) ? 16 + index : index;
  endfunction

  // E = clamp((L - 2 A) >> 1, -31, 31), the shift rounding down
  function automatic int extrinsic(input int llr, input int prior);
    int half;
    int difference;
    difference = llr - 2 * prior;
    half = (difference >= 0) ? difference / 2 : -((1 - difference) / 2);
    if (half > LlrMax) return LlrMax;
    if (half < -LlrMax) return -LlrMax;
    return half;
  endfunction

  // Add four to every 8PSK symbol of a branch or state index
  function automatic int half_turn(input int index, input int symbols);
    int turned;
    turned = 0;
    for (int k = 0; k < symbols; k++) begin
      turned += (((index >> (3 * k)) % 8 + 4) % 8) << (3 * k);
    end
    return turned;
  endfunction

  // One step: true metrics before the modulo wrap, branch metrics by branch
  int alpha_true[States];
  int beta_true[States];
  int gamma[Branches8 > Branches ? Branches8 : Branches];
  int prior_code[3];

  typedef struct {
    int word;
    int offset;
    int codes[3];
    int sampled;
    bit psk8;
  } expect_t;

  expect_t expected[$];

  // Expected codes of the step, one bit after the other
  function automatic void reference(input bit eight, output int codes[3]);
    int lambda;
    int best[3][2];
    int llr;
    int value;
    int bits;
    int count;
    int label;
    int old_state;
    int new_state;
    bits = eight ? 3 : 2;
    count = eight ? Branches8 : Branches;
    for (int i = 0; i < 3; i++) begin
      best[i][0] = 32'h7fff_ffff;
      best[i][1] = 32'h7fff_ffff;
    end
    for (int b = 0; b < count; b++) begin
      if (eight) begin
        old_state = b / 8;
        new_state = b % States8;
        label = Label8[b%8];
      end else begin
        old_state = b / 4;
        new_state = b % States;
        label = b % 4;
      end
      lambda = alpha_true[old_state] + gamma[b] + beta_true[new_state];
      for (int i = 0; i < bits; i++) begin
        if (lambda < best[i][(label>>i)&1]) best[i][(label>>i)&1] = lambda;
      end
    end
    codes[2] = 0;
    for (int i = 0; i < bits; i++) begin
      llr = best[i][1] - best[i][0];
      if (llr == 0) ties[i]++;
      value = extrinsic(llr, expand_d(prior_code[i]));
      if (value == LlrMax && llr - 2 * expand_d(prior_code[i]) > 2 * LlrMax + 1) begin
        saturated_high[i]++;
      end
      if (value == -LlrMax && llr - 2 * expand_d(prior_code[i]) < -2 * LlrMax) begin
        saturated_low[i]++;
      end
      codes[i] = code_e(value);
    end
  endfunction

  // Draw the metrics of a step
  //
  // Both state metric vectors are offsets of at most SPREAD above a random
  // base, wrapped modulo 2^12 on the ports. The unit is exact while every
  // metric lies within 2047 of state 0.
  function automatic void draw_step(input bit eight);
    int kind;
    int spread;
    int alpha_base;
    int beta_base;
    int limit;
    kind = below(8);
    spread = below(2) != 0 ? 2047 : 1022;
    alpha_base = below(4) == 0 ? 4096 - below(3) : below(4096);
    beta_base = below(4) == 0 ? 4096 - below(3) : below(4096);
    for (int x = 0; x < States; x++) begin
      case (kind)
        0, 1, 2: begin
          alpha_true[x] = alpha_base + below(spread + 1);
          beta_true[x] = beta_base + below(spread + 1);
        end
        3, 4: begin
          alpha_true[x] = alpha_base + (below(2) != 0 ? spread : 0);
          beta_true[x] = beta_base + (below(2) != 0 ? spread : 0);
        end
        5: begin
          alpha_true[x] = alpha_base + below(3);
          beta_true[x] = beta_base + below(3);
        end
        default: begin
          alpha_true[x] = alpha_base;
          beta_true[x] = beta_base;
        end
      endcase
    end
    limit = eight ? Branches8 : Branches;
    for (int b = 0; b < limit; b++) begin
      case (kind)
        0: gamma[b] = below(GammaMax + 1);
        1: gamma[b] = below(4) == 0 ? (below(2) != 0 ? GammaMax : 0) : below(GammaMax + 1);
        2, 3: gamma[b] = below(2) != 0 ? GammaMax : 0;
        4: gamma[b] = below(64);
        5: gamma[b] = below(3);
        6: gamma[b] = 0;
        default: gamma[b] = GammaMax;
      endcase
    end
    for (int i = 0; i < 3; i++) begin
      case (below(4))
        0: prior_code[i] = 15;
        1: prior_code[i] = 31;
        default: prior_code[i] = below(32);
      endcase
    end
  endfunction

  // Fill the ports of one cycle
  //
  // States of the QPSK vectors that the 8PSK trellis lacks carry random
  // values, and so do positions past the 8PSK branches.
  function automatic void fill_ports(input bit eight, input bit second);
    int branch;
    for (int x = 0; x < States; x++) begin
      s_alpha[x*SmW+:SmW] = SmW'(alpha_true[x]);
      s_beta[x*SmW+:SmW] = SmW'(beta_true[x]);
    end
    for (int p = 0; p < Branches; p++) begin
      if (!eight) begin
        s_gamma[p*BmW+:BmW] = BmW'(gamma[p]);
      end else if (p / 4 >= States8) begin
        s_gamma[p*BmW+:BmW] = BmW'(below(GammaMax + 1));
      end else begin
        branch = p % 4 + 8 * (p / 4);
        if (second) branch = half_turn(branch, Mem8 + 1);
        s_gamma[p*BmW+:BmW] = BmW'(gamma[branch]);
      end
    end
  endfunction

  // Drive one step, its two cycles in 8PSK
  task automatic step(input bit eight);
    expect_t entry;
    bit window;
    int word;
    int offset;
    window = below(10) != 0;
    word = below(1 << WordW);
    offset = below(16);
    draw_step(eight);
    if (window) begin
      reference(eight, entry.codes);
      if (!eight) entry.codes[2] = 0;
    end
    for (int half = 0; half < (eight ? 2 : 1); half++) begin
      if (half == 1 && below(8) == 0) idle(1 + below(2));
      @(negedge clk);
      s_valid = 1'b1;
      s_window = window;
      s_half = half[0];
      s_word = WordW'(word);
      s_offset = 4'(offset);
      s_prior = {CodeW'(eight ? prior_code[2] : below(32)), CodeW'(prior_code[1]),
                 CodeW'(prior_code[0])};
      fill_ports(eight, half == 1);
    end
    if (window) begin
      entry.word = word;
      entry.offset = offset;
      entry.sampled = cycle + 1;
      entry.psk8 = eight;
      expected.push_back(entry);
    end
    steps++;
  endtask

  // Leave the inputs idle with random data on them
  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      s_valid = 1'b0;
      s_window = below(2) != 0;
      s_half = below(2) != 0;
      s_word = WordW'(below(1 << WordW));
      s_prior = ExtW'(next_random());
      for (int p = 0; p < Branches; p++) s_gamma[p*BmW+:BmW] = BmW'(below(GammaMax + 1));
    end
  endtask

  // Run steps in one mode, with gaps, and let the pipeline drain
  task automatic run_block(input bit eight, input int count);
    @(negedge clk);
    psk8 = eight;
    for (int k = 0; k < count; k++) begin
      step(eight);
      if (below(4) == 0) idle(1 + below(3));
    end
    idle(Psk8Latency + 4);
    if (expected.size() != 0) begin
      fail($sformatf("%0d steps of the %s block gave no m_valid", expected.size(),
                     eight ? "8PSK" : "QPSK"));
      expected.delete();
    end
  endtask

  // Compare every output step with the reference
  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    expect_t entry;
    int latency;
    int code;
    if (rst_n && m_valid) begin
      if (expected.size() == 0) begin
        fail($sformatf("m_valid at cycle %0d without a step in the window", cycle));
      end else begin
        entry = expected.pop_front();
        latency = cycle + 1 - entry.sampled;
        compared++;
        if (latency != (entry.psk8 ? Psk8Latency : QpskLatency)) begin
          fail($sformatf("%s step left after %0d cycles, not %0d", entry.psk8 ? "8PSK" : "QPSK",
                         latency, entry.psk8 ? Psk8Latency : QpskLatency));
        end
        if (int'(m_word) != entry.word || int'(m_offset) != entry.offset) begin
          fail($sformatf("word %0d offset %0d, expected %0d and %0d", m_word, m_offset,
                         entry.word, entry.offset));
        end
        for (int i = 0; i < 3; i++) begin
          code = int'(m_ext[i*CodeW+:CodeW]);
          code_hits[i][code]++;
          if (code != entry.codes[i]) begin
            fail($sformatf("%s step %0d: code %0d is %h, expected %h", entry.psk8 ? "8PSK" : "QPSK",
                           compared, i, code, entry.codes[i]));
          end
        end
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("tb_srg_llr: FAIL, watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  int seed;
  int qpsk_steps;
  int psk8_steps;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("qpsk_steps=%d", qpsk_steps)) qpsk_steps = 800;
    if (!$value$plusargs("psk8_steps=%d", psk8_steps)) psk8_steps = 2000;
    state = state ^ longint'(unsigned'(seed)) * 64'h2545_f491_4f6c_dd1d;
    if (state == 0) state = 1;
    $display("tb_srg_llr: %0d QPSK states, %0d 8PSK states, seed %0d", States, States8, seed);

    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;

    run_block(1'b0, qpsk_steps);
    $display("tb_srg_llr: QPSK block done, %0d steps compared", compared);
    run_block(1'b1, psk8_steps);
    $display("tb_srg_llr: 8PSK block done, %0d steps compared", compared);
    run_block(1'b0, qpsk_steps / 4);
    run_block(1'b1, psk8_steps / 4);
    $display("tb_srg_llr: mixed blocks done, %0d steps compared", compared);

    // Ties and saturation at both rails must have occurred for every bit
    for (int i = 0; i < 3; i++) begin
      $display("tb_srg_llr: bit %0d: %0d ties, %0d limited at +31, %0d at -31", i, ties[i],
               saturated_high[i], saturated_low[i]);
      if (ties[i] == 0 || saturated_high[i] == 0 || saturated_low[i] == 0) begin
        fail($sformatf("bit %0d saw no tie or no limit at one of the rails", i));
      end
      for (int code = 0; code < 32; code++) begin
        if (code != 16 && code_hits[i][code] == 0) begin
          fail($sformatf("bit %0d never gave code %h", i, code));
        end
      end
    end

    $display("tb_srg_llr: %0d steps, %0d compared", steps, compared);
    if (compared == 0) fail("no step was compared");
    if (errors == 0) $display("tb_srg_llr: PASS");
    else $error("tb_srg_llr: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
