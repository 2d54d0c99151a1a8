// Equalizer unit testbench

`include "srg_defs.vh"
`include "srg_eq_tags.vh"



module tb_srg_eq;

  import "DPI-C" function void eq_dpi_seed(input int seed);
  import "DPI-C" function int eq_dpi_random(input int lo, input int hi);
  import "DPI-C" function void eq_dpi_frame(input int isi_mem, input int nmax, input int nsym,
                                            input int sigma, input int samples,
                                            input int with_prior, input int extra);
  import "DPI-C" function int eq_dpi_taps_word(input int high);
  import "DPI-C" function int eq_dpi_extra_word(input int high);
  import "DPI-C" function int eq_dpi_sample(input int n);
  import "DPI-C" function int eq_dpi_prior(input int j);
  import "DPI-C" function int eq_dpi_symbol(input int n);
  import "DPI-C" function void eq_dpi_run(input int with_prior);
  import "DPI-C" function int eq_dpi_ext(input int j);
  import "DPI-C" function int eq_dpi_ext_code(input int j);
  import "DPI-C" function int eq_dpi_random_code();
  import "DPI-C" function void eq_dpi_frame8(input int isi_mem, input int nmax, input int nbits,
                                             input int sigma, input int with_prior,
                                             input int extra);
  import "DPI-C" function void eq_dpi_run8(input int with_prior);

  localparam int IsiMem = `SRG_ISI_MEM;
  localparam int Nmax = `SRG_NMAX;
  localparam int SymbolsMax = Nmax / 2;
  localparam int Words = `SRG_XC_WORDS;
  localparam int SlotW = `SRG_SLOT_DATA_W;
  localparam int XcW = `SRG_XC_DATA_W;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int SlotLat = `SRG_SLOT_RD_LAT;
  localparam int XcLat = `SRG_XC_RD_LAT;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int BmW = `SRG_BM_W;
  localparam int GammaW = `SRG_EQ_GAMMA_W;
  localparam int Streams = `SRG_EQ_STREAMS;
  localparam int ContextW = `SRG_EQ_CONTEXT_W;
  localparam int Pairs = `SRG_EXTRA_TAPS;
  localparam int PairW = `SRG_EQ_PRIOR_W;
  localparam int ExtW = `SRG_EQ_EXT_W;
  localparam int Context8W = `SRG_EQ_CONTEXT8_W;
  localparam int CancelSymbols = `SRG_PSK8_CANCEL_TAPS;

  localparam int SamplesRandom = 0;
  localparam int SamplesRails = 1;
  localparam int SamplesClean = 2;

  localparam int ExtraNone = 0;
  localparam int ExtraRandom = 1;
  localparam int ExtraRails = 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Equalizer ports
  logic                          eq_start = 1'b0;
  logic                          eq_ctx = 1'b0;
  logic                          eq_first_pass = 1'b1;
  logic                          eq_abort = 1'b0;
  logic                          eq_psk8 = 1'b0;
  wire                           eq_done;
  wire                           eq_busy;
  logic [`SRG_DESC_W-1:0]        eq_desc = '0;
  logic [`SRG_HDR_W-1:0]         eq_hdr = '0;
  logic [`SRG_TAPS_W-1:0]        eq_taps = '0;
  logic [`SRG_EXTRA_W-1:0]       eq_extra = '0;
  wire                           eq_sym_rd_en;
  wire  [`SRG_SLOT_ADDR_W-1:0]   eq_sym_rd_addr;
  wire  [SlotW-1:0]              eq_sym_rd_data;
  wire                           xe_rd_en;
  wire  [`SRG_XC_ADDR_W-1:0]     xe_rd_addr;
  wire  [XcW-1:0]                xe_rd_data;
  wire                           xe_wr_en;
  wire  [`SRG_XC_ADDR_W-1:0]     xe_wr_addr;
  wire  [XcW-1:0]                xe_wr_data;

  srg_eq dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .eq_start      (eq_start),
      .eq_ctx        (eq_ctx),
      .eq_first_pass (eq_first_pass),
      .eq_abort      (eq_abort),
      .eq_psk8       (eq_psk8),
      .eq_done       (eq_done),
      .eq_busy       (eq_busy),
      .eq_desc       (eq_desc),
      .eq_hdr        (eq_hdr),
      .eq_taps       (eq_taps),
      .eq_extra      (eq_extra),
      .eq_sym_rd_en  (eq_sym_rd_en),
      .eq_sym_rd_addr(eq_sym_rd_addr),
      .eq_sym_rd_data(eq_sym_rd_data),
      .xe_rd_en      (xe_rd_en),
      .xe_rd_addr    (xe_rd_addr),
      .xe_rd_data    (xe_rd_data),
      .xe_wr_en      (xe_wr_en),
      .xe_wr_addr    (xe_wr_addr),
      .xe_wr_data    (xe_wr_data)
  );

  // Slot RAM of the frame
  logic [SlotW-1:0] slot_mem[Words];
  logic [SlotW-1:0] slot_pipe[SlotLat];

  always @(posedge clk) begin
    slot_pipe[0] <= eq_sym_rd_en ? slot_mem[eq_sym_rd_addr] : 'x;
    for (int i = 1; i < SlotLat; i++) slot_pipe[i] <= slot_pipe[i-1];
  end

  assign eq_sym_rd_data = slot_pipe[SlotLat-1];

  // Exchange context
  logic [XcW-1:0] xe_mem[Words];
  logic [XcW-1:0] xe_pipe[XcLat];
  bit written[Words];
  int write_count;
  int read_after_write;
  int double_write;
  int write_outside;
  int words_now;

  always @(posedge clk) begin
    xe_pipe[0] <= xe_rd_en ? xe_mem[xe_rd_addr] : 'x;
    for (int i = 1; i < XcLat; i++) xe_pipe[i] <= xe_pipe[i-1];
    if (xe_wr_en) begin
      xe_mem[xe_wr_addr] <= xe_wr_data;
      if (written[xe_wr_addr]) double_write++;
      if (int'(xe_wr_addr) >= words_now) write_outside++;
      written[xe_wr_addr] <= 1'b1;
      write_count++;
    end
    if (xe_rd_en && written[xe_rd_addr]) read_after_write++;
  end

  assign xe_rd_data = xe_pipe[XcLat-1];

  // Watch the forward metrics of the transmitted branch
  logic [TagW-1:0] probe_tag[2];
  bit probe_on = 1'b0;
  int probe_checked;
  int probe_saturated;
  int probe_worst;

  always @(posedge clk) begin
    probe_tag[0] <= dut.u_bmu.m_tag[0*TagW+:TagW];
    probe_tag[1] <= dut.u_bmu.m_tag[2*TagW+:TagW];
    if (probe_on) begin
      for (int e = 0; e < 2; e++) begin
        if (probe_tag[e][`SRG_EQ_TAG_VALID]) begin
          int n;
          int branch;
          int gamma;
          n = int'(probe_tag[e][`SRG_EQ_TAG_WORD_LSB+:`SRG_EQ_TAG_WORD_W]) * 16
              + int'(probe_tag[e][`SRG_EQ_TAG_OFFSET]);
          branch = 0;
          for (int k = 0; k <= IsiMem; k++) branch += eq_dpi_symbol(n - k) << (2 * k);
          gamma = int'(dut.u_bmu.m_gamma[(2*e)*GammaW+branch*BmW+:BmW]);
          probe_checked++;
          if (gamma > probe_worst) probe_worst = gamma;
          if (gamma >= `SRG_BM_MAX) probe_saturated++;
        end
      end
    end
  end

  // Check every context pair against the pass-start a-priori words
  logic [XcW-1:0] start_mem[Words];
  bit start_later = 1'b0;
  int context_checked;
  int context_errors;

  always @(posedge clk) begin
    for (int k = 0; k < Streams; k++) begin
      logic [TagW-1:0] tag;
      tag = dut.u_ctl.m_tag[k*TagW+:TagW];
      if (rst_n && tag[`SRG_EQ_TAG_VALID] && !dut.psk8) begin
        int n;
        n = int'(tag[`SRG_EQ_TAG_WORD_LSB+:`SRG_EQ_TAG_WORD_W]) * 16 + int'(tag[`SRG_EQ_TAG_OFFSET]);
        for (int j = 0; j < Pairs; j++) begin
          int m;
          logic [PairW-1:0] expected;
          logic [PairW-1:0] got;
          m = n - IsiMem - 1 - j;
          expected = (start_later && m >= 0) ? start_mem[m/16][PairW*(m%16)+:PairW] : '0;
          got = dut.u_ctl.m_context[k*ContextW+j*PairW+:PairW];
          context_checked++;
          if (got !== expected) begin
            if (context_errors == 0) begin
              $error("stream %0d symbol %0d: context pair %0d (symbol %0d) is %h, pass start %h", k,
                     n, j, m, got, expected);
            end
            context_errors++;
          end
        end
      end
    end
  end

  // Check every 8PSK context code against the pass-start a-priori words
  int context8_checked;
  int context8_errors;

  always @(posedge clk) begin
    for (int k = 0; k < Streams; k++) begin
      logic [TagW-1:0] tag;
      tag = dut.u_ctl.m_tag[k*TagW+:TagW];
      if (rst_n && tag[`SRG_EQ_TAG_VALID] && dut.psk8) begin
        int n;
        n = int'(tag[`SRG_EQ_TAG_WORD_LSB+:`SRG_EQ_TAG_WORD_W]) * 16 + int'(tag[`SRG_EQ_TAG_OFFSET]);
        for (int j = 0; j < CancelSymbols; j++) begin
          for (int i = 0; i < 3; i++) begin
            int m;
            int p;
            logic [CodeW-1:0] expected;
            logic [CodeW-1:0] got;
            m = n - IsiMem - j;
            p = 3 * m + i;
            expected = (start_later && m >= 0) ? start_mem[p/32][CodeW*(p%32)+:CodeW] : '0;
            got = dut.u_ctl.m_context8[k*Context8W+(3*j+i)*CodeW+:CodeW];
            context8_checked++;
            if (got !== expected) begin
              if (context8_errors == 0) begin
                $error("stream %0d symbol %0d: 8PSK context code %0d of symbol %0d is %h, pass start %h",
                       k, n, i, m, got, expected);
              end
              context8_errors++;
            end
          end
        end
      end
    end
  end

  // Count the valid steps whose cancelled sample was limited
  int limited_count;

  wire [Streams-1:0] limited = {
    dut.g_cancel[3].u_cancel.sample_limited,
    dut.g_cancel[2].u_cancel.sample_limited,
    dut.g_cancel[1].u_cancel.sample_limited,
    dut.g_cancel[0].u_cancel.sample_limited
  };

  always @(posedge clk) begin
    if (rst_n) limited_count += $countones(limited);
  end

  // Handshake watch
  int done_count;

  always @(posedge clk) begin
    if (eq_done) done_count++;
  end

  // Cycle of the pass at which eq_start is raised again, -1 for none
  int busy_start_at = -1;

  int errors = 0;
  int passes = 0;
  int cycles_at_10240 = -1;

  // Run one pass and compare every extrinsic LLR with the model
  //
  // The testbench drives and samples the ports at the falling edge, away
  // from the edge the unit and the checkers use.
  int extra_mode = ExtraNone;
  bit start_at_once = 1'b0;

  task automatic run_pass(input string name, input int nsym, input int sigma, input int samples,
                          input bit later, input int abort_after);
    int words;
    int zdiv;
    int nb;
    int cycles;
    int limit;
    int mismatches;
    bit done_seen;
    logic [XcW-1:0] word;

    words = nsym / 16;
    zdiv = 1;
    while (words / zdiv > 127 || words % zdiv != 0) zdiv++;
    nb = words / zdiv;
    eq_dpi_frame(IsiMem, Nmax, nsym, sigma, samples, int'(later), extra_mode);

    for (int w = 0; w < Words; w++) begin
      for (int i = 0; i < 16; i++) begin
        slot_mem[w][16*i+:16] = (w < words) ? 16'(eq_dpi_sample(16 * w + i)) : 16'(eq_dpi_random(0, 65535));
      end
      for (int r = 0; r < 32; r++) begin
        if (later && w < words) xe_mem[w][CodeW*r+:CodeW] = CodeW'(eq_dpi_prior(32 * w + r));
        else xe_mem[w][CodeW*r+:CodeW] = CodeW'(eq_dpi_random_code());
      end
      written[w] = 1'b0;
      start_mem[w] = xe_mem[w];
    end
    start_later = later;
    eq_dpi_run(int'(later));

    words_now = words;
    write_count = 0;
    read_after_write = 0;
    double_write = 0;
    write_outside = 0;
    done_count = 0;
    mismatches = 0;
    context_checked = 0;
    context_errors = 0;
    limited_count = 0;

    if (!start_at_once) repeat (eq_dpi_random(1, 7)) @(negedge clk);
    start_at_once = 1'b0;
    eq_psk8 = 1'b0;
    eq_desc = '0;
    eq_desc[`SRG_DESC_SCALE] = 8'(sigma);
    eq_hdr = '0;
    eq_hdr[`SRG_HDR_NB] = 7'(nb);
    eq_hdr[`SRG_HDR_ZDIV] = 4'(zdiv);
    eq_taps = {32'(eq_dpi_taps_word(1)), 32'(eq_dpi_taps_word(0))};
    eq_extra = {32'(eq_dpi_extra_word(1)), 32'(eq_dpi_extra_word(0))};
    eq_first_pass = !later;
    eq_ctx = 1'(eq_dpi_random(0, 1));
    eq_start = 1'b1;
    @(negedge clk);
    eq_start = 1'b0;

    cycles = 1;
    limit = 20 * nsym + 2000;
    done_seen = 1'b0;
    while (!done_seen && cycles < limit) begin
      if (abort_after >= 0 && cycles == abort_after) begin
        eq_abort = 1'b1;
        @(negedge clk);
        eq_abort = 1'b0;
        cycles++;
        repeat (4) begin
          if (eq_busy) begin
            $error("%s: eq_busy still high after eq_abort", name);
            errors++;
          end
          @(negedge clk);
        end
        repeat (3 * nsym + 500) begin
          if (eq_done) begin
            $error("%s: eq_done after eq_abort", name);
            errors++;
          end
          @(negedge clk);
        end
        $display("tb_srg_eq: %s aborted after %0d cycles, unit idle", name, abort_after);
        return;
      end
      // Raise eq_start again while the pass runs, which the unit must ignore.
      // The checker's rule that eq_start comes only while idle is an
      // environment rule, so it is held off for this one cycle.
      if (cycles == busy_start_at && !eq_done) begin
        if (!eq_busy) begin
          $error("%s: eq_busy low at cycle %0d of the pass", name, cycles);
          errors++;
        end
        $assertoff(0, dut.u_ctl.u_eq_chk.start_idle);
        eq_start = 1'b1;
        @(negedge clk);
        eq_start = 1'b0;
        $asserton(0, dut.u_ctl.u_eq_chk.start_idle);
        cycles++;
        $display("tb_srg_eq: %s eq_start raised at cycle %0d of the pass", name, busy_start_at);
      end
      if (eq_done) done_seen = 1'b1;
      else begin
        @(negedge clk);
        cycles++;
      end
    end
    if (!done_seen) begin
      $error("%s: no eq_done within %0d cycles", name, limit);
      errors++;
      return;
    end
    @(negedge clk);
    if (eq_busy) begin
      $error("%s: eq_busy high after eq_done", name);
      errors++;
    end
    repeat (40) begin
      if (eq_busy && busy_start_at >= 0) begin
        $error("%s: a second pass started after eq_done", name);
        errors++;
        break;
      end
      @(negedge clk);
    end
    repeat (40) @(negedge clk);
    if (done_count != 1) begin
      $error("%s: %0d eq_done pulses", name, done_count);
      errors++;
    end

    if (write_count != words || double_write != 0 || write_outside != 0) begin
      $error("%s: %0d word writes for %0d words, %0d repeated, %0d outside the frame", name,
             write_count, words, double_write, write_outside);
      errors++;
    end
    if (read_after_write != 0) begin
      $error("%s: %0d a-priori reads of words already written in the pass", name,
             read_after_write);
      errors++;
    end

    // Compare every code with the code of the model's LLR
    for (int j = 0; j < 2 * nsym; j++) begin
      int model;
      int got;
      word = xe_mem[j/32];
      model = eq_dpi_ext_code(j);
      got = int'(word[CodeW*(j%32)+:CodeW]);
      if (model != got) begin
        if (mismatches == 0) begin
          $error("%s: first mismatch at symbol %0d bit %0d: model LLR %0d code %h, DUT code %h",
                 name, j / 2, j % 2, eq_dpi_ext(j), model, got);
        end
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $error("%s: %0d of %0d LLRs differ", name, mismatches, 2 * nsym);
      errors++;
    end
    if (context_errors != 0 || context_checked < 2 * Pairs * nsym) begin
      $error("%s: %0d of %0d context pairs differ from the pass start", name, context_errors,
             context_checked);
      errors++;
    end
    passes++;
    if (2 * nsym == 10240 && extra_mode == ExtraNone) cycles_at_10240 = cycles;
    $display("tb_srg_eq: %s N=%0d windows=%0d %s pass, %0d cycles (0.4N = %0d), %0d mismatches",
             name, 2 * nsym, (nsym + 127) / 128, later ? "later" : "first", cycles,
             (4 * nsym) / 5, mismatches);
    $display("tb_srg_eq: %s %0d context pairs checked, %0d limited samples", name,
             context_checked, limited_count);
  endtask

  // Run one 8PSK pass of nbits coded bits and compare every code with the model
  //
  // eq_psk8 is high in the start cycle and random after it, as a changing
  // snapshot would be, and the pass must keep its mode. With then_qpsk set,
  // the task returns at the negedge after its eq_done or eq_abort, so that
  // the next pass starts in that cycle.
  task automatic run_pass8(input string name, input int nbits, input int sigma, input bit later,
                           input int abort_after, input bit then_qpsk);
    int nsym;
    int words;
    int zdiv;
    int nb;
    int cycles;
    int limit;
    int mismatches;
    bit done_seen;

    nsym = (nbits + 2) / 3;
    words = nbits / 32;
    zdiv = 1;
    while (words / zdiv > 127 || words % zdiv != 0) zdiv++;
    nb = words / zdiv;
    eq_dpi_frame8(IsiMem, Nmax, nbits, sigma, int'(later), extra_mode);

    for (int w = 0; w < Words; w++) begin
      for (int i = 0; i < 16; i++) begin
        slot_mem[w][16*i+:16] = (16 * w + i < nsym) ? 16'(eq_dpi_sample(16 * w + i))
                                                    : 16'(eq_dpi_random(0, 65535));
      end
      for (int r = 0; r < 32; r++) begin
        if (later && w < words) xe_mem[w][CodeW*r+:CodeW] = CodeW'(eq_dpi_prior(32 * w + r));
        else xe_mem[w][CodeW*r+:CodeW] = CodeW'(eq_dpi_random_code());
      end
      written[w] = 1'b0;
      start_mem[w] = xe_mem[w];
    end
    start_later = later;
    eq_dpi_run8(int'(later));

    words_now = words;
    write_count = 0;
    read_after_write = 0;
    double_write = 0;
    write_outside = 0;
    done_count = 0;
    mismatches = 0;
    context8_checked = 0;
    context8_errors = 0;
    limited_count = 0;

    if (!start_at_once) repeat (eq_dpi_random(1, 7)) @(negedge clk);
    start_at_once = 1'b0;
    eq_desc = '0;
    eq_desc[`SRG_DESC_SCALE] = 8'(sigma);
    eq_hdr = '0;
    eq_hdr[`SRG_HDR_NB] = 7'(nb);
    eq_hdr[`SRG_HDR_ZDIV] = 4'(zdiv);
    eq_taps = {32'(eq_dpi_taps_word(1)), 32'(eq_dpi_taps_word(0))};
    eq_extra = {32'(eq_dpi_extra_word(1)), 32'(eq_dpi_extra_word(0))};
    eq_first_pass = !later;
    eq_ctx = 1'(eq_dpi_random(0, 1));
    eq_psk8 = 1'b1;
    eq_start = 1'b1;
    @(negedge clk);
    eq_start = 1'b0;

    cycles = 1;
    limit = 20 * nsym + 2000;
    done_seen = 1'b0;
    while (!done_seen && cycles < limit) begin
      eq_psk8 = 1'(eq_dpi_random(0, 1));
      if (!dut.psk8) begin
        $error("%s: mode register low at cycle %0d of an 8PSK pass", name, cycles);
        errors++;
      end
      if (abort_after >= 0 && cycles == abort_after) begin
        eq_abort = 1'b1;
        @(negedge clk);
        eq_abort = 1'b0;
        eq_psk8 = 1'b0;
        if (eq_busy) begin
          $error("%s: eq_busy still high after eq_abort", name);
          errors++;
        end
        $display("tb_srg_eq: %s aborted after %0d cycles, unit idle", name, abort_after);
        if (then_qpsk) begin
          start_at_once = 1'b1;
          return;
        end
        repeat (3 * nsym + 500) begin
          if (eq_done) begin
            $error("%s: eq_done after eq_abort", name);
            errors++;
          end
          @(negedge clk);
        end
        return;
      end
      // Raise a QPSK start while the 8PSK pass runs, which the unit must ignore
      if (cycles == busy_start_at && !eq_done) begin
        $assertoff(0, dut.u_ctl.u_eq_chk.start_idle);
        eq_psk8  = 1'b0;
        eq_start = 1'b1;
        @(negedge clk);
        eq_start = 1'b0;
        $asserton(0, dut.u_ctl.u_eq_chk.start_idle);
        cycles++;
        $display("tb_srg_eq: %s QPSK eq_start raised at cycle %0d of the pass", name, busy_start_at);
        continue;
      end
      if (eq_done) done_seen = 1'b1;
      else begin
        @(negedge clk);
        cycles++;
      end
    end
    if (!done_seen) begin
      $error("%s: no eq_done within %0d cycles", name, limit);
      errors++;
      eq_psk8 = 1'b0;
      return;
    end
    if (abort_after >= 0) begin
      $error("%s: the pass ended before its abort at cycle %0d", name, abort_after);
      errors++;
    end
    @(negedge clk);
    eq_psk8 = 1'b0;
    if (eq_busy) begin
      $error("%s: eq_busy high after eq_done", name);
      errors++;
    end
    if (!then_qpsk) repeat (80) @(negedge clk);
    if (done_count != 1) begin
      $error("%s: %0d eq_done pulses", name, done_count);
      errors++;
    end
    if (write_count != words || double_write != 0 || write_outside != 0) begin
      $error("%s: %0d word writes for %0d words, %0d repeated, %0d outside the frame", name,
             write_count, words, double_write, write_outside);
      errors++;
    end
    if (read_after_write != 0) begin
      $error("%s: %0d a-priori reads of words already written in the pass", name,
             read_after_write);
      errors++;
    end

    // Compare every code with the code of the model's LLR
    for (int j = 0; j < nbits; j++) begin
      int model;
      int got;
      model = eq_dpi_ext_code(j);
      got = int'(xe_mem[j/32][CodeW*(j%32)+:CodeW]);
      if (model != got) begin
        if (mismatches == 0) begin
          $error("%s: first mismatch at symbol %0d bit %0d: model LLR %0d code %h, DUT code %h",
                 name, j / 3, j % 3, eq_dpi_ext(j), model, got);
        end
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $error("%s: %0d of %0d LLRs differ", name, mismatches, nbits);
      errors++;
    end
    if (context8_errors != 0 || context8_checked < 2 * 3 * CancelSymbols * nsym) begin
      $error("%s: %0d of %0d context codes differ from the pass start", name, context8_errors,
             context8_checked);
      errors++;
    end
    passes++;
    $display("tb_srg_eq: %s 8PSK N=%0d S=%0d windows=%0d %s pass, %0d cycles, %0d mismatches",
             name, nbits, nsym, (nsym + 127) / 128, later ? "later" : "first", cycles, mismatches);
    $display("tb_srg_eq: %s %0d context codes checked, %0d limited samples", name,
             context8_checked, limited_count);
    if (then_qpsk) start_at_once = 1'b1;
  endtask

  function automatic bit selected(input string test, input string name);
    return test == "all" || test == name;
  endfunction

  string test;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    eq_dpi_seed(seed);
    $display("tb_srg_eq: ISI memory %0d, test %s, seed %0d", IsiMem, test, seed);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Normal frames
    if (selected(test, "normal")) begin
      if (SymbolsMax >= 5120) run_pass("normal_10240", 5120, 128, SamplesRandom, 0, -1);
      if (SymbolsMax >= 8192) run_pass("largest_16384", 8192, 150, SamplesRandom, 1, -1);
      run_pass("normal_2048", 1024, 200, SamplesRandom, 0, -1);
      run_pass("normal_1536", 768, 60, SamplesRandom, 0, -1);
    end

    // Frames shorter than two windows and one-window frames
    if (selected(test, "short")) begin
      run_pass("short_320", 160, 90, SamplesRandom, 0, -1);
      run_pass("short_384", 192, 90, SamplesRandom, 1, -1);
      run_pass("short_448", 224, 150, SamplesRandom, 0, -1);
      run_pass("one_window_256", 128, 100, SamplesRandom, 0, -1);
      run_pass("one_window_192", 96, 100, SamplesRandom, 1, -1);
      run_pass("one_window_64", 32, 255, SamplesRandom, 0, -1);
      run_pass("one_window_64_later", 32, 40, SamplesRandom, 1, -1);
    end

    // Partial last windows
    if (selected(test, "partial")) begin
      run_pass("partial_32", 128 * 5 + 32, 110, SamplesRandom, 0, -1);
      run_pass("partial_64", 128 * 6 + 64, 70, SamplesRandom, 0, -1);
      run_pass("partial_96", 128 * 3 + 96, 180, SamplesRandom, 0, -1);
    end

    // Later passes with random a-priori LLRs
    if (selected(test, "apriori")) begin
      if (SymbolsMax >= 5120) run_pass("apriori_10240", 5120, 100, SamplesRandom, 1, -1);
      run_pass("apriori_2048", 1024, 120, SamplesRandom, 1, -1);
      run_pass("apriori_576", 288, 30, SamplesRandom, 1, -1);
      run_pass("apriori_1088", 544, 250, SamplesRandom, 1, -1);
    end

    // Inputs at the rails with the largest noise scale
    if (selected(test, "rails")) begin
      run_pass("rails_1024", 512, 255, SamplesRails, 0, -1);
      run_pass("rails_1024_later", 512, 255, SamplesRails, 1, -1);
    end

    // Clean frame at high SNR
    if (selected(test, "clean")) begin
      probe_checked = 0;
      probe_saturated = 0;
      probe_worst = 0;
      probe_on = 1'b1;
      run_pass("clean_2048", 1024, 255, SamplesClean, 0, -1);
      probe_on = 1'b0;
      $display("tb_srg_eq: clean frame, %0d transmitted branches checked, largest metric %0d, %0d at %0d",
               probe_checked, probe_worst, probe_saturated, `SRG_BM_MAX);
      if (probe_checked == 0 || probe_saturated != 0) begin
        $error("clean_2048: %0d of %0d transmitted branch metrics saturated", probe_saturated,
               probe_checked);
        errors++;
      end
    end

    // Abort once at a random cycle, then run a full pass
    if (selected(test, "abort")) begin
      run_pass("abort_1280", 640, 100, SamplesRandom, 1, eq_dpi_random(2, 580));
      run_pass("after_abort_1280", 640, 100, SamplesRandom, 1, -1);
      run_pass("after_abort_first", 224, 70, SamplesRandom, 0, -1);
    end

    // Start again while busy, early in the table and late in the run
    if (selected(test, "busy_start")) begin
      busy_start_at = 3;
      run_pass("busy_start_table", 640, 100, SamplesRandom, 1, -1);
      busy_start_at = eq_dpi_random(100, 450);
      run_pass("busy_start_run", 640, 100, SamplesRandom, 0, -1);
      busy_start_at = -1;
    end

    // Nonzero extra taps over 1 to 40 windows, odd counts and partial last windows
    if (selected(test, "cancel")) begin
      extra_mode = ExtraRandom;
      run_pass("cancel_one_window_256", 128, 120, SamplesRandom, 1, -1);
      run_pass("cancel_one_window_64", 32, 90, SamplesRandom, 1, -1);
      run_pass("cancel_two_windows_512", 256, 140, SamplesRandom, 1, -1);
      run_pass("cancel_two_windows_320", 160, 100, SamplesRandom, 1, -1);
      run_pass("cancel_three_windows_768", 384, 80, SamplesRandom, 1, -1);
      run_pass("cancel_four_windows_1024", 512, 160, SamplesRandom, 1, -1);
      run_pass("cancel_five_windows_1120", 128 * 4 + 48, 110, SamplesRandom, 1, -1);
      run_pass("cancel_six_windows_1536", 768, 70, SamplesRandom, 1, -1);
      run_pass("cancel_seven_windows_1568", 128 * 6 + 16, 200, SamplesRandom, 1, -1);
      run_pass("cancel_eight_windows_2048", 1024, 130, SamplesRandom, 1, -1);
      if (SymbolsMax >= 128 * 8 + 80) begin
        run_pass("cancel_nine_windows_2208", 128 * 8 + 80, 90, SamplesRandom, 1, -1);
      end
      if (SymbolsMax >= 5120) run_pass("cancel_many_10240", 5120, 100, SamplesRandom, 1, -1);
      run_pass("cancel_first_pass_1024", 512, 120, SamplesRandom, 0, -1);
      run_pass("cancel_abort_1280", 640, 100, SamplesRandom, 1, eq_dpi_random(2, 580));
      run_pass("cancel_after_abort_1280", 640, 100, SamplesRandom, 1, -1);
      extra_mode = ExtraRails;
      run_pass("cancel_rails_1024", 512, 255, SamplesRails, 1, -1);
      if (limited_count == 0) begin
        $error("cancel_rails_1024: no cancelled sample reached a limit");
        errors++;
      end
      extra_mode = ExtraNone;
    end

    // 8PSK frames: one and two windows, short last windows, N mod 3 of 0, 1 and 2
    if (selected(test, "psk8")) begin
      run_pass8("psk8_one_window_384", 384, 120, 0, -1, 0);
      run_pass8("psk8_one_window_256", 256, 90, 1, -1, 0);
      run_pass8("psk8_two_windows_768", 768, 150, 1, -1, 0);
      run_pass8("psk8_short_last_416", 416, 100, 0, -1, 0);
      run_pass8("psk8_short_last_416_later", 416, 70, 1, -1, 0);
      run_pass8("psk8_mod1_1312", 1312, 200, 1, -1, 0);
      run_pass8("psk8_mod0_1536", 1536, 60, 0, -1, 0);
      run_pass8("psk8_mod1_1024", 1024, 110, 1, -1, 0);
      run_pass8("psk8_mod2_2048", 2048, 255, 1, -1, 0);
      if (Nmax >= 4640) begin
        run_pass8("psk8_short_last_4640", 4640, 130, 1, -1, 0);
        run_pass8("psk8_short_last_4640_first", 4640, 90, 0, -1, 0);
      end
      if (Nmax >= 16384) run_pass8("psk8_largest_16384", 16384, 100, 1, -1, 0);
    end

    // 8PSK with the extra taps cancelled
    if (selected(test, "psk8_cancel")) begin
      extra_mode = ExtraRandom;
      run_pass8("psk8_cancel_one_window_384", 384, 120, 1, -1, 0);
      run_pass8("psk8_cancel_short_last_416", 416, 100, 1, -1, 0);
      run_pass8("psk8_cancel_mod1_1312", 1312, 140, 1, -1, 0);
      run_pass8("psk8_cancel_mod2_2048", 2048, 90, 1, -1, 0);
      run_pass8("psk8_cancel_first_1536", 1536, 160, 0, -1, 0);
      if (Nmax >= 4640) run_pass8("psk8_cancel_short_last_4640", 4640, 100, 1, -1, 0);
      extra_mode = ExtraNone;
    end

    // Mode changes: QPSK at once after an 8PSK abort and after an 8PSK eq_done
    if (selected(test, "psk8_switch")) begin
      run_pass8("psk8_abort_1024", 1024, 100, 1, eq_dpi_random(2, 850), 1);
      run_pass("qpsk_after_psk8_abort_1280", 640, 100, SamplesRandom, 1, -1);
      run_pass8("psk8_before_qpsk_768", 768, 120, 1, -1, 1);
      run_pass("qpsk_after_psk8_done_1024", 512, 90, SamplesRandom, 0, -1);
      run_pass8("psk8_after_qpsk_416", 416, 100, 1, -1, 0);
      run_pass8("psk8_abort_late_1312", 1312, 100, 1, eq_dpi_random(600, 900), 0);
      run_pass8("psk8_after_abort_1312", 1312, 100, 1, -1, 0);
      busy_start_at = 3;
      run_pass8("psk8_busy_start_table", 768, 100, 1, -1, 0);
      busy_start_at = eq_dpi_random(100, 600);
      run_pass8("psk8_busy_start_run", 1024, 100, 1, -1, 0);
      busy_start_at = -1;
    end

    if (cycles_at_10240 >= 0) begin
      $display("tb_srg_eq: pass cycles at N = 10240: %0d (0.4N = 4096)", cycles_at_10240);
      if (cycles_at_10240 > 4096) begin
        $error("pass at N = 10240 takes %0d cycles, above 0.4N", cycles_at_10240);
        errors++;
      end
    end
    if (passes == 0) begin
      $error("no pass ran for test %s", test);
      errors++;
    end
    if (errors == 0 && srg_chk_pkg::failures == 0)
      $display("tb_srg_eq: PASS, %0d passes compared", passes);
    else
      $error("tb_srg_eq: FAIL, %0d errors, %0d assertion failures", errors,
             srg_chk_pkg::failures);
    $finish;
  end

endmodule
