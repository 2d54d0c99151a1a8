// Recursion unit test

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module tb_srg_acs;

  localparam int States = `SRG_STATES;
  localparam int Branches = `SRG_BRANCHES;
  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int BmMax = `SRG_BM_MAX;
  localparam int Modulus = 1 << SmW;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int AlphaW = `SRG_EQ_ALPHA_W;
  localparam int GammaW = `SRG_EQ_GAMMA_W;
  localparam int AddrW = `SRG_EQ_ADDR_W;
  localparam int WordW = `SRG_EQ_TAG_WORD_W;
  localparam int PriorW = `SRG_EQ_PRIOR_W;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int ExtW = `SRG_EQ_EXT_W;
  localparam int Window = `SRG_WIN;

  // 8PSK trellis of the build
  localparam int Memory8 = `SRG_PSK8_MEM;
  localparam int States8 = `SRG_PSK8_STATES;
  localparam int Branches8 = 8 * States8;

  localparam int Passes = 16;
  localparam int WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  int   seed;
  int   failures;
  int   checks;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_srg_acs: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Units under test
  logic              fwd_clear;
  logic              psk8;
  logic              fwd_valid;
  logic              fwd_half;
  logic              fwd_window;
  logic              fwd_bank;
  logic [ AddrW-1:0] fwd_addr;
  logic [GammaW-1:0] fwd_gamma;
  logic              rd_en;
  logic              rd_bank;
  logic [ AddrW-1:0] rd_addr;
  wire  [AlphaW-1:0] rd_alpha;

  logic [  TagW-1:0] bwd_tag;
  logic [GammaW-1:0] bwd_gamma;
  wire               bwd_rd_en;
  wire               bwd_rd_bank;
  wire  [ AddrW-1:0] bwd_rd_addr;
  wire               m_valid;
  wire               m_half;
  wire               m_window;
  wire  [ WordW-1:0] m_word;
  wire  [       3:0] m_offset;
  wire  [  ExtW-1:0] m_prior;
  wire  [AlphaW-1:0] m_beta;

  srg_acs_fwd u_fwd (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (fwd_clear),
      .psk8    (psk8),
      .s_valid (fwd_valid),
      .s_half  (fwd_half),
      .s_window(fwd_window),
      .s_bank  (fwd_bank),
      .s_addr  (fwd_addr),
      .s_gamma (fwd_gamma),
      .rd_en   (rd_en),
      .rd_bank (rd_bank),
      .rd_addr (rd_addr),
      .rd_alpha(rd_alpha)
  );

  srg_acs_bwd u_bwd (
      .clk     (clk),
      .rst_n   (rst_n),
      .psk8    (psk8),
      .s_tag   (bwd_tag),
      .s_gamma (bwd_gamma),
      .rd_en   (bwd_rd_en),
      .rd_bank (bwd_rd_bank),
      .rd_addr (bwd_rd_addr),
      .m_valid (m_valid),
      .m_half  (m_half),
      .m_window(m_window),
      .m_word  (m_word),
      .m_offset(m_offset),
      .m_prior (m_prior),
      .m_beta  (m_beta)
  );

  // Five-way select for the directed tie test
  logic [  SmW-1:0] tie_partial;
  logic [4*SmW-1:0] tie_candidate;
  wire  [      3:0] tie_order;
  wire  [  SmW-1:0] tie_four;
  wire  [  SmW-1:0] tie_best;

  srg_acs_pick u_tie_pick (
      .candidate(tie_candidate),
      .pick     (tie_order),
      .best     (tie_four)
  );

  srg_acs_fold u_tie_fold (
      .partial  (tie_partial),
      .candidate(tie_candidate),
      .order    (tie_order),
      .best     (tie_best)
  );

  // Reference metrics in true arithmetic, re-referenced to their minimum
  //
  // The unit holds metric + offset modulo 2^SM_W, where offset collects what
  // the re-referencing took away.
  int alpha_ref[States];
  int alpha_offset;
  int beta_ref[States];
  int beta_offset;

  // Branch metrics by branch index, of the step being driven and of the
  // step whose metrics the units take now
  int fwd_drawn[Branches];
  int bwd_drawn[Branches];
  int fwd_branch[Branches];
  int bwd_branch[Branches];

  // Expected alpha RAM words, as 12-bit metrics
  logic [AlphaW-1:0] ram_expected[2][Window];
  logic              ram_written[2][Window];

  function automatic int lowest_of(input int values[States], input int count);
    int low;
    low = values[0];
    for (int s = 1; s < count; s++) if (values[s] < low) low = values[s];
    return low;
  endfunction

  // Turn every symbol of an 8PSK branch or state by half
  function automatic int half_turn(input int index, input int symbols);
    int turned;
    int weight;
    turned = 0;
    weight = 1;
    for (int i = 0; i < symbols; i++) begin
      turned += (((index / weight) % 8 + 4) % 8) * weight;
      weight *= 8;
    end
    return turned;
  endfunction

  // Draw the branch metrics of a step
  //
  // Patterns: uniform, the two extremes, one value for every branch, small
  // values full of ties, and one cheap branch per state with the rest at 511.
  function automatic void draw_branches(output int branch[Branches], input int count);
    int pattern;
    int level;
    pattern = $urandom_range(0, 5);
    level   = $urandom_range(0, BmMax);
    for (int b = 0; b < Branches; b++) begin
      case (pattern)
        0: branch[b] = $urandom_range(0, BmMax);
        1: branch[b] = ($urandom_range(0, 1) == 1) ? BmMax : 0;
        2: branch[b] = level;
        3: branch[b] = $urandom_range(0, 2);
        4: branch[b] = ($urandom_range(0, 7) == 0) ? 0 : BmMax;
        default: branch[b] = BmMax;
      endcase
      if (b >= count) branch[b] = $urandom_range(0, BmMax);
    end
  endfunction

  // Lay the branch metrics out at the positions of a cycle
  //
  // QPSK: position is the branch. 8PSK forward: position s + STATES*j holds
  // the branch into s with oldest symbol j, and its half-turn in cycle 1.
  // 8PSK backward: position 4*s + j holds the branch leaving s with newest
  // symbol j, and its half-turn in cycle 1. Unused positions carry noise.
  function automatic logic [GammaW-1:0] lay_out(input int branch[Branches], input bit eight,
                                                input bit backward, input bit half);
    logic [GammaW-1:0] word;
    for (int p = 0; p < Branches; p++) word[p*BmW+:BmW] = BmW'($urandom_range(0, BmMax));
    if (!eight) begin
      for (int p = 0; p < Branches; p++) word[p*BmW+:BmW] = BmW'(branch[p]);
    end else begin
      for (int s = 0; s < States8; s++) begin
        for (int j = 0; j < 4; j++) begin
          int b;
          int p;
          if (backward) begin
            b = 8 * s + j;
            p = 4 * s + j;
          end else begin
            b = s + States8 * j;
            p = s + States * j;
          end
          if (half) b = half_turn(b, Memory8 + 1);
          word[p*BmW+:BmW] = BmW'(branch[b]);
        end
      end
    end
    return word;
  endfunction

  // One step of the reference recursions
  //
  // QPSK: alpha_n(s) = min over b mod 4^L = s of alpha(b >> 2) + gamma(b),
  // beta_{n-1}(s) = min over b >> 2 = s of gamma(b) + beta(b mod 4^L).
  // 8PSK: the same with 8-ary symbols over all eight candidates.
  task automatic step_forward(input bit eight);
    int next[States];
    int radix;
    int count;
    radix = eight ? 8 : 4;
    count = eight ? States8 : States;
    for (int s = 0; s < count; s++) begin
      next[s] = 1 << 30;
      for (int c = 0; c < radix; c++) begin
        int b;
        int value;
        b     = s + count * c;
        value = alpha_ref[b/radix] + fwd_branch[b];
        if (value < next[s]) next[s] = value;
      end
    end
    for (int s = 0; s < count; s++) alpha_ref[s] = next[s];
    rebase(alpha_ref, alpha_offset, count);
  endtask

  task automatic step_backward(input bit eight);
    int next[States];
    int radix;
    int count;
    radix = eight ? 8 : 4;
    count = eight ? States8 : States;
    for (int s = 0; s < count; s++) begin
      next[s] = 1 << 30;
      for (int u = 0; u < radix; u++) begin
        int b;
        int value;
        b     = radix * s + u;
        value = bwd_branch[b] + beta_ref[b%count];
        if (value < next[s]) next[s] = value;
      end
    end
    for (int s = 0; s < count; s++) beta_ref[s] = next[s];
    rebase(beta_ref, beta_offset, count);
  endtask

  task automatic rebase(inout int metric[States], inout int offset, input int count);
    int low;
    low = lowest_of(metric, count);
    for (int s = 0; s < count; s++) metric[s] -= low;
    offset = (offset + low) % Modulus;
  endtask

  function automatic logic [AlphaW-1:0] pack(input int metric[States], input int offset);
    logic [AlphaW-1:0] word;
    for (int s = 0; s < States; s++) word[s*SmW+:SmW] = SmW'(metric[s] + offset);
    return word;
  endfunction

  // Compare the states of the mode with the reference
  task automatic compare(input string unit, input logic [AlphaW-1:0] actual,
                         input logic [AlphaW-1:0] expected, input int count, input int step);
    for (int s = 0; s < count; s++) begin
      checks++;
      if (actual[s*SmW+:SmW] !== expected[s*SmW+:SmW]) begin
        failures++;
        if (failures <= 20) begin
          $error("tb_srg_acs: %s step %0d state %0d is %0d, expected %0d", unit, step, s,
                 actual[s*SmW+:SmW], expected[s*SmW+:SmW]);
        end
      end
    end
  endtask

  // One pass of both units in one mode
  //
  // Each cycle drives the valid and tag of a cycle and the branch metrics
  // of the cycle before, as the branch metric unit does. Both units take a
  // step in lockstep, so they share the cycle schedule.
  task automatic run_pass(input bit eight, input int steps, input bit bank);
    int               count;
    int               cycles;
    bit               pending_valid;
    bit               pending_half;
    bit               pending_last;
    logic [GammaW-1:0] pending_fwd;
    logic [GammaW-1:0] pending_bwd;
    bit               pending_first;
    logic [PriorW-1:0] pending_prior;
    logic [ CodeW-1:0] pending_prior2;
    int               step;
    int               phase;
    int               idle;
    int               ram_steps;

    count = eight ? States8 : States;

    // Clear both recursions with the mode set
    @(negedge clk);
    psk8      = eight;
    fwd_clear = 1'b1;
    fwd_valid = 1'b0;
    bwd_tag   = '0;
    bwd_tag[`SRG_EQ_TAG_FIRST] = 1'b1;
    @(negedge clk);
    fwd_clear = 1'b0;
    bwd_tag   = '0;
    for (int s = 0; s < States; s++) begin
      alpha_ref[s] = 0;
      beta_ref[s]  = 0;
    end
    alpha_offset = 0;
    beta_offset  = 0;
    for (int a = 0; a < Window; a++) begin
      ram_written[0][a] = 1'b0;
      ram_written[1][a] = 1'b0;
    end
    compare("forward clear", u_fwd.alpha_reg, pack(alpha_ref, alpha_offset), States, 0);
    compare("backward clear", m_beta, pack(beta_ref, beta_offset), States, 0);

    step          = 0;
    phase         = 0;
    idle          = 0;
    pending_valid = 1'b0;
    pending_half  = 1'b0;
    pending_last  = 1'b0;
    pending_first = 1'b0;
    pending_fwd   = '0;
    pending_bwd   = '0;
    pending_prior = '0;
    pending_prior2 = '0;
    ram_steps     = 0;
    cycles        = 0;

    while (step < steps || pending_valid) begin
      bit                valid;
      bit                half;
      bit                last;
      bit                first;
      logic [GammaW-1:0] now_fwd;
      logic [GammaW-1:0] now_bwd;

      // Choose this cycle: an idle gap between steps or a cycle of a step
      valid = 1'b0;
      half  = 1'b0;
      last  = 1'b0;
      first = 1'b0;
      if (step < steps) begin
        if (phase == 0 && idle == 0 && $urandom_range(0, 3) == 0) begin
          idle = $urandom_range(1, 3);
        end
        if (idle > 0) begin
          idle--;
        end else begin
          valid = 1'b1;
          half  = eight && phase == 1;
          last  = !eight || phase == 1;
          if (phase == 0) begin
            draw_branches(fwd_drawn, eight ? Branches8 : Branches);
            draw_branches(bwd_drawn, eight ? Branches8 : Branches);
            first = step > 0 && $urandom_range(0, 15) == 0;
          end
        end
      end
      now_fwd = valid ? lay_out(fwd_drawn, eight, 1'b0, half) : GammaW'(0);
      now_bwd = valid ? lay_out(bwd_drawn, eight, 1'b1, half) : GammaW'(0);

      fwd_valid  = valid;
      fwd_half   = half;
      fwd_window = 1'b1;
      fwd_bank   = bank;
      fwd_addr   = AddrW'(step);
      fwd_gamma  = pending_fwd;
      bwd_gamma  = pending_bwd;
      bwd_tag    = '0;
      bwd_tag[`SRG_EQ_TAG_VALID] = valid;
      bwd_tag[`SRG_EQ_TAG_WINDOW] = valid;
      bwd_tag[`SRG_EQ_TAG_FIRST] = first;
      bwd_tag[`SRG_EQ_TAG_HALF] = half;
      bwd_tag[`SRG_EQ_TAG_PRIOR_LSB+:PriorW] = PriorW'($urandom);
      bwd_tag[`SRG_EQ_TAG_PRIOR2_LSB+:CodeW] = CodeW'($urandom);

      // Check the step fields that the backward unit registered last cycle
      #1;
      if (m_valid !== pending_valid || (pending_valid && m_half !== pending_half)
          || (pending_valid && m_prior !== {pending_prior2, pending_prior})) begin
        failures++;
        $error("tb_srg_acs: backward step fields valid %b half %b, expected %b %b", m_valid,
               m_half, pending_valid, pending_half);
      end
      checks++;
      @(posedge clk);

      // The alpha word of a step is stored in its first cycle
      if (pending_valid && !pending_half) begin
        ram_expected[bank][ram_steps] = pack(alpha_ref, alpha_offset);
        ram_written[bank][ram_steps]  = 1'b1;
        ram_steps++;
      end

      // Reference update at the end of a step, clear from the early tag
      if (pending_valid && pending_last) begin
        step_forward(eight);
        step_backward(eight);
      end
      if (first) begin
        for (int s = 0; s < States; s++) beta_ref[s] = 0;
        beta_offset = 0;
      end

      @(negedge clk);
      compare(eight ? "8PSK forward" : "QPSK forward", u_fwd.alpha_reg,
              pack(alpha_ref, alpha_offset), count, step);
      compare(eight ? "8PSK backward" : "QPSK backward", u_bwd.beta_reg,
              pack(beta_ref, beta_offset), count, step);

      pending_valid  = valid;
      pending_half   = half;
      pending_last   = last;
      pending_first  = first;
      pending_fwd    = now_fwd;
      pending_bwd    = now_bwd;
      pending_prior  = bwd_tag[`SRG_EQ_TAG_PRIOR_LSB+:PriorW];
      pending_prior2 = bwd_tag[`SRG_EQ_TAG_PRIOR2_LSB+:CodeW];
      fwd_branch     = fwd_drawn;
      bwd_branch     = bwd_drawn;
      if (valid) begin
        if (last) begin
          step++;
          phase = 0;
        end else begin
          phase = 1;
        end
      end
      cycles++;
    end

    fwd_valid = 1'b0;
    bwd_tag   = '0;
    if (ram_steps != steps) begin
      failures++;
      $error("tb_srg_acs: %0d alpha words stored for %0d steps", ram_steps, steps);
    end

    // Read the alpha words of the pass back
    for (int a = 0; a < steps; a++) begin
      @(negedge clk);
      rd_en   = 1'b1;
      rd_bank = bank;
      rd_addr = AddrW'(a);
      @(negedge clk);
      rd_en = 1'b0;
      compare(eight ? "8PSK alpha word" : "QPSK alpha word", rd_alpha, ram_expected[bank][a],
              count, a);
    end

    $display("tb_srg_acs: %s pass of %0d steps in %0d cycles, %0d checks so far, %0d failures",
             eight ? "8PSK" : "QPSK", steps, cycles, checks, failures);
  endtask

  // Directed tie order of the five-way select
  //
  // The expected pick is the lowest index among the equal minima, with the
  // partial as index 0, from true values around a wrapping base.
  task automatic tie_case(input int base, input int offsets[5]);
    int          low;
    int          index;
    logic [4:0]  expected;
    low   = offsets[0];
    index = 0;
    for (int i = 1; i < 5; i++) begin
      if (offsets[i] < low) begin
        low   = offsets[i];
        index = i;
      end
    end
    expected    = 5'd1 << index;
    tie_partial = SmW'(base + offsets[0]);
    for (int j = 0; j < 4; j++) tie_candidate[j*SmW+:SmW] = SmW'(base + offsets[j+1]);
    #1;
    checks++;
    if (u_tie_fold.pick !== expected || tie_best !== SmW'(base + low)) begin
      failures++;
      if (failures <= 20) begin
        $error("tb_srg_acs: five-way select of %0d %0d %0d %0d %0d at base %0d picks %b, expected %b",
               offsets[0], offsets[1], offsets[2], offsets[3], offsets[4], base,
               u_tie_fold.pick, expected);
      end
    end
  endtask

  task automatic run_ties();
    int bases[4];
    int offsets[5];
    int directed[8][5];
    bases = '{0, 1000, Modulus - 2, Modulus - 1500};

    // Named tie cases: all equal, partial tied with a candidate, candidate pairs
    directed = '{
        '{0, 0, 0, 0, 0},
        '{5, 5, 7, 5, 9},
        '{9, 3, 3, 8, 3},
        '{9, 8, 4, 4, 4},
        '{9, 8, 7, 6, 6},
        '{1533, 0, 1533, 0, 1533},
        '{0, 1533, 1533, 1533, 1533},
        '{1533, 1533, 1533, 1533, 0}
    };
    foreach (bases[k]) begin
      foreach (directed[c]) tie_case(bases[k], directed[c]);
    end

    // Every pattern of small offsets, dense in ties
    foreach (bases[k]) begin
      for (int code = 0; code < 1024; code++) begin
        for (int i = 0; i < 5; i++) offsets[i] = (code >> (2 * i)) & 3;
        tie_case(bases[k], offsets);
      end
    end

    // Random spreads up to the 8PSK candidate gap
    for (int n = 0; n < 4000; n++) begin
      for (int i = 0; i < 5; i++) offsets[i] = $urandom_range(0, 3 * BmMax);
      tie_case($urandom_range(0, Modulus - 1), offsets);
    end
    $display("tb_srg_acs: five-way select tie order, %0d checks so far, %0d failures", checks,
             failures);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures  = 0;
    checks    = 0;
    cycle     = 0;
    rst_n     = 1'b0;
    psk8      = 1'b0;
    fwd_clear = 1'b0;
    fwd_valid = 1'b0;
    fwd_half  = 1'b0;
    fwd_window = 1'b0;
    fwd_bank  = 1'b0;
    fwd_addr  = '0;
    fwd_gamma = '0;
    rd_en     = 1'b0;
    rd_bank   = 1'b0;
    rd_addr   = '0;
    bwd_tag   = '0;
    bwd_gamma = '0;
    tie_partial = '0;
    tie_candidate = '0;
    $display("tb_srg_acs: %0d QPSK states, %0d 8PSK states, seed %0d", States, States8, seed);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_ties();

    // Both modes, first each in turn and then in random order
    for (int p = 0; p < Passes; p++) begin
      bit eight;
      eight = (p < 2) ? bit'(p) : bit'($urandom_range(0, 1));
      run_pass(eight, $urandom_range(Window - 28, Window), bit'(p % 2));
    end

    // Count the bound checkers' failures too
    failures += srg_chk_pkg::failures;
    if (failures == 0 && checks > 0) begin
      $display("tb_srg_acs: PASS, %0d checks", checks);
    end else begin
      $error("tb_srg_acs: FAIL, %0d of %0d checks failed", failures, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
