// Pass control testbench, 8PSK schedule

`include "srg_defs.vh"
`include "srg_eq_tags.vh"

module tb_srg_bcjr_ctl;

  localparam int Nmax = `SRG_NMAX;
  localparam int IsiMem = `SRG_ISI_MEM;
  localparam int Streams = `SRG_EQ_STREAMS;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int WordW = `SRG_EQ_TAG_WORD_W;
  localparam int SampleW = `SRG_EQ_SAMPLE_W;
  localparam int PriorW = `SRG_EQ_PRIOR_W;
  localparam int ExtW = `SRG_EQ_EXT_W;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int SlotW = `SRG_SLOT_DATA_W;
  localparam int XcW = `SRG_XC_DATA_W;
  localparam int SlotWords = `SRG_SLOT_WORDS;
  localparam int XcWords = `SRG_XC_WORDS;
  localparam int SlotLat = `SRG_SLOT_RD_LAT;
  localparam int XcLat = `SRG_XC_RD_LAT;
  localparam int CancelSymbols = `SRG_PSK8_CANCEL_TAPS;
  localparam int Context8W = CancelSymbols * ExtW;
  localparam int ContextW = `SRG_EQ_CONTEXT_W;
  localparam int Period = `SRG_PSK8_PERIOD;
  localparam int PadCode = 15;
  localparam int TableLat = 5;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Ports
  logic                            eq_start = 1'b0;
  logic                            eq_first_pass = 1'b1;
  logic                            eq_abort = 1'b0;
  wire                             eq_done;
  wire                             eq_busy;
  logic [    `SRG_EQ_NB_W-1:0]     hdr_nb = '0;
  logic [  `SRG_EQ_ZDIV_W-1:0]     hdr_zdiv = '0;
  wire                             eq_sym_rd_en;
  wire  [`SRG_SLOT_ADDR_W-1:0]     eq_sym_rd_addr;
  wire  [           SlotW-1:0]     eq_sym_rd_data;
  wire                             xe_rd_en;
  wire  [  `SRG_XC_ADDR_W-1:0]     xe_rd_addr;
  wire  [             XcW-1:0]     xe_rd_data;
  wire                             xe_wr_en;
  wire  [  `SRG_XC_ADDR_W-1:0]     xe_wr_addr;
  wire  [             XcW-1:0]     xe_wr_data;
  wire                             table_start;
  wire                             table_done;
  wire                             fwd_clear;
  wire  [Streams*SampleW-1:0]      m_sample;
  wire  [ Streams*PriorW-1:0]      m_prior;
  wire  [   Streams*TagW-1:0]      m_tag;
  wire  [Streams*ContextW-1:0]     m_context;
  wire  [Streams*Context8W-1:0]    m_context8;
  logic [                 1:0]     llr_valid = '0;
  logic [         2*WordW-1:0]     llr_word = '0;
  logic [               2*4-1:0]   llr_offset = '0;
  logic [          2*ExtW-1:0]     llr_ext = '0;

  srg_bcjr_ctl dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psk8          (1'b1),
      .start_psk8    (1'b1),
      .eq_start      (eq_start),
      .eq_first_pass (eq_first_pass),
      .eq_abort      (eq_abort),
      .eq_done       (eq_done),
      .eq_busy       (eq_busy),
      .idle          (),
      .hdr_nb        (hdr_nb),
      .hdr_zdiv      (hdr_zdiv),
      .eq_sym_rd_en  (eq_sym_rd_en),
      .eq_sym_rd_addr(eq_sym_rd_addr),
      .eq_sym_rd_data(eq_sym_rd_data),
      .xe_rd_en      (xe_rd_en),
      .xe_rd_addr    (xe_rd_addr),
      .xe_rd_data    (xe_rd_data),
      .xe_wr_en      (xe_wr_en),
      .xe_wr_addr    (xe_wr_addr),
      .xe_wr_data    (xe_wr_data),
      .table_start   (table_start),
      .table_done    (table_done),
      .fwd_clear     (fwd_clear),
      .m_sample      (m_sample),
      .m_prior       (m_prior),
      .m_tag         (m_tag),
      .m_context     (m_context),
      .m_context8    (m_context8),
      .llr_valid     (llr_valid),
      .llr_word      (llr_word),
      .llr_offset    (llr_offset),
      .llr_ext       (llr_ext)
  );

  // Frame under test
  int n_bits;
  int symbols;
  int windows;
  int windows0;
  int words;
  int slot_words;
  bit first_pass;
  int errors = 0;
  int llr_latency = 9;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("tb_srg_bcjr_ctl: ERROR at cycle %0d, N = %0d: %s", cycle, n_bits, text);
  endtask

  // Known values from the rules
  function automatic int sample_of(input int n);
    return (n * 40503 + 12345) & 32'hffff;
  endfunction

  function automatic int stored_code(input int p);
    return (p * 13 + 7) % 32;
  endfunction

  function automatic int ext_code(input int n, input int i);
    return (n * 7 + i * 3 + 20) % 32;
  endfunction

  function automatic int prior_code(input int p);
    if (p >= n_bits) return PadCode;
    if (first_pass) return 0;
    return stored_code(p);
  endfunction

  // Slot RAM, 16 samples a word
  logic [SlotW-1:0] slot_mem[SlotWords];
  logic [SlotW-1:0] slot_pipe[SlotLat];

  always @(posedge clk) begin
    slot_pipe[0] <= eq_sym_rd_en ? slot_mem[eq_sym_rd_addr] : 'x;
    for (int d = 1; d < SlotLat; d++) slot_pipe[d] <= slot_pipe[d-1];
  end

  assign eq_sym_rd_data = slot_pipe[SlotLat-1];

  // Exchange memory, 32 codes a word
  logic [XcW-1:0] xe_mem[XcWords];
  logic [XcW-1:0] xe_pipe[XcLat];
  int written[XcWords];

  always @(posedge clk) begin
    xe_pipe[0] <= xe_rd_en ? xe_mem[xe_rd_addr] : 'x;
    for (int d = 1; d < XcLat; d++) xe_pipe[d] <= xe_pipe[d-1];
    if (xe_wr_en) xe_mem[xe_wr_addr] <= xe_wr_data;
  end

  assign xe_rd_data = xe_pipe[XcLat-1];

  // Check the reads and writes against the frame
  always @(negedge clk) begin
    if (eq_busy && eq_sym_rd_en && int'(eq_sym_rd_addr) >= slot_words)
      fail($sformatf("slot read of word %0d beyond the frame's %0d", eq_sym_rd_addr, slot_words));
    if (eq_busy && xe_rd_en && int'(xe_rd_addr) >= words)
      fail($sformatf("exchange read of word %0d beyond the frame's %0d", xe_rd_addr, words));
    if (eq_busy && xe_rd_en && first_pass) fail("exchange read on a first pass");
    if (rst_n && !eq_busy && eq_sym_rd_en) fail($sformatf("slot read of word %0d outside a pass", eq_sym_rd_addr));
    if (rst_n && !eq_busy && xe_rd_en) fail($sformatf("exchange read of word %0d outside a pass", xe_rd_addr));
    if (xe_wr_en) begin
      if (int'(xe_wr_addr) >= words) fail($sformatf("write of word %0d beyond the frame", xe_wr_addr));
      else written[xe_wr_addr]++;
    end
  end

  // Table build stand-in
  int table_count = 0;

  always @(posedge clk) begin
    if (eq_abort) table_count <= 0;
    else if (table_start) table_count <= TableLat;
    else if (table_count > 0) table_count <= table_count - 1;
  end

  assign table_done = (table_count == 1);

  // Recursions and LLR stand-in: three codes a step of each window symbol
  int llr_due[2][$];
  int llr_symbol[2][$];

  always @(negedge clk) begin
    for (int e = 0; e < 2; e++) begin
      logic [TagW-1:0] tag;
      tag = m_tag[(2*e+1)*TagW+:TagW];
      llr_valid[e] = 1'b0;
      if (eq_abort) begin
        llr_due[e].delete();
        llr_symbol[e].delete();
      end
      if (llr_due[e].size() > 0 && llr_due[e][0] <= int'(cycle)) begin
        int n;
        n = llr_symbol[e].pop_front();
        void'(llr_due[e].pop_front());
        llr_valid[e] = 1'b1;
        llr_word[e*WordW+:WordW] = WordW'(n >> 4);
        llr_offset[e*4+:4] = 4'(n & 15);
        for (int i = 0; i < 3; i++) llr_ext[e*ExtW+i*CodeW+:CodeW] = CodeW'(ext_code(n, i));
      end
      if (tag[`SRG_EQ_TAG_VALID] && tag[`SRG_EQ_TAG_WINDOW] && tag[`SRG_EQ_TAG_HALF]) begin
        llr_due[e].push_back(int'(cycle) + llr_latency);
        llr_symbol[e].push_back(int'(tag[`SRG_EQ_TAG_WORD_LSB+:WordW]) * 16 + int'(tag[7:4]));
      end
    end
  end

  // Observed steps of each stream: symbol, window, bank, cycle; -1 marks a first step
  int seen_symbol[Streams][$];
  int seen_window[Streams][$];
  int seen_bank[Streams][$];
  longint seen_cycle[Streams][$];
  logic [TagW-1:0] last_tag[Streams];
  logic [SampleW-1:0] last_sample[Streams];
  logic [Context8W-1:0] last_context[Streams];
  logic last_abort = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < Streams; k++) begin
        logic [TagW-1:0] tag;
        logic [TagW-1:0] mask;
        bit valid;
        bit half;
        tag = m_tag[k*TagW+:TagW];
        valid = tag[`SRG_EQ_TAG_VALID];
        half = tag[`SRG_EQ_TAG_HALF];
        mask = '1;
        mask[`SRG_EQ_TAG_HALF] = 1'b0;

        // Two cycles a step, half 0 then 1 with the same fields, unless the pass was aborted
        if (last_tag[k][`SRG_EQ_TAG_VALID] && !last_tag[k][`SRG_EQ_TAG_HALF] && !last_abort) begin
          if (!(valid && half)) fail($sformatf("stream %0d: step without its second cycle", k));
          else if ((tag & mask) != (last_tag[k] & mask) || m_sample[k*SampleW+:SampleW] != last_sample[k]
                   || m_context8[k*Context8W+:Context8W] != last_context[k])
            fail($sformatf("stream %0d: fields change between the two cycles of a step", k));
        end
        if (valid && half && !(last_tag[k][`SRG_EQ_TAG_VALID] && !last_tag[k][`SRG_EQ_TAG_HALF]))
          fail($sformatf("stream %0d: second cycle without a first", k));

        if (k % 2 == 1 && tag[`SRG_EQ_TAG_FIRST] && !half
            && !(last_tag[k][`SRG_EQ_TAG_FIRST] && !last_tag[k][`SRG_EQ_TAG_HALF])) begin
          seen_symbol[k].push_back(-1);
          seen_window[k].push_back(0);
          seen_bank[k].push_back(0);
          seen_cycle[k].push_back(cycle);
        end

        if (valid && !half) begin
          int n;
          int word;
          n = int'(tag[`SRG_EQ_TAG_WORD_LSB+:WordW]) * 16 + int'(tag[7:4]);
          word = int'(tag[`SRG_EQ_TAG_WORD_LSB+:WordW]);
          if (int'(tag[10:8]) != (word & 7)) fail($sformatf("stream %0d: address field of symbol %0d", k, n));
          if (n >= symbols) fail($sformatf("stream %0d: valid step at symbol %0d beyond the frame", k, n));
          if (m_sample[k*SampleW+:SampleW] != SampleW'(sample_of(n)))
            fail($sformatf("stream %0d: sample of symbol %0d", k, n));
          for (int i = 0; i < 3; i++) begin
            int got;
            if (i < 2) got = int'(m_prior[k*PriorW+i*CodeW+:CodeW]);
            else got = int'(tag[`SRG_EQ_TAG_PRIOR2_LSB+:CodeW]);
            if (got != prior_code(3 * n + i))
              fail($sformatf("stream %0d: a-priori code %0d of symbol %0d is %0d, expected %0d", k, i, n,
                             got, prior_code(3 * n + i)));
            if (i < 2 && int'(tag[`SRG_EQ_TAG_PRIOR_LSB+i*CodeW+:CodeW]) != got)
              fail($sformatf("stream %0d: tag and m_prior differ at symbol %0d", k, n));
          end
          for (int j = 0; j < CancelSymbols; j++) begin
            for (int i = 0; i < 3; i++) begin
              int m;
              int expect_code;
              int got;
              m = n - IsiMem - j;
              expect_code = (m < 0) ? 0 : prior_code(3 * m + i);
              got = int'(m_context8[k*Context8W+(3*j+i)*CodeW+:CodeW]);
              if (got != expect_code)
                fail($sformatf("stream %0d: context code %0d of symbol %0d at step %0d is %0d, expected %0d",
                               k, i, m, n, got, expect_code));
            end
          end
          seen_symbol[k].push_back(n);
          seen_window[k].push_back(int'(tag[`SRG_EQ_TAG_WINDOW]));
          seen_bank[k].push_back(int'(tag[`SRG_EQ_TAG_BANK]));
          seen_cycle[k].push_back(cycle);
        end
        last_tag[k] = tag;
        if (k == Streams - 1) last_abort = eq_abort;
        last_sample[k] = m_sample[k*SampleW+:SampleW];
        last_context[k] = m_context8[k*Context8W+:Context8W];
      end
    end
  end

  // Expected steps of each stream and their slot times within the pass
  int want_symbol[Streams][$];
  int want_window[Streams][$];
  int want_bank[Streams][$];
  int want_time[Streams][$];

  task automatic want(input int k, input int n, input int window, input int bank, input int time_);
    want_symbol[k].push_back(n);
    want_window[k].push_back(window);
    want_bank[k].push_back(bank);
    want_time[k].push_back(time_);
  endtask

  function automatic int window_end(input int w);
    return (128 * w + 128 < symbols) ? 128 * w + 128 : symbols;
  endfunction

  task automatic build_schedule();
    int windows1;
    for (int k = 0; k < Streams; k++) begin
      want_symbol[k].delete();
      want_window[k].delete();
      want_bank[k].delete();
      want_time[k].delete();
    end
    windows1 = windows - windows0;
    for (int e = 0; e < 2; e++) begin
      int first_window;
      int count;
      first_window = (e == 1) ? windows0 : 0;
      count = (e == 1) ? windows1 : windows0;

      // Forward: engine 1 warms up over the 16 symbols before its first window
      if (e == 1 && count > 0) begin
        int a;
        a = 128 * first_window;
        for (int n = a - 16; n < a; n++) want(2 * e, n, 0, 0, 2 * (n - a + 16));
      end
      for (int p = 0; p < count; p++) begin
        int w;
        w = first_window + p;
        for (int n = 128 * w; n < window_end(w); n++)
          want(2 * e, n, 1, p % 2, Period * p + 32 + 2 * (n - 128 * w));
      end

      // Backward: warm-up from min(e + 16, S) - 1 down, then the window
      for (int p = 0; p < count; p++) begin
        int w;
        int a;
        int b;
        int f;
        w = first_window + p;
        a = 128 * w;
        b = window_end(w);
        f = (b + 16 < symbols) ? b + 16 : symbols;
        want(2 * e + 1, -1, 0, 0, Period * (p + 1));
        for (int n = f - 1; n >= b; n--) want(2 * e + 1, n, 0, p % 2, Period * (p + 1) + 2 * (b + 15 - n));
        for (int n = b - 1; n >= a; n--)
          want(2 * e + 1, n, 1, p % 2, Period * (p + 1) + 32 + 2 * (a + 127 - n));
      end
    end
  endtask

  task automatic check_schedule();
    for (int k = 0; k < Streams; k++) begin
      longint anchor;
      if (seen_symbol[k].size() != want_symbol[k].size()) begin
        fail($sformatf("stream %0d: %0d steps and first marks, expected %0d", k, seen_symbol[k].size(),
                       want_symbol[k].size()));
        continue;
      end
      if (seen_symbol[k].size() == 0) continue;
      anchor = seen_cycle[k][0] - longint'(want_time[k][0]);
      for (int s = 0; s < seen_symbol[k].size(); s++) begin
        if (seen_symbol[k][s] != want_symbol[k][s] || seen_window[k][s] != want_window[k][s]
            || (want_symbol[k][s] >= 0 && seen_bank[k][s] != want_bank[k][s])) begin
          fail($sformatf("stream %0d step %0d: symbol %0d window %0d bank %0d, expected %0d %0d %0d", k, s,
                         seen_symbol[k][s], seen_window[k][s], seen_bank[k][s], want_symbol[k][s],
                         want_window[k][s], want_bank[k][s]));
          break;
        end
        if (seen_cycle[k][s] - anchor != longint'(want_time[k][s])) begin
          fail($sformatf("stream %0d step %0d (symbol %0d): at pass time %0d, expected %0d", k, s,
                         seen_symbol[k][s], seen_cycle[k][s] - anchor, want_time[k][s]));
          break;
        end
      end
    end
  endtask

  // Fill the memories for a frame
  task automatic fill();
    for (int w = 0; w < SlotWords; w++) begin
      for (int i = 0; i < 16; i++) begin
        int n;
        n = 16 * w + i;
        slot_mem[w][i*SampleW+:SampleW] = (n < symbols) ? SampleW'(sample_of(n)) : SampleW'(16'hdead);
      end
    end
    for (int w = 0; w < XcWords; w++) begin
      for (int i = 0; i < 32; i++) xe_mem[w][i*CodeW+:CodeW] = CodeW'(stored_code(32 * w + i));
      written[w] = 0;
    end
  endtask

  // Split N / 32 words into the header fields NB and ZDIV
  function automatic bit header(input int count);
    for (int z = 1; z < 16; z++) begin
      if (count % z == 0 && count / z < 128) begin
        hdr_zdiv = 4'(z);
        hdr_nb = 7'(count / z);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Run one pass and check it
  task automatic run_pass(input int n_value, input bit first);
    int watchdog;
    n_bits = n_value;
    words = n_value / 32;
    symbols = (n_value + 2) / 3;
    windows = (symbols + 127) / 128;
    windows0 = (windows + 1) / 2;
    slot_words = (symbols + 15) / 16;
    first_pass = first;
    if (!header(words)) begin
      fail("no header for the frame");
      return;
    end
    fill();
    build_schedule();
    for (int k = 0; k < Streams; k++) begin
      seen_symbol[k].delete();
      seen_window[k].delete();
      seen_bank[k].delete();
      seen_cycle[k].delete();
    end
    $display("tb_srg_bcjr_ctl: N = %0d, S = %0d, %0d windows, %0d on engine 0, last slot word %0d samples, %s pass",
             n_bits, symbols, windows, windows0, symbols - 16 * (slot_words - 1), first ? "first" : "later");

    @(negedge clk);
    eq_first_pass = first;
    eq_start = 1'b1;
    @(negedge clk);
    eq_start = 1'b0;
    watchdog = Period * (windows0 + 3) + 1000;
    while (!eq_done && watchdog > 0) begin
      @(negedge clk);
      watchdog--;
    end
    if (!eq_done) fail("pass did not finish within its cycle budget");
    repeat (4) @(negedge clk);
    if (eq_busy) fail("busy after done");

    check_schedule();

    // Every word of the frame written once with its codes
    for (int w = 0; w < words; w++) begin
      if (written[w] != 1) fail($sformatf("word %0d written %0d times", w, written[w]));
      else begin
        for (int i = 0; i < 32; i++) begin
          int p;
          p = 32 * w + i;
          if (int'(xe_mem[w][i*CodeW+:CodeW]) != ext_code(p / 3, p % 3)) begin
            fail($sformatf("word %0d position %0d holds %0d, expected %0d", w, i,
                           xe_mem[w][i*CodeW+:CodeW], ext_code(p / 3, p % 3)));
            break;
          end
        end
      end
    end
    for (int w = words; w < XcWords; w++) if (written[w] != 0) fail($sformatf("word %0d beyond the frame written", w));
  endtask

  // Check the symbol count of every frame size against ceil(N / 3)
  task automatic sweep_symbols();
    int checked;
    checked = 0;
    for (int count = 1; count <= Nmax / 32; count++) begin
      if (!header(count)) continue;
      @(negedge clk);
      eq_start = 1'b1;
      @(negedge clk);
      eq_start = 1'b0;
      repeat (3) @(negedge clk);
      if (int'(dut.u_psk8.symbols_reg) != (32 * count + 2) / 3)
        fail($sformatf("symbol count %0d for N = %0d", dut.u_psk8.symbols_reg, 32 * count));
      eq_abort = 1'b1;
      @(negedge clk);
      eq_abort = 1'b0;
      checked++;
    end
    $display("tb_srg_bcjr_ctl: symbol count checked for %0d frame sizes up to N = %0d", checked, Nmax);
  endtask

  // Abort a pass in its run, before the passes that are checked
  task automatic abort_pass(input int n_value, input int after);
    n_bits = n_value;
    words = n_value / 32;
    symbols = (n_value + 2) / 3;
    slot_words = (symbols + 15) / 16;
    first_pass = 1'b0;
    void'(header(words));
    fill();
    @(negedge clk);
    eq_first_pass = 1'b0;
    eq_start = 1'b1;
    @(negedge clk);
    eq_start = 1'b0;
    repeat (after) @(negedge clk);
    eq_abort = 1'b1;
    @(negedge clk);
    eq_abort = 1'b0;
    @(negedge clk);
    if (eq_busy) fail("busy after an abort");
    $display("tb_srg_bcjr_ctl: N = %0d aborted %0d cycles after its start", n_value, after);
  endtask

  int sizes[$];
  bit [15:0] last_counts;

  initial begin
    for (int k = 0; k < Streams; k++) last_tag[k] = '0;
    if ($value$plusargs("llr_latency=%d", llr_latency)) $display("tb_srg_bcjr_ctl: LLR latency %0d cycles", llr_latency);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    sweep_symbols();
    abort_pass(Nmax, 700);
    abort_pass(416, 400);

    sizes = '{32, 64, 96, 128, 160, 384, 416, 512, 768, 1152, 2048};
    if (Nmax >= 16384) begin
      sizes.push_back(4640);
      sizes.push_back(10240);
      sizes.push_back(16384);
    end
    last_counts = '0;
    foreach (sizes[s]) begin
      run_pass(sizes[s], 1'b1);
      run_pass(sizes[s], 1'b0);
      last_counts[(sizes[s]+2)/3%16] = 1'b1;
    end

    // N a multiple of 32 leaves 0, 6 or 11 samples over in the last slot word
    if (last_counts != 16'h0841) fail($sformatf("last slot word counts covered %h", last_counts));

    if (errors == 0) $display("tb_srg_bcjr_ctl: PASS, %0d frame sizes, two passes each", sizes.size());
    else $error("tb_srg_bcjr_ctl: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
