// Pilot unit testbench

`include "srg_defs.vh"

module tb_pilot;

  `include "srg_dpi.svh"

  import "DPI-C" function void pilot_dpi_seed(input int seed);
  import "DPI-C" function int pilot_dpi_random(
    input int lo,
    input int hi
  );
  import "DPI-C" function int pilot_dpi_perfect(input int seq);
  import "DPI-C" function int pilot_dpi_symbol(
    input int seq,
    input int index
  );
  import "DPI-C" function void pilot_dpi_begin(
    input int isi_mem,
    input int periods_code,
    input int seq
  );
  import "DPI-C" function void pilot_dpi_sample(input int iq);
  import "DPI-C" function int pilot_dpi_estimate();
  import "DPI-C" function int pilot_dpi_tap(input int k);
  import "DPI-C" function int pilot_dpi_limits();

  localparam int IsiMem = `SRG_ISI_MEM;
  localparam int Taps = `SRG_TAPS;
  localparam int EstTaps = `SRG_EST_TAPS;
  localparam int ExtraW = `SRG_EXTRA_W;
  localparam int SlotW = `SRG_SLOT_ID_W;
  localparam int SeqW = `SRG_PILOT_SEQ_W;
  localparam int Prefix = `SRG_PILOT_PREFIX;
  localparam int Period = `SRG_PILOT_PERIOD;
  localparam logic [SeqW-1:0] SeqReset = `SRG_PILOT_SEQ_RESET;
  localparam int None = -100;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Unit ports
  logic                   abort = 1'b0;
  logic                   pilot_valid = 1'b0;
  logic                   pilot_first = 1'b0;
  logic                   pilot_last = 1'b0;
  logic [           15:0] pilot_data = '0;
  logic [       SeqW-1:0] pilot_seq = SeqReset;
  logic [            1:0] pilot_periods = '0;
  logic [            1:0] pilot_mode = 2'd1;
  logic [      SlotW-1:0] pilot_slot = '0;
  logic [           15:0] pilot_tag = '0;
  wire                    est_valid;
  wire  [      SlotW-1:0] est_slot;
  wire  [            1:0] est_mode;
  wire  [    Taps*16-1:0] est_taps;
  wire  [     ExtraW-1:0] est_extra;
  wire                    est_sat;
  wire  [           15:0] est_tag;

  srg_pilot dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .pilot_valid  (pilot_valid),
      .pilot_first  (pilot_first),
      .pilot_last   (pilot_last),
      .pilot_data   (pilot_data),
      .pilot_seq    (pilot_seq),
      .pilot_periods(pilot_periods),
      .pilot_mode   (pilot_mode),
      .pilot_slot   (pilot_slot),
      .pilot_tag    (pilot_tag),
      .est_valid    (est_valid),
      .est_slot     (est_slot),
      .est_mode     (est_mode),
      .est_taps     (est_taps),
      .est_extra    (est_extra),
      .est_sat      (est_sat),
      .est_tag      (est_tag)
  );

  // Frame snapshot that the unit sees during a preamble
  typedef struct {
    logic [SeqW-1:0]  seq;
    logic [1:0]       periods;
    logic [1:0]       mode;
    logic [SlotW-1:0] slot;
    logic [15:0]      tag;
  } snapshot_t;

  // One cycle of stimulus
  typedef struct {
    bit        valid;
    bit        first;
    bit        last;
    logic [15:0] data;
    bit        abort;
    bit        reset;
    bit        hold;
    snapshot_t snap;
  } item_t;

  // Estimate expected in cycle due
  typedef struct {
    longint             due;
    bit                 optional;
    snapshot_t          snap;
    logic [Taps*16-1:0] taps;
    logic [ExtraW-1:0]  extra;
    logic               sat;
    int                 limits;
    bit                 perfect;
    bit                 back_to_back;
    bit                 gaps;
    bit                 after_cut;
    bit                 after_abort;
    bit                 after_reset;
  } publication_t;

  publication_t expected[$];

  string test;
  int seed;
  longint max_cycles;
  longint cycle = 0;
  int errors = 0;
  bit reset_seen = 0;

  // Preamble as the unit has received it
  bit recording = 0;
  logic [15:0] recorded[$];
  snapshot_t recorded_snap;
  bit recorded_gaps = 0;
  bit recorded_back_to_back = 0;
  longint last_cycle = -10;
  bit cut_pending = 0;
  bit abort_pending = 0;
  bit reset_pending = 0;

  // Cover counts
  int published = 0;
  int published_periods[4];
  int published_modes[4];
  int published_slots[4];
  int published_perfect = 0;
  int published_imperfect = 0;
  int published_back_to_back = 0;
  int published_gaps = 0;
  int published_after_cut = 0;
  int published_after_abort = 0;
  int published_after_reset = 0;
  int published_sat = 0;
  int limit_hits[4];
  int dropped = 0;
  int optional_seen = 0;
  int abort_offsets[int];
  int reset_offsets[int];
  int cuts = 0;

  // Count an error and report the first ones
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("[%0d] %s", cycle, message);
    else if (errors == 21) $display("tb_pilot: further errors are counted only");
  endfunction

  function automatic int random(input int lo, input int hi);
    return pilot_dpi_random(lo, hi);
  endfunction

  function automatic logic [31:0] random_word();
    return {16'(random(0, 65535)), 16'(random(0, 65535))};
  endfunction

  function automatic int preamble_length(input logic [1:0] periods);
    return Prefix + (Period << periods);
  endfunction

  function automatic snapshot_t random_snapshot();
    snapshot_t snap;
    snap.seq = random_word();
    snap.periods = 2'(random(0, 3));
    snap.mode = 2'(random(1, 3));
    snap.slot = SlotW'(random(0, `SRG_SLOTS - 1));
    snap.tag = 16'(random(0, 65535));
    return snap;
  endfunction

  // Compare the outputs with the estimate due in this cycle
  function automatic void check_outputs();
    int index;
    index = -1;
    foreach (expected[i]) if (expected[i].due == cycle) index = i;

    if (reset_seen && $isunknown(est_valid)) fail($sformatf("est_valid is %b", est_valid));
    if (est_valid === 1'b1) begin
      if (index < 0) begin
        fail("est_valid with no estimate due");
      end else begin
        publication_t pub;
        pub = expected[index];
        if (est_slot !== pub.snap.slot) fail($sformatf("est_slot %0d, expected %0d", est_slot, pub.snap.slot));
        if (est_mode !== pub.snap.mode) fail($sformatf("est_mode %0d, expected %0d", est_mode, pub.snap.mode));
        if (est_tag !== pub.snap.tag) fail($sformatf("est_tag %04h, expected %04h", est_tag, pub.snap.tag));
        if (est_taps !== pub.taps) fail($sformatf("est_taps %h, model %h", est_taps, pub.taps));
        if (est_extra !== pub.extra) fail($sformatf("est_extra %h, model %h", est_extra, pub.extra));
        if (est_sat !== pub.sat) fail($sformatf("est_sat %b, model %b", est_sat, pub.sat));
        count_publication(pub);
        if (pub.optional) optional_seen++;
      end
    end else if (index >= 0 && !expected[index].optional) begin
      fail($sformatf("no est_valid for the preamble of tag %04h", expected[index].snap.tag));
    end
    for (int i = expected.size() - 1; i >= 0; i--) if (expected[i].due <= cycle) expected.delete(i);
  endfunction

  function automatic void count_publication(input publication_t pub);
    published++;
    published_periods[pub.snap.periods]++;
    published_modes[pub.snap.mode]++;
    published_slots[pub.snap.slot]++;
    if (pub.perfect) published_perfect++;
    else published_imperfect++;
    if (pub.back_to_back) published_back_to_back++;
    if (pub.gaps) published_gaps++;
    if (pub.after_cut) published_after_cut++;
    if (pub.after_abort) published_after_abort++;
    if (pub.after_reset) published_after_reset++;
    if (pub.sat) published_sat++;
    for (int b = 0; b < 4; b++) if (pub.limits[b]) limit_hits[b]++;
  endfunction

  // Expect the estimate of the preamble just completed, from the model
  function automatic void expect_estimate();
    publication_t pub;
    logic [31:0] words[5];
    logic [127:0] all_taps;
    int length;
    int limits;

    length = preamble_length(recorded_snap.periods);
    if (recorded.size() != length) begin
      fail($sformatf("testbench: pilot_last after %0d samples, the preamble holds %0d", recorded.size(), length));
      return;
    end

    srg_dpi_frame_begin();
    srg_dpi_est_ctrl(int'(recorded_snap.mode) | (int'(recorded_snap.periods) << 4), int'(recorded_snap.seq));
    srg_dpi_desc(longint'(recorded_snap.tag));
    pilot_dpi_begin(IsiMem, int'(recorded_snap.periods), int'(recorded_snap.seq));
    foreach (recorded[i]) begin
      srg_dpi_sample(int'(recorded[i]));
      pilot_dpi_sample(int'(recorded[i]));
    end
    if (srg_dpi_estimate() != 1) fail("the model gives no estimate for a complete preamble");
    for (int w = 0; w < 5; w++) words[w] = 32'(srg_dpi_est_word(w));
    all_taps = {words[3], words[2], words[1], words[0]};

    // Check the model against the formula read a second time
    if (pilot_dpi_estimate() != 1) fail("testbench: the formula gives no estimate");
    for (int k = 0; k < EstTaps; k++) begin
      int field;
      field = k < Taps ? k : 4 + k - Taps;
      if (all_taps[16*field+:16] !== 16'(pilot_dpi_tap(k)))
        fail($sformatf("tap %0d: model %04h, formula %04h", k, all_taps[16*field+:16], 16'(pilot_dpi_tap(k))));
    end
    for (int field = Taps; field < 4; field++)
      if (all_taps[16*field+:16] !== 16'h0) fail($sformatf("model EST_TAPS_HI %08h sets tap field %0d", words[1], field));
    limits = pilot_dpi_limits();
    if (words[4][`SRG_EST_INFO_SAT] !== (limits[1:0] != 0))
      fail($sformatf("model SAT %b, formula limits %b", words[4][`SRG_EST_INFO_SAT], limits[3:0]));
    if (words[4][`SRG_EST_INFO_TAG] !== recorded_snap.tag)
      fail($sformatf("model TAG %04h, frame tag %04h", words[4][`SRG_EST_INFO_TAG], recorded_snap.tag));

    pub.due = cycle + 2;
    pub.optional = 0;
    pub.snap = recorded_snap;
    pub.taps = all_taps[Taps*16-1:0];
    pub.extra = {words[3], words[2]};
    pub.sat = words[4][`SRG_EST_INFO_SAT];
    pub.limits = limits;
    pub.perfect = pilot_dpi_perfect(int'(recorded_snap.seq)) != 0;
    pub.back_to_back = recorded_back_to_back;
    pub.gaps = recorded_gaps;
    pub.after_cut = cut_pending;
    pub.after_abort = abort_pending;
    pub.after_reset = reset_pending;
    expected.push_back(pub);
    cut_pending = 0;
    abort_pending = 0;
    reset_pending = 0;
  endfunction

  // Drive one cycle and check the outputs at its closing edge
  //
  // Inputs change at the falling edge. Outside a preamble the snapshot
  // signals are random, and outside a transfer so are the sample and its
  // flags, because the unit must use them only with pilot_valid.
  task automatic tick(input item_t item);
    snapshot_t noise;
    rst_n = !item.reset;
    abort = item.abort;
    pilot_valid = item.valid;
    pilot_first = item.valid ? item.first : 1'(random(0, 1));
    pilot_last = item.valid ? item.last : 1'(random(0, 1));
    pilot_data = item.valid ? item.data : 16'(random(0, 65535));
    noise = random_snapshot();
    noise.mode = 2'(random(0, 3));
    noise.slot = SlotW'(random(0, (1 << SlotW) - 1));
    if (item.hold) noise = item.snap;
    pilot_seq = noise.seq;
    pilot_periods = noise.periods;
    pilot_mode = noise.mode;
    pilot_slot = noise.slot;
    pilot_tag = noise.tag;
    @(posedge clk);

    // An abort drops the estimate due in this cycle or the next, and that of
    // a last pilot in its own cycle
    if (item.abort) begin
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (expected[i].due == cycle || expected[i].due == cycle + 1) begin
          expected.delete(i);
          dropped++;
        end
      end
    end

    // A reset drops the estimates still in the unit, and either outcome is
    // accepted for one due in the reset cycle itself
    if (item.reset) begin
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (expected[i].due == cycle) begin
          expected[i].optional = 1;
        end else if (expected[i].due > cycle) begin
          expected.delete(i);
          dropped++;
        end
      end
    end

    check_outputs();

    // Follow the preamble and expect its estimate
    if (item.reset) begin
      if (recording) reset_pending = 1;
      recording = 0;
      reset_seen = 1;
    end else begin
      if (item.abort && recording) begin
        if (item.valid && item.last) dropped++;
        abort_pending = 1;
        recording = 0;
      end
      if (item.valid && item.first) begin
        if (recording) cut_pending = 1;
        recording = 1;
        recorded.delete();
        recorded_snap = item.snap;
        recorded_gaps = 0;
        recorded_back_to_back = last_cycle == cycle - 1;
      end
      if (recording && !item.valid) recorded_gaps = 1;
      if (recording && item.valid) recorded.push_back(item.data);
      if (recording && item.valid && item.last) begin
        expect_estimate();
        recording = 0;
        last_cycle = cycle;
      end
    end

    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) begin
      $display("tb_pilot: FAIL, watchdog at %0d cycles", max_cycles);
      $fatal(1, "watchdog: %0d cycles", max_cycles);
    end
  endtask

  function automatic item_t idle_item();
    item_t item;
    item.valid = 0;
    item.first = 0;
    item.last = 0;
    item.data = '0;
    item.abort = 0;
    item.reset = 0;
    item.hold = 0;
    return item;
  endfunction

  task automatic play(input item_t items[$]);
    foreach (items[i]) tick(items[i]);
  endtask

  task automatic idle(input int count);
    repeat (count) tick(idle_item());
  endtask

  // Sample sources
  function automatic logic [15:0] pack(input int yi, input int yq);
    yi = yi < -128 ? -128 : (yi > 127 ? 127 : yi);
    yq = yq < -128 ? -128 : (yq > 127 ? 127 : yq);
    return {8'(yq), 8'(yi)};
  endfunction

  function automatic int rail_value();
    case (random(0, 4))
      0, 1: return -128;
      2, 3: return 127;
      default: return random(-128, 127);
    endcase
  endfunction

  // Samples of a channel of taps 0 to L+4 driven by the pilot symbols
  //
  // The taps may lie outside the 8-bit range, so that the estimate reaches
  // and passes its limits. The symbols before the preamble are the pilot's
  // own, which only samples 0 to 6 see.
  function automatic void channel_samples(ref logic [15:0] samples[$], input snapshot_t snap, input int tap_max,
                                          input int lead, input int noise);
    int hi[8];
    int hq[8];
    foreach (hi[k]) begin
      hi[k] = k < EstTaps ? random(-tap_max, tap_max) : 0;
      hq[k] = k < EstTaps ? random(-tap_max, tap_max) : 0;
    end
    case (lead)
      1: hi[0] = 127;
      2: hi[0] = -128;
      3: hq[0] = 127;
      4: hq[0] = -128;
      5: hi[random(0, EstTaps - 1)] = random(0, 1) != 0 ? 240 : -240;
      6: hq[random(0, EstTaps - 1)] = random(0, 1) != 0 ? 240 : -240;
      default: ;
    endcase
    samples.delete();
    for (int i = 0; i < preamble_length(snap.periods); i++) begin
      int sum_i;
      int sum_q;
      sum_i = 0;
      sum_q = 0;
      for (int k = 0; k < EstTaps; k++) begin
        int u;
        int xi;
        int xq;
        u = pilot_dpi_symbol(int'(snap.seq), i - k);
        xi = u[0] ? -1 : 1;
        xq = u[1] ? -1 : 1;
        sum_i += hi[k] * xi - hq[k] * xq;
        sum_q += hi[k] * xq + hq[k] * xi;
      end
      samples.push_back(pack((sum_i >>> 1) + random(-noise, noise), (sum_q >>> 1) + random(-noise, noise)));
    end
  endfunction

  // Sample styles: random words, rails, weak channel, strong channel
  function automatic void make_samples(ref logic [15:0] samples[$], input snapshot_t snap, input int style);
    samples.delete();
    case (style)
      0: repeat (preamble_length(snap.periods)) samples.push_back(16'(random(0, 65535)));
      1: repeat (preamble_length(snap.periods)) samples.push_back(pack(rail_value(), rail_value()));
      2: channel_samples(samples, snap, 40, 0, random(0, 6));
      default: channel_samples(samples, snap, random(20, 127), random(0, 6), random(0, 2));
    endcase
  endfunction

  // Items of one preamble, the first sent samples of it, idle cycles put
  // between samples at gap_pct percent
  function automatic void add_preamble(ref item_t items[$], input snapshot_t snap, input logic [15:0] samples[$],
                                       input int sent, input int gap_pct);
    for (int i = 0; i < sent; i++) begin
      item_t item;
      if (i > 0 && random(0, 99) < gap_pct) begin
        repeat (random(1, 3)) begin
          item = idle_item();
          item.hold = 1;
          item.snap = snap;
          items.push_back(item);
        end
      end
      item = idle_item();
      item.valid = 1;
      item.first = i == 0;
      item.last = i == samples.size() - 1;
      item.data = samples[i];
      item.hold = 1;
      item.snap = snap;
      items.push_back(item);
    end
  endfunction

  task automatic preamble(input snapshot_t snap, input int style, input int gap_pct = 0);
    item_t items[$];
    logic [15:0] samples[$];
    make_samples(samples, snap, style);
    add_preamble(items, snap, samples, samples.size(), gap_pct);
    play(items);
  endtask

  // A preamble with an abort or reset in cycle t + offset, where t is the
  // cycle of its last sample
  //
  // An offset below zero cuts the preamble there: the sample of that cycle
  // is still transferred with the abort, and no sample follows, as when the
  // frame is aborted. A reset cycle transfers nothing.
  task automatic preamble_with(input snapshot_t snap, input int style, input int offset, input bit use_reset,
                               input int reset_cycles = 1);
    item_t items[$];
    logic [15:0] samples[$];
    int last;
    int at;
    make_samples(samples, snap, style);
    add_preamble(items, snap, samples, samples.size(), 0);
    last = items.size() - 1;
    at = last + offset;
    while (items.size() < at + 1 + reset_cycles) items.push_back(idle_item());
    if (use_reset) begin
      for (int i = at; i < at + reset_cycles; i++) begin
        items[i].reset = 1;
        items[i].valid = 0;
      end
      if (offset < 0) items = items[0:at+reset_cycles-1];
      reset_offsets[offset]++;
    end else begin
      items[at].abort = 1;
      if (offset < 0) items = items[0:at];
      abort_offsets[offset]++;
    end
    play(items);
  endtask

  // Sequences: the reset value, its shifts and quarter turns, and random ones
  function automatic logic [SeqW-1:0] turned_seq(input logic [SeqW-1:0] seq, input int shift, input int turns);
    logic [SeqW-1:0] result;
    for (int m = 0; m < Period; m++) begin
      int u;
      int xi;
      int xq;
      u = int'(seq[2*((m+shift)%Period)+:2]);
      xi = u[0] ? -1 : 1;
      xq = u[1] ? -1 : 1;
      repeat (turns) begin
        int t;
        t = xi;
        xi = -xq;
        xq = t;
      end
      result[2*m+:2] = {xq < 0, xi < 0};
    end
    return result;
  endfunction

  function automatic logic [SeqW-1:0] pick_seq(input int kind);
    case (kind)
      0: return SeqReset;
      1: return turned_seq(SeqReset, random(0, Period - 1), random(0, 3));
      2: return '0;
      3: return {Period{2'(random(0, 3))}};
      default: return random_word();
    endcase
  endfunction

  // Tests
  task automatic test_periods();
    snapshot_t snap;
    for (int p = 0; p < 4; p++) begin
      for (int mode = 1; mode <= 3; mode++) begin
        snap = random_snapshot();
        snap.seq = SeqReset;
        snap.periods = 2'(p);
        snap.mode = 2'(mode);
        preamble(snap, 2);
        idle(random(1, 4));
        snap = random_snapshot();
        snap.periods = 2'(p);
        snap.mode = 2'(mode);
        preamble(snap, 0);
        idle(random(3, 6));
      end
    end
    $display("tb_pilot: periods, %0d estimates so far", published);
  endtask

  // Preambles back to back, pilot_first in the cycle after pilot_last
  task automatic test_back_to_back();
    item_t items[$];
    logic [15:0] samples[$];
    snapshot_t snap;
    for (int run = 0; run < 12; run++) begin
      items.delete();
      for (int i = 0; i < 5; i++) begin
        snap = random_snapshot();
        snap.seq = pick_seq(random(0, 4));
        if (run < 4) snap.periods = 2'(run);
        make_samples(samples, snap, random(0, 3));
        add_preamble(items, snap, samples, samples.size(), run >= 8 ? 20 : 0);
      end
      play(items);
      idle(random(0, 3));
    end
    $display("tb_pilot: back to back, %0d estimates so far", published);
  endtask

  task automatic test_gaps();
    item_t items[$];
    logic [15:0] samples[$];
    snapshot_t snap;
    for (int i = 0; i < 24; i++) begin
      snap = random_snapshot();
      snap.seq = pick_seq(random(0, 4));
      make_samples(samples, snap, random(0, 3));
      items.delete();
      add_preamble(items, snap, samples, samples.size(), i % 3 == 0 ? 80 : 30);

      // Put a gap right after the first sample and right before the last
      if (i % 4 == 1) begin
        item_t gap;
        gap = idle_item();
        gap.hold = 1;
        gap.snap = snap;
        items.insert(1, gap);
        items.insert(items.size() - 1, gap);
      end
      play(items);
      idle(random(0, 5));
    end
    $display("tb_pilot: gaps, %0d estimates so far", published);
  endtask

  // Preambles cut short, then a full one at once or after idle cycles
  task automatic test_short();
    item_t items[$];
    logic [15:0] samples[$];
    snapshot_t snap;
    for (int p = 0; p < 4; p++) begin
      int length;
      int cut[6];
      length = preamble_length(2'(p));
      cut = '{1, Prefix - 1, Prefix, Prefix + 1, length / 2, length - 1};
      foreach (cut[c]) begin
        items.delete();
        snap = random_snapshot();
        snap.periods = 2'(p);
        make_samples(samples, snap, random(0, 3));
        add_preamble(items, snap, samples, cut[c], c == 4 ? 30 : 0);
        if (c % 2 == 1) repeat (random(1, 4)) items.push_back(idle_item());
        snap = random_snapshot();
        snap.seq = pick_seq(random(0, 4));
        make_samples(samples, snap, random(0, 3));
        add_preamble(items, snap, samples, samples.size(), 0);
        play(items);
        cuts++;
        idle(random(0, 3));
      end
    end
    $display("tb_pilot: cut short, %0d estimates so far", published);
  endtask

  // Abort in every cycle from three before the last pilot to four after it
  task automatic test_abort();
    snapshot_t snap;
    for (int offset = -3; offset <= 4; offset++) begin
      for (int p = 0; p < 4; p++) begin
        snap = random_snapshot();
        snap.periods = 2'(p);
        preamble_with(snap, random(0, 3), offset, 0);
        idle(random(0, 2));
        snap = random_snapshot();
        preamble(snap, random(0, 3));
        idle(random(0, 3));
      end
    end

    // Abort in the middle of a preamble, in a gap, and with the unit idle
    for (int i = 0; i < 8; i++) begin
      item_t items[$];
      logic [15:0] samples[$];
      int at;
      snap = random_snapshot();
      make_samples(samples, snap, random(0, 3));
      add_preamble(items, snap, samples, samples.size(), 30);
      at = random(1, items.size() - 4);
      items[at].abort = 1;
      items = items[0:at];
      play(items);
      if (i % 2 == 0) begin
        item_t lone;
        idle(random(0, 3));
        lone = idle_item();
        lone.abort = 1;
        tick(lone);
      end
      snap = random_snapshot();
      preamble(snap, random(0, 3));
      idle(random(0, 3));
    end
    $display("tb_pilot: abort, %0d estimates so far, %0d dropped", published, dropped);
  endtask

  // Reset in mid-preamble and in each cycle up to the estimate, then a
  // preamble in the first cycle after reset
  task automatic test_reset();
    snapshot_t snap;
    int offsets[6];
    offsets = '{-17, -1, 0, 1, 2, 3};
    foreach (offsets[o]) begin
      for (int cycles = 1; cycles <= 3; cycles += 2) begin
        snap = random_snapshot();
        if (offsets[o] == -17) snap.periods = 2'(random(1, 3));
        preamble_with(snap, random(0, 3), offsets[o], 1, cycles);
        snap = random_snapshot();
        preamble(snap, random(0, 3));
        idle(random(0, 3));
      end
    end
    $display("tb_pilot: reset, %0d estimates so far, %0d dropped", published, dropped);
  endtask

  task automatic test_sequences();
    snapshot_t snap;
    for (int i = 0; i < 40; i++) begin
      snap = random_snapshot();
      snap.seq = pick_seq(i % 5);
      preamble(snap, i % 2 == 0 ? 2 : 3);
      idle(random(0, 2));
    end
    $display("tb_pilot: sequences, %0d estimates so far", published);
  endtask

  // Rails: every sample at a corner, and channels that pass the limits
  task automatic test_rails();
    snapshot_t snap;
    for (int i = 0; i < 48; i++) begin
      snap = random_snapshot();
      snap.seq = pick_seq(random(0, 4));
      if (i < 24) begin
        preamble(snap, 1);
      end else begin
        item_t items[$];
        logic [15:0] samples[$];
        channel_samples(samples, snap, random(0, 3) == 0 ? 127 : 8, 1 + (i % 6), 0);
        add_preamble(items, snap, samples, samples.size(), 0);
        play(items);
      end
      idle(random(0, 2));
    end
    $display("tb_pilot: rails, %0d estimates so far, %0d saturated", published, published_sat);
  endtask

  // Random traffic with every event
  task automatic test_random(input int count);
    snapshot_t snap;
    for (int i = 0; i < count; i++) begin
      int choice;
      snap = random_snapshot();
      snap.seq = pick_seq(random(0, 5));
      choice = random(0, 99);
      if (choice < 70) begin
        item_t items[$];
        logic [15:0] samples[$];
        make_samples(samples, snap, random(0, 3));
        add_preamble(items, snap, samples, samples.size(), random(0, 2) == 0 ? random(5, 60) : 0);
        play(items);
      end else if (choice < 82) begin
        item_t items[$];
        logic [15:0] samples[$];
        make_samples(samples, snap, random(0, 3));
        add_preamble(items, snap, samples, random(1, samples.size() - 1), random(0, 30));
        play(items);
        cuts++;
      end else if (choice < 94) begin
        preamble_with(snap, random(0, 3), random(-4, 4), 0);
      end else begin
        preamble_with(snap, random(0, 3), random(-4, 3), 1, random(1, 3));
      end
      if (random(0, 1) != 0) idle(random(0, 6));
    end
    $display("tb_pilot: random, %0d estimates so far, %0d dropped", published, dropped);
  endtask

  function automatic bit selected(input string name);
    return test == "all" || test == name;
  endfunction

  // Check that the directed cases were reached
  function automatic void check_reached();
    string limit_names[4];
    limit_names = '{"limited at -128", "limited at 127", "exactly -128", "exactly 127"};
    for (int p = 0; p < 4; p++) begin
      $display("tb_pilot: M = %0d, %0d estimates", 1 << p, published_periods[p]);
      if (published_periods[p] == 0) fail($sformatf("no estimate with M = %0d", 1 << p));
    end
    for (int mode = 1; mode <= 3; mode++) if (published_modes[mode] == 0) fail($sformatf("no estimate in mode %0d", mode));
    for (int slot = 0; slot < `SRG_SLOTS; slot++)
      if (published_slots[slot] == 0) fail($sformatf("no estimate for slot %0d", slot));
    for (int b = 0; b < 4; b++) begin
      $display("tb_pilot: %0d estimates with a component %s", limit_hits[b], limit_names[b]);
      if (limit_hits[b] == 0) fail($sformatf("no estimate with a component %s", limit_names[b]));
    end
    for (int offset = -3; offset <= 4; offset++)
      if (!abort_offsets.exists(offset)) fail($sformatf("no abort at offset %0d from the last pilot", offset));
    for (int offset = -1; offset <= 3; offset++)
      if (!reset_offsets.exists(offset)) fail($sformatf("no reset at offset %0d from the last pilot", offset));
    $display("tb_pilot: %0d perfect and %0d other sequences, %0d back to back, %0d with gaps",
             published_perfect, published_imperfect, published_back_to_back, published_gaps);
    $display("tb_pilot: %0d after a cut, %0d after an abort, %0d after a reset, %0d dropped",
             published_after_cut, published_after_abort, published_after_reset, dropped);
    if (published_perfect == 0 || published_imperfect == 0) fail("sequences not both perfect and not");
    if (published_back_to_back == 0) fail("no estimate of a preamble back to back with the one before");
    if (published_gaps == 0) fail("no estimate of a preamble with gaps");
    if (published_after_cut == 0) fail("no estimate after a preamble cut short");
    if (published_after_abort == 0) fail("no estimate after an aborted preamble");
    if (published_after_reset == 0) fail("no estimate after a reset in mid-preamble");
  endfunction

  initial begin
    int random_count;

    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("random_count=%d", random_count)) random_count = 1500;
    pilot_dpi_seed(seed);
    srg_dpi_build(IsiMem, `SRG_NMAX);
    $display("tb_pilot: ISI memory %0d, %0d taps estimated, test %s, seed %0d", IsiMem, EstTaps, test, seed);

    // Start in reset with random inputs
    @(negedge clk);
    repeat (4) begin
      item_t item;
      item = idle_item();
      item.reset = 1;
      tick(item);
    end
    idle(2);

    if (selected("periods")) test_periods();
    if (selected("back_to_back")) test_back_to_back();
    if (selected("gaps")) test_gaps();
    if (selected("short")) test_short();
    if (selected("abort")) test_abort();
    if (selected("reset")) test_reset();
    if (selected("sequences")) test_sequences();
    if (selected("rails")) test_rails();
    if (selected("random")) test_random(random_count);
    idle(4);

    if (test == "all") check_reached();
    $display("tb_pilot: %0d estimates checked, %0d dropped, %0d either way, %0d cycles", published, dropped,
             optional_seen, cycle);
    if (published == 0) fail($sformatf("no estimate checked for test %s", test));
    if (expected.size() != 0) fail($sformatf("%0d estimates still due at the end", expected.size()));
    if (errors == 0) $display("tb_pilot: PASS");
    else $error("tb_pilot: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
