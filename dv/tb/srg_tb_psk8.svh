// Srirangam-FTN 8PSK tests

  // Name the 8PSK tap sets of the build
  string psk8_taps_name = {"ftn080_psk8", ISI_SUFFIX};
  string psk8_xtaps_name = {"xtaps_psk8", ISI_SUFFIX};

  // Taps near 127 sqrt(2) in magnitude with I and Q both at an end of the range
  //
  // Set A holds 127+127j, -127-127j, 127-127j and -128+127j, with extra taps
  // 127+127j, -128-128j, -127+127j and 127-128j. Set B holds -128-128j,
  // 127+127j, -127-127j and -128-128j and no extra taps, so tap L alone is
  // cancelled, -127-127j on the reduced build and -128-128j at full size.
  localparam bit [31:0] PSK8_EDGE_A_LO = 32'h8181_7F7F;
  localparam bit [31:0] PSK8_EDGE_A_HI = 32'h7F80_817F;
  localparam bit [31:0] PSK8_EDGE_A_EXTRA_LO = 32'h8080_7F7F;
  localparam bit [31:0] PSK8_EDGE_A_EXTRA_HI = 32'h807F_7F81;
  localparam bit [31:0] PSK8_EDGE_B_LO = 32'h7F7F_8080;
  localparam bit [31:0] PSK8_EDGE_B_HI = 32'h8080_8181;

  int psk8_frames = 0;
  int psk8_passes = 0;

  // Frame layout of an 8PSK code, from the window rules in symbols
  typedef struct {
    int symbols;
    int windows;
    int engine0;
    int engine1;
    int last;
    int tail;
    int pads;
  } psk8_shape_t;

  function automatic psk8_shape_t psk8_shape(srg_code code);
    psk8_shape_t shape;
    shape.symbols = (code.n() + 2) / 3;
    shape.windows = (shape.symbols + 127) / 128;
    shape.engine0 = (shape.windows + 1) / 2;
    shape.engine1 = shape.windows - shape.engine0;
    shape.last = shape.symbols - 128 * (shape.windows - 1);
    shape.tail = shape.symbols % 16 == 0 ? 16 : shape.symbols % 16;
    shape.pads = (3 - code.n() % 3) % 3;
    return shape;
  endfunction

  // Write MODULATION, ESTIMATE and PERIODS of a profile, which is valid afterwards
  task automatic set_psk8(int q, bit psk8, int mode = 0, int periods = 1);
    bit [31:0] value;
    value = est_value(mode, periods);
    value[`SRG_ISI_EST_MOD] = psk8;
    if (isi_valid[q]) invalidate_isi(q);
    write_est(q, value);
    validate_isi(q);
  endtask

  // Load taps from a case file into an 8PSK profile
  task automatic load_psk8(int q, string name, int mode = 0, int periods = 1);
    bit [31:0] value;
    value = est_value(mode, periods);
    value[`SRG_ISI_EST_MOD] = 1'b1;
    if (isi_valid[q]) invalidate_isi(q);
    write_est(q, value);
    load_isi(q, name);
  endtask

  // Load given taps and extra taps into an 8PSK profile
  task automatic load_psk8_taps(int q, string name, bit [31:0] lo, bit [31:0] hi, bit [31:0] extra_lo,
                                bit [31:0] extra_hi);
    srg_isi isi;
    set_psk8(q, 1);
    invalidate_isi(q);
    apb_write(taps_addr(q, 0), lo);
    apb_write(taps_addr(q, 1), hi);
    write_extra(q, extra_lo, extra_hi);
    isi = isi_prof[q].copy();
    isi.name = name;
    isi.lo = lo;
    isi.hi = hi;
    isi_prof[q] = isi;
    validate_isi(q);
    $display("[%0d] ISI profile %0d (%s) valid, 8PSK, taps %08h %08h, extra taps %08h %08h", cycle, q, name, hi, lo,
             extra_hi, extra_lo);
  endtask

  // Send an 8PSK frame of P + ceil(N/3) samples and check its outer passes in the model
  task automatic send_psk8(srg_frame frame, int min_passes = 1);
    int expected;
    if (!frame.isi.psk8()) sb.fail($sformatf("%s: its ISI profile does not select 8PSK", frame.name));
    expected = frame.isi.pilot_len() + (frame.code.n() + 2) / 3;
    if (frame.sample.size() != expected)
      sb.fail($sformatf("%s: %0d samples, an 8PSK frame of N = %0d needs %0d", frame.name, frame.sample.size(),
                        frame.code.n(), expected));
    send_frame(frame);
    if (frame.exp_result != 0) begin
      sb.fail($sformatf("%s: the rules give result %0d to a frame that must decode", frame.name, frame.exp_result));
      return;
    end
    if (int'(frame.exp_stat[`SRG_STAT_OUTER]) < min_passes)
      sb.fail($sformatf("%s: the model stops after %0d outer passes, the test needs %0d", frame.name,
                        frame.exp_stat[`SRG_STAT_OUTER], min_passes));
    psk8_frames++;
    if (frame.pilot_len > 0) pilot_frames++;
    psk8_passes += int'(frame.exp_stat[`SRG_STAT_OUTER]);
  endtask

  // Send a frame of random samples, which the model decodes like any other
  function automatic srg_frame psk8_noise_frame(string name, int code_id, int isi_id, int outer, int inner,
                                                 int rails_pct);
    srg_frame frame;
    frame = new_frame(name, code_id, isi_id, 255, outer, inner);
    repeat (frame.isi.samples(frame.code)) begin
      bit [15:0] sample;
      sample = 16'($urandom());
      for (int c = 0; c < 2; c++)
        if ($urandom_range(99) < rails_pct) sample[8*c+:8] = $urandom_range(1) != 0 ? 8'h7F : 8'h80;
      frame.sample.push_back(sample);
    end
    return frame;
  endfunction

  task automatic report_psk8();
    $display("psk8: %0d 8PSK frames decoded, %0d outer passes in the model", psk8_frames, psk8_passes);
    if (psk8_frames == 0) sb.fail("no 8PSK frame was sent");
  endtask

  // Frame shapes
  //
  // N is a multiple of 32, so N mod 48 is 0, 16 or 32 and S = ceil(N/3)
  // mod 16 is 0, 6 or 11. The last slot word of a frame therefore holds 16,
  // 6 or 11 samples, and these go with N mod 3 = 0, 1 and 2, so with no pad
  // bit, two and one. The frame builder sends the pad bits as zeros. The
  // codes give one and two windows, a last window of 11 symbols on one and on
  // many windows, and even and odd window counts.
  task automatic test_psk8_shapes();
    string codes[$] = '{"c288_z96", "c256_z64", "c416_z32", "c512_z128", "c576_z96", "c640_z160", "c1536_z256",
                        "c1792_z224", "r05_2048"};
    string none[$];
    bit [2:0] tails;
    bit [2:0] pads;
    bit [4:0] seen;
    srg_frame frame;
    psk8_shape_t shape;

    // Check the rule on every N the build takes
    for (int n = 32; n <= BUILD_NMAX; n += 32) begin
      int tail;
      tail = ((n + 2) / 3) % 16;
      if (tail != 0 && tail != 6 && tail != 11) sb.fail($sformatf("N = %0d gives S mod 16 = %0d", n, tail));
    end

    if (BUILD_NMAX >= 4640) codes.push_back("c4640_z160");
    setup_block(none, none);
    load_psk8(0, psk8_taps_name);
    set_traffic(20, 20, 20, 20);
    tails = '0;
    pads = '0;
    seen = '0;

    // Load up to four codes, then send their frames back to back
    for (int first = 0; first < codes.size(); first += 4) begin
      int last;
      last = first + 3 < codes.size() - 1 ? first + 3 : codes.size() - 1;
      for (int i = first; i <= last; i++) load_code(i - first, codes[i]);
      for (int i = first; i <= last; i++) begin
        shape = psk8_shape(code_prof[i-first]);
        $display("psk8_shapes: %s, N %0d, %0d symbols, %0d windows, %0d on engine 0 and %0d on engine 1, last window %0d symbols, last slot word %0d samples, %0d pad bits",
                 codes[i], code_prof[i-first].n(), shape.symbols, shape.windows, shape.engine0, shape.engine1,
                 shape.last, shape.tail, shape.pads);
        if (shape.windows == 1) seen[0] = 1;
        if (shape.windows == 2) seen[1] = 1;
        if (shape.last == 11 && shape.windows == 2) seen[2] = 1;
        if (shape.last == 11 && shape.windows > 2) seen[3] = 1;
        if (shape.windows % 2 == 1 && shape.windows > 1) seen[4] = 1;
        tails[shape.tail == 16 ? 0 : shape.tail == 6 ? 1 : 2] = 1;
        pads[shape.pads] = 1;
        send_psk8(file_frame({"psh_", codes[i]}, 0, i - first, 0, 3, 2));
        send_psk8(file_frame({"psh_", codes[i]}, 1, i - first, 0, 2, 1));
      end
      wait_done($sformatf("8PSK codes %0d to %0d", first, last));
    end

    // Check the length rules in 8PSK on the last code loaded
    shape = psk8_shape(code_prof[0]);
    frame = new_frame("8PSK short by one", 0, 0, 40, 1, 1);
    random_samples(frame, shape.symbols - 1);
    send_frame(frame);
    frame = new_frame("8PSK long by one", 0, 0, 40, 1, 1);
    random_samples(frame, shape.symbols + 1);
    send_frame(frame);
    frame = new_frame("8PSK with the QPSK count", 0, 0, 40, 1, 1);
    random_samples(frame, code_prof[0].samples());
    send_frame(frame);
    send_psk8(file_frame({"psh_", codes[4*((codes.size()-1)/4)]}, 0, 0, 0, 2, 2));
    wait_done("8PSK length rules");

    // Check that the codes gave every shape the test names
    $display("psk8_shapes: last slot words of 16, 6 and 11 samples seen %03b, 0, 1 and 2 pad bits seen %03b", tails,
             pads);
    if (tails != '1) sb.fail("a count of samples in the last slot word is missing");
    if (pads != '1) sb.fail("a count of pad bits is missing");
    if (seen != (BUILD_NMAX >= 4640 ? 5'b11111 : 5'b10111))
      sb.fail($sformatf("window shapes missing (bits: one, two, 11 of two, 11 of many, odd): %05b", seen));
    wait_cycles(4);
    check_counters();
    report_psk8();
  endtask

  // Largest code, one frame at two outer passes
  task automatic test_psk8_n16384();
    string none[$];
    psk8_shape_t shape;
    if (BUILD_NMAX < 16384) begin
      sb.fail("psk8_n16384 runs on the full build only");
      return;
    end
    setup_block('{"n16384"}, none);
    load_psk8(0, psk8_taps_name);
    set_traffic(10, 10, 20, 20);
    shape = psk8_shape(code_prof[0]);
    $display("psk8_n16384: %0d symbols, %0d windows, last window %0d symbols, last slot word %0d samples, %0d pad bits",
             shape.symbols, shape.windows, shape.last, shape.tail, shape.pads);
    send_psk8(file_frame("psh_n16384", 0, 0, 0, 2, 1));
    wait_done();
    wait_cycles(4);
    check_counters();
    report_psk8();
  endtask

  // Samples at the rails at noise scale 255, and taps at the ends of both axes
  task automatic test_psk8_rails();
    string none[$];
    setup_block('{"r05_2048", "c416_z32"}, none);
    load_psk8(0, psk8_taps_name);
    load_psk8_taps(1, "edge A", PSK8_EDGE_A_LO, PSK8_EDGE_A_HI, PSK8_EDGE_A_EXTRA_LO, PSK8_EDGE_A_EXTRA_HI);
    load_psk8_taps(2, "edge B", PSK8_EDGE_B_LO, PSK8_EDGE_B_HI, 0, 0);
    set_traffic(20, 20, 20, 20);

    // Send the builder's frames at the rails
    for (int i = 0; i < 2; i++) begin
      srg_frame frame;
      frame = file_frame("prails8_r05_2048", i, 0, 0, 3, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_psk8(frame);
      frame = file_frame("prails8_c416_z32", i, 1, 0, 3, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_psk8(frame);
    end
    wait_done("builder frames at the rails");

    // Send samples mostly at the rails through the edge taps
    for (int q = 1; q < 3; q++) begin
      for (int p = 0; p < 2; p++) begin
        srg_frame frame;
        frame = psk8_noise_frame($sformatf("rails on %s", isi_prof[q].name), p, q, 3, 1 + p, 80);
        check_rails(frame);
        send_psk8(frame);
      end
    end
    wait_done("edge taps");
    wait_cycles(4);
    check_counters();
    report_psk8();
  endtask

  // Tell whether the extra taps change what the model decodes
  function automatic bit extra_matters(srg_frame frame);
    srg_frame other;
    other = new(-1, {frame.name, " without extra taps"});
    other.desc = frame.desc;
    other.code = frame.code;
    other.isi = frame.isi.copy();
    other.isi.extra_lo = 0;
    other.isi.extra_hi = 0;
    other.seq = frame.seq;
    other.sample = frame.sample;
    other.expect_outcome(1, 1);
    return !same_outcome(frame, other);
  endfunction

  // Cancellation of taps L to L+4 over three or more passes
  task automatic test_psk8_cancel();
    string none[$];
    int differing;
    srg_frame frame;

    setup_block('{"r05_2048", "c416_z32"}, none);
    load_psk8(0, psk8_xtaps_name);
    load_psk8(1, psk8_taps_name);
    load_psk8(2, psk8_xtaps_name);
    invalidate_isi(2);
    write_extra(2, EXTRA_EDGE_LO, EXTRA_EDGE_HI);
    validate_isi(2);
    set_traffic(20, 20, 20, 20);
    differing = 0;

    // Strong extra taps, then the ftn080 set, back to back
    for (int i = 0; i < 2; i++) begin
      frame = file_frame("pcan_r05_2048", i, 0, 0, 4, 2);
      send_psk8(frame, 3);
      if (extra_matters(frame)) differing++;
      frame = file_frame("pcan_c416_z32", i, 1, 0, 4, 2);
      send_psk8(frame, 3);
      if (extra_matters(frame)) differing++;
      frame = file_frame("pcan_ftn_r05_2048", i, 0, 1, 4, 1 + i);
      send_psk8(frame, 3);
    end
    wait_done("8PSK cancellation");

    // Extra taps at both ends of their range on the same samples
    for (int i = 0; i < 2; i++) begin
      frame = file_frame("pcan_r05_2048", i, 0, 2, 4, 1);
      send_psk8(frame, 3);
      if (extra_matters(frame)) differing++;
    end
    wait_done("8PSK cancellation with extra taps at the ends");
    $display("psk8_cancel: %0d frames decode otherwise in the model without their extra taps", differing);
    if (differing == 0) sb.fail("the model decodes every frame as without its extra taps");
    wait_cycles(4);
    check_counters();
    report_psk8();
  endtask

  // QPSK preambles ahead of 8PSK data in estimation modes 1, 2 and 3
  //
  // The frames come through the channel of xtaps_psk8. Profile 1 holds those
  // taps, profile 2 the taps of ftn080_psk8 with the extra taps of the
  // channel, and profile 3 the taps of ftn080_psk8 without extra taps, so
  // modes 2 and 3 decode well only with the estimate. Profile 0 has no
  // preamble. PERIODS changes with each group of frames.
  task automatic test_psk8_pilot();
    string none[$];
    string sets[3] = '{"ppil_r05_2048", "ppil_c416_z32", "ppil_c256_z64"};
    int periods[3] = '{2, 8, 1};
    int counts[3] = '{4, 3, 3};
    int differing[4];
    srg_isi channel;

    setup_block('{"r05_2048", "c416_z32", "c256_z64"}, none);
    load_psk8(0, psk8_taps_name);
    load_psk8(1, psk8_xtaps_name);
    channel = isi_prof[1];
    load_psk8(2, psk8_taps_name);
    invalidate_isi(2);
    write_extra(2, channel.extra_lo, channel.extra_hi);
    validate_isi(2);
    load_psk8(3, psk8_taps_name);
    invalidate_isi(3);
    write_extra(3, 0, 0);
    validate_isi(3);
    check_estimate("after setup");
    set_traffic(20, 20, 20, 20);
    foreach (differing[m]) differing[m] = 0;

    for (int g = 0; g < 3; g++) begin
      for (int q = 1; q < 4; q++) set_psk8(q, 1, q, periods[g]);

      // Send one frame in each mode, then the rest back to back
      for (int i = 0; i < counts[g]; i++) begin
        srg_frame frame;
        int q;
        q = 1 + i % 3;
        frame = file_frame(sets[g], i, g, q, 4, 2);
        send_psk8(frame);
        if (q == 2 && mode_matters(frame, 1)) differing[2]++;
        if (q == 3 && mode_matters(frame, 2)) differing[3]++;
        if (i < 3) begin
          wait_done($sformatf("%s mode %0d", sets[g], q));
          wait_cycles(2 * EST_LAG);
          check_estimate($sformatf("%s mode %0d", sets[g], q));
        end
      end
      send_psk8(file_frame("psh_r05_2048", g % 2, 0, 0, 2, 2));
      drain_with_estimates($sformatf("%s back to back", sets[g]));
    end

    $display("psk8_pilot: mode 2 differs from mode 1 on %0d frames, mode 3 from mode 2 on %0d", differing[2],
             differing[3]);
    if (differing[2] == 0) sb.fail("the model decodes every mode 2 frame as in mode 1");
    if (differing[3] == 0) sb.fail("the model decodes every mode 3 frame as in mode 2");
    wait_cycles(4);
    check_counters();
    report_pilot();
    report_psk8();
  endtask

  // Follow the equalizer turns of the frames in the loop
  //
  // A frame loses its turn when it ends a decoder pass that is not its last
  // while the equalizer runs the first pass of a frame that started during
  // that decoder pass. The wait is counted from that decoder pass's end to
  // the frame's next equalizer start. The pass count of each slot also tells
  // first, middle and final decoder passes apart.
  localparam int PSK8_SLOTS = `SRG_SLOTS;

  int psk8_eq_count[PSK8_SLOTS];
  int psk8_dec_count[PSK8_SLOTS];
  int psk8_outer[PSK8_SLOTS];
  longint psk8_eq_start[PSK8_SLOTS];
  longint psk8_dec_start[PSK8_SLOTS];
  longint psk8_wait_from[PSK8_SLOTS];
  bit [15:0] psk8_wait_by[PSK8_SLOTS];
  bit psk8_thief_first = 0;
  int psk8_thief_slot = 0;
  longint psk8_thief_start = -1;
  int psk8_turns_lost = 0;
  longint psk8_lost_wait_max = 0;
  longint psk8_eq_min = -1;
  longint psk8_eq_max = 0;
  longint psk8_dec_max[3] = '{0, 0, 0};
  bit psk8_turn_trace = 0;

  // The gate-level shell of srg_top carries only the pass strobes, so the
  // monitor is left out there, and psk8_throughput runs at the RTL only.
`ifndef SRG_GLS
  function automatic bit [15:0] slot_tag(int slot);
    return u_dut.slot_desc_flat[slot*`SRG_DESC_W+:16];
  endfunction

  always @(posedge clk) begin : psk8_turn_monitor
    int slot;
    if (!rst_n) begin
      psk8_thief_start = -1;
      foreach (psk8_wait_from[i]) psk8_wait_from[i] = -1;
    end else begin
      if (u_dut.eq_start && !u_dut.eq_busy) begin
        slot = int'(u_dut.eq_slot);
        psk8_eq_start[slot] = cycle;
        if (u_dut.eq_first_pass) begin
          psk8_eq_count[slot] = 0;
          psk8_dec_count[slot] = 0;
          psk8_outer[slot] = int'(u_dut.slot_desc_flat[slot*`SRG_DESC_W+32+:3]) + 1;
        end
        psk8_eq_count[slot]++;
        psk8_thief_first = u_dut.eq_first_pass;
        psk8_thief_slot = slot;
        psk8_thief_start = cycle;
        if (psk8_wait_from[slot] >= 0) begin
          if (psk8_turn_trace)
            $display("[%0d] frame tag %04h lost its equalizer turn to tag %04h and waited %0d cycles", cycle,
                     slot_tag(slot), psk8_wait_by[slot], cycle - psk8_wait_from[slot]);
          if (cycle - psk8_wait_from[slot] > psk8_lost_wait_max) psk8_lost_wait_max = cycle - psk8_wait_from[slot];
          psk8_wait_from[slot] = -1;
        end
      end
      if (u_dut.eq_done) begin
        slot = psk8_thief_slot;
        if (psk8_eq_min < 0 || cycle - psk8_eq_start[slot] < psk8_eq_min) psk8_eq_min = cycle - psk8_eq_start[slot];
        if (cycle - psk8_eq_start[slot] > psk8_eq_max) psk8_eq_max = cycle - psk8_eq_start[slot];
      end
      if (u_dut.dec_start && !u_dut.dec_busy) psk8_dec_start[int'(u_dut.dec_slot)] = cycle;
      if (u_dut.dec_done) begin
        int kind;
        slot = int'(u_dut.dec_slot);
        psk8_dec_count[slot]++;
        kind = psk8_dec_count[slot] == 1 ? 0 : psk8_dec_count[slot] >= psk8_outer[slot] ? 2 : 1;
        if (cycle - psk8_dec_start[slot] > psk8_dec_max[kind]) psk8_dec_max[kind] = cycle - psk8_dec_start[slot];
        if (!u_dut.dec_stop && psk8_eq_count[slot] < psk8_outer[slot] && u_dut.eq_busy && psk8_thief_first
            && psk8_thief_slot != slot && psk8_thief_start > psk8_dec_start[slot]) begin
          psk8_turns_lost++;
          psk8_wait_from[slot] = cycle;
          psk8_wait_by[slot] = slot_tag(psk8_thief_slot);
        end
      end
    end
  end
`endif

  // 8PSK throughput case
  //
  // t10240 at 4 outer by 2 inner iterations with no early stop, from a source
  // that offers one sample every 6.4 cycles and makes up any stall by
  // offering every cycle until it is back on schedule. The frames arrive
  // back to back, so the loop reaches the phase in which a newly filled frame
  // takes the equalizer during an older frame's decoder pass, and the test
  // fails unless that happens.
  task automatic test_psk8_throughput();
    srg_frame frame[$];
    string none[$];
    int count;
    int n;
    longint span;
    longint worst;
    int worst_frame;
    real rate;

    if (BUILD_NMAX < 10240) begin
      sb.fail("psk8_throughput runs on the full build only");
      return;
    end
    count = 8;
    void'($value$plusargs("tput_frames=%d", count));
    setup_block('{"t10240"}, none);
    load_psk8(0, psk8_taps_name);
    n = code_prof[0].n();
    sym_paced = 1;
    pace_num = 10;
    pace_den = 64;

    // Hold the sources for two cycles, because the sample source loads its
    // credit with pace_den only while it is idle, and it took the QPSK value
    // at reset.
    sources_on_cycle = cycle + 2;
    wait_cycles(3);
    pass_trace = 1;
    psk8_turn_trace = 1;
    for (int i = 0; i < count; i++) begin
      frame.push_back(file_frame("ptput8", i, 0, 0, 4, 2));
      send_psk8(frame[i], 4);
      if (frame[i].exp_stat[`SRG_STAT_CONVERGED] || frame[i].exp_stat[`SRG_STAT_OUTER] != 4)
        sb.fail($sformatf("throughput frame %0d stops early in the model", i));
    end
    wait_done("8PSK throughput frames", WAIT_THROUGHPUT_CYCLES);

    // Check the rate and the backlog of the source
    span = last_sample_cycle - first_sample_cycle + 1;
    rate = real'(samples_taken) / real'(span);
    $display("psk8_throughput: %0d frames, %0d samples in %0d cycles, one every %f cycles, %0d cycles stalled",
             count, samples_taken, span, 1.0 / rate, sym_stall_cycles);
    $display("psk8_throughput: the source fell at most %0d samples behind one sample every 6.4 cycles (limit 64)",
             sym_backlog_max);
    if (sym_backlog_max > 64)
      sb.fail($sformatf("the input fell %0d samples behind the source's schedule, above 64", sym_backlog_max));

    // Check the pass lengths
    $display("psk8_throughput: %0d equalizer passes of %0d to %0d cycles (%f N, limit 0.45 N)", eq_passes,
             psk8_eq_min, psk8_eq_max, real'(psk8_eq_max) / real'(n));
    $display("psk8_throughput: %0d decoder passes, longest first %0d, middle %0d, final %0d cycles (%f N, limit 0.4 N)",
             dec_passes, psk8_dec_max[0], psk8_dec_max[1], psk8_dec_max[2], real'(dec_pass_max) / real'(n));
    if (eq_passes != 4 * count || dec_passes != 4 * count)
      sb.fail($sformatf("%0d equalizer and %0d decoder passes, expected %0d each", eq_passes, dec_passes, 4 * count));
    if (eq_pass_max * 100 > n * 45) sb.fail($sformatf("equalizer pass of %0d cycles above 0.45 N", eq_pass_max));
    if (dec_pass_max * 10 > n * 4) sb.fail($sformatf("decoder pass of %0d cycles above 0.4 N", dec_pass_max));

    // Check the time from last sample to status word
    worst = 0;
    worst_frame = 0;
    foreach (frame[i]) begin
      longint latency;
      latency = frame[i].stat_cycle - frame[i].last_sample_cycle;
      $display("psk8_throughput: frame %0d tag %04h, last sample to status word %0d cycles (%f N), input stalled %0d cycles",
               i, frame[i].tag(), latency, real'(latency) / real'(n),
               frame[i].stalls_at_last - (i == 0 ? longint'(0) : frame[i-1].stalls_at_last));
      if (latency > worst) begin
        worst = latency;
        worst_frame = i;
      end
    end
    $display("psk8_throughput: worst status word %0d cycles after the last sample (%f N, limit 4.25 N), frame %0d",
             worst, real'(worst) / real'(n), worst_frame);
    if (worst * 100 > n * 425) sb.fail($sformatf("status word %0d cycles after the last sample, above 4.25 N", worst));

    // Check that the run reached the phase of a lost turn
    $display("psk8_throughput: %0d equalizer turns lost to a newly filled frame, longest wait %0d cycles",
             psk8_turns_lost, psk8_lost_wait_max);
    if (psk8_turns_lost == 0)
      sb.fail("no frame lost its equalizer turn to a newly filled frame, so the run missed that phase");
    report_psk8();
  endtask
