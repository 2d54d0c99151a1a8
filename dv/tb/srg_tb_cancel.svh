// Srirangam-FTN interference cancellation tests

  // Name the tap sets of the build
`ifdef SRG_REDUCED
  localparam string ISI_SUFFIX = "_m2";
`else
  localparam string ISI_SUFFIX = "_m3";
`endif

  string xtaps_name = {"xtaps", ISI_SUFFIX};

  // Extra taps at the ends of the signed range, and a sparse set
  localparam bit [31:0] EXTRA_EDGE_LO = 32'h807F_7F80;
  localparam bit [31:0] EXTRA_EDGE_HI = 32'h8080_01FF;
  localparam bit [31:0] EXTRA_SPARSE_LO = 32'h0000_E814;
  localparam bit [31:0] EXTRA_SPARSE_HI = 32'h7F00_0000;

  int cancel_frames = 0;
  int cancel_passes = 0;

  // Send a frame and check that the model runs it for enough outer passes
  task automatic send_checked(srg_frame frame, int min_passes);
    int passes;
    send_frame(frame);
    if (frame.exp_result != 0) return;
    passes = int'(frame.exp_stat[`SRG_STAT_OUTER]);
    if (passes < min_passes)
      sb.fail($sformatf("%s: the model stops after %0d outer passes, the test needs %0d", frame.name, passes,
                        min_passes));
    if (frame.isi.has_extra()) begin
      cancel_frames++;
      cancel_passes += passes - 1;
    end
  endtask

  // Send a frame that must cancel on at least min_passes - 1 passes
  task automatic send_cancel(srg_frame frame, int min_passes);
    if (!frame.isi.has_extra()) sb.fail($sformatf("%s: its ISI profile has no extra taps", frame.name));
    send_checked(frame, min_passes);
  endtask

  // Rewrite the extra taps of a valid ISI profile
  task automatic rewrite_extra(int q, bit [31:0] lo, bit [31:0] hi);
    if (isi_valid[q]) invalidate_isi(q);
    write_extra(q, lo, hi);
    validate_isi(q);
  endtask

  // Check the extra tap registers of every profile against the shadow
  task automatic check_extra_regs(string what);
    for (int q = 0; q < 4; q++) begin
      apb_check(extra_addr(q, 0), isi_prof[q].extra_lo, '1, $sformatf("ISI_EXTRA_LO[%0d] %s", q, what));
      apb_check(extra_addr(q, 1), isi_prof[q].extra_hi, '1, $sformatf("ISI_EXTRA_HI[%0d] %s", q, what));
    end
  endtask

  task automatic report_cancel();
    $display("cancel: %0d frames with extra taps, %0d outer passes with cancellation in the model", cancel_frames,
             cancel_passes);
    if (cancel_frames == 0) sb.fail("no frame with extra taps was sent");
  endtask

  // Window layout of a code, as the equalizer splits it
  typedef struct {
    int windows;
    int engine0;
    int engine1;
    int last;
  } shape_t;

  function automatic shape_t code_shape(srg_code code);
    shape_t shape;
    shape.windows = (code.samples() + 127) / 128;
    shape.engine0 = (shape.windows + 1) / 2;
    shape.engine1 = shape.windows - shape.engine0;
    shape.last = code.samples() - 128 * (shape.windows - 1);
    return shape;
  endfunction

  // Cancel over frames of every window shape, three or more passes each
  task automatic test_cancel_windows();
    string codes[$] = '{"c256_z64", "c320_z32", "c480_z160", "c576_z96", "c960_z192", "c1088_l32", "c1536_z256",
                        "c1792_z224", "r05_2048"};
    string none[$];
    bit [4:0] seen;

    setup_block(none, '{xtaps_name});
    set_traffic(20, 20, 20, 20);
    seen = '0;

    // Load up to four codes, then send their frames back to back
    for (int first = 0; first < codes.size(); first += 4) begin
      int last;
      last = first + 3 < codes.size() - 1 ? first + 3 : codes.size() - 1;
      for (int i = first; i <= last; i++) load_code(i - first, codes[i]);
      for (int i = first; i <= last; i++) begin
        shape_t shape;
        shape = code_shape(code_prof[i-first]);
        $display("cancel_windows: %s, %0d symbols, %0d windows, %0d on engine 0 and %0d on engine 1, last window %0d symbols",
                 codes[i], code_prof[i-first].samples(), shape.windows, shape.engine0, shape.engine1, shape.last);
        if (shape.windows == 1) seen[0] = 1;
        if (shape.windows == 2) seen[1] = 1;
        if (shape.engine0 >= 3 && shape.engine1 >= 3) seen[2] = 1;
        if (shape.windows % 2 == 1 && shape.windows > 1) seen[3] = 1;
        if (shape.last < 128) seen[4] = 1;
        send_cancel(file_frame({"xwin_", codes[i]}, 0, i - first, 0, 4, 2), 3);
        send_cancel(file_frame({"xwin_", codes[i]}, 1, i - first, 0, 4, 1), 3);
      end
      wait_done($sformatf("codes %0d to %0d", first, last));
    end

    // Check that the codes gave every shape the test names
    if (seen != '1)
      sb.fail($sformatf("window shapes missing (bits: one, two, three an engine, odd, partial): %05b", seen));
    wait_cycles(4);
    check_counters();
    report_cancel();
  endtask

  // Change the extra taps of profiles in use between back-to-back frames
  task automatic test_cancel_profiles();
    srg_frame held;
    srg_frame follower;
    srg_frame frame;
    srg_isi first;

    setup_block('{"c576_z96", "c960_z192", "r05_2048"}, '{xtaps_name, isi_name[0], xtaps_name});
    first = isi_prof[0];
    rewrite_extra(2, EXTRA_EDGE_LO, EXTRA_EDGE_HI);
    check_extra_regs("after setup");
    set_traffic(20, 20, 30, 30);

    // Mix frames with and without extra taps and different codes
    send_cancel(file_frame("xprof_c576_z96", 0, 0, 0, 4, 2), 3);
    send_checked(file_frame("xprof_c960_z192", 0, 1, 1, 4, 2), 1);
    send_cancel(file_frame("xprof_r05_2048", 0, 2, 2, 4, 1), 3);
    send_checked(file_frame("xprof_c576_z96", 1, 0, 1, 3, 2), 1);
    send_cancel(file_frame("xprof_r05_2048", 1, 2, 0, 4, 2), 3);
    send_cancel(file_frame("xprof_c960_z192", 1, 1, 2, 4, 2), 3);
    wait_done("mixed extra taps");

    // Hold two frames that took the extra taps of profile 0, one of them noisy
    held = file_frame("xearly_noisy", 0, 2, 0, 8, 4);
    follower = file_frame("xprof_c960_z192", 2, 1, 0, 4, 2);
    send_cancel(held, 8);
    send_cancel(follower, 3);
    wait_admitted(held);
    wait_admitted(follower);
    $display("[%0d] rewriting the extra taps of ISI profile 0 under frames %0d and %0d", cycle, held.id,
             follower.id);

    // Check that writes while valid are refused
    write_extra(0, 32'h0, 32'h0);

    // Clear the extra taps and take them in a third frame, which fills the last slot
    invalidate_isi(0);
    apb_check(extra_addr(0, 0), isi_prof[0].extra_lo, '1, "ISI_EXTRA_LO[0] kept by the clear");
    apb_check(extra_addr(0, 1), isi_prof[0].extra_hi, '1, "ISI_EXTRA_HI[0] kept by the clear");
    write_extra(0, 32'h0, 32'h0);
    check_extra_regs("after the clear");
    validate_isi(0);
    frame = file_frame("xprof_c576_z96", 2, 0, 0, 4, 2);
    send_checked(frame, 1);
    wait_admitted(frame);

    // Give the profile other extra taps, for frames that wait for a slot
    invalidate_isi(0);
    write_extra(0, EXTRA_SPARSE_LO, EXTRA_SPARSE_HI);
    validate_isi(0);
    check_extra_regs("after the rewrite");
    send_cancel(file_frame("xprof_r05_2048", 3, 2, 0, 4, 2), 3);
    send_cancel(file_frame("xprof_c576_z96", 0, 0, 0, 3, 1), 3);
    if (held.stat_cycle >= 0)
      sb.fail($sformatf("frame %0d left before the extra taps were rewritten", held.id));
    $display("[%0d] extra taps of ISI profile 0 rewritten twice with frame %0d in flight", cycle, held.id);
    wait_done("rewrite in flight");

    // Put the first extra taps back and decode on every profile
    rewrite_extra(0, first.extra_lo, first.extra_hi);
    send_cancel(file_frame("xprof_c960_z192", 0, 1, 0, 4, 2), 3);
    send_checked(file_frame("xprof_r05_2048", 0, 2, 1, 4, 2), 1);
    send_cancel(file_frame("xprof_c576_z96", 1, 0, 2, 4, 2), 3);
    wait_done();
    wait_cycles(4);
    check_counters();
    check_extra_regs("at the end");
    report_cancel();
  endtask

  // Abort cancelling frames in flight and decode new ones after the abort
  task automatic test_cancel_abort();
    srg_frame frame;
    int half;
    int passes;
    int expected_aborts;

    setup_block('{"r05_2048", "c1536_z256"}, '{xtaps_name, xtaps_name});
    rewrite_extra(1, EXTRA_EDGE_LO, EXTRA_EDGE_HI);
    set_traffic(10, 0, 0, 0);

    // Abort two frames in their second passes
    passes = eq_passes;
    send_cancel(file_frame("xabort_r05_2048", 0, 0, 0, 8, 4), 8);
    send_cancel(file_frame("xabort_c1536_z256", 0, 1, 1, 8, 4), 8);
    `TB_WAIT_UNTIL(eq_passes >= passes + 3, WAIT_PASS_CYCLES, "three equalizer passes before the first abort",
                   $sformatf("%0d passes, %s", eq_passes - passes, traffic_state()))
    wait_cycles(200);
    abort_frames();
    expected_aborts = 2;
    send_cancel(file_frame("xabort_r05_2048", 1, 0, 1, 4, 2), 4);
    send_cancel(file_frame("xabort_c1536_z256", 1, 1, 0, 4, 2), 4);
    wait_done("abort in cancelling passes");

    // Abort two frames in later passes with a third filling
    passes = eq_passes;
    send_cancel(file_frame("xabort_r05_2048", 2, 0, 0, 8, 4), 8);
    send_cancel(file_frame("xabort_r05_2048", 3, 0, 1, 8, 4), 8);
    frame = file_frame("xabort_r05_2048", 4, 0, 1, 8, 4);
    send_desc(frame);
    half = frame.sample.size() / 2;
    send_samples(frame, 0, half);
    `TB_WAIT_UNTIL(eq_passes >= passes + 5 && frame.admit_cycle >= 0 && sym_q.size() == 0, WAIT_PASS_CYCLES,
                   "five equalizer passes and half of the filling frame before the second abort",
                   $sformatf("%0d passes, filling %s, %s", eq_passes - passes, frame_state(frame), traffic_state()))
    wait_cycles(100);
    abort_frames();
    expected_aborts += 3;
    send_samples(frame, half);
    send_cancel(file_frame("xabort_r05_2048", 5, 0, 0, 4, 2), 4);
    wait_done("abort with a frame filling");
    wait_cycles(4);
    check_counters();
    if (sb.cnt_aborted != expected_aborts)
      sb.fail($sformatf("%0d frames aborted, expected %0d", sb.cnt_aborted, expected_aborts));
    report_cancel();
  endtask

  // Stop a cancelling frame early while an older frame iterates
  task automatic test_cancel_early();
    srg_frame slow;
    srg_frame fast;
    srg_frame after;
    int pick;

    setup_block('{"r05_2048"}, '{xtaps_name});
    pass_trace = 1;

    // Pick the first frame that the model stops at pass 2 to 7
    pick = -1;
    for (int i = 0; i < 4 && pick < 0; i++) begin
      fast = file_frame("xearly_mid", i, 0, 0, 8, 4);
      fast.expect_outcome(1, 1);
      if (fast.exp_stat[`SRG_STAT_CONVERGED] && fast.exp_stat[`SRG_STAT_OUTER] >= 2
          && fast.exp_stat[`SRG_STAT_OUTER] < 8)
        pick = i;
    end
    if (pick < 0) sb.fail("no frame of xearly_mid stops between passes 2 and 7 in the model");
    $display("cancel_early: frame %0d of xearly_mid stops at pass %0d iteration %0d in the model", pick,
             fast.exp_stat[`SRG_STAT_OUTER], fast.exp_stat[`SRG_STAT_INNER]);

    slow = file_frame("xearly_noisy", 0, 0, 0, 8, 4);
    fast = file_frame("xearly_mid", pick, 0, 0, 8, 4);
    after = file_frame("xearly_mid", (pick + 1) % 4, 0, 0, 4, 2);
    send_cancel(slow, 8);
    send_cancel(fast, 2);
    send_cancel(after, 1);
    if (slow.exp_stat[`SRG_STAT_CONVERGED]) sb.fail("the noisy frame converges in the model");
    wait_done();
    $display("cancel_early: first stop at cycle %0d, noisy frame output from cycle %0d", first_stop_cycle,
             slow.first_valid_cycle);
    if (first_stop_cycle < 0 || first_stop_cycle >= slow.first_valid_cycle)
      sb.fail("no decoder pass stopped while the noisy frame was still in the loop");
    wait_cycles(4);
    check_counters();
    report_cancel();
  endtask

  // Cancel on samples at the rails at noise scale 255
  task automatic test_cancel_rails();
    setup_block('{"r05_2048", "c640_z160"}, '{xtaps_name, xtaps_name});
    rewrite_extra(1, EXTRA_EDGE_LO, EXTRA_EDGE_HI);
    set_traffic(20, 20, 20, 20);
    for (int i = 0; i < 2; i++) begin
      srg_frame frame;
      frame = file_frame("xrails_r05_2048", i, 0, i, 4, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_cancel(frame, 3);
      frame = file_frame("xrails_c640_z160", i, 1, 1 - i, 4, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_cancel(frame, 3);
    end
    wait_done();
    wait_cycles(4);
    check_counters();
    report_cancel();
  endtask

  // Program as release 1.0 software does, never writing the extra taps
  //
  // Run from a random start state, the registers must give zero extra taps,
  // so the frames decode as without cancellation.
  task automatic test_cancel_legacy();
    isi_extra_writes = 0;
    setup_block('{"r05_2048", "c1536_z256"}, '{xtaps_name, isi_name[0]});
    set_traffic(20, 20, 20, 20);
    for (int i = 0; i < 2; i++) send_checked(file_frame("xlegacy_r05_2048", i, 0, i, 4, 2), 3);
    send_checked(file_frame("xlegacy_c1536_z256", 0, 1, 0, 4, 1), 3);
    wait_done();
    wait_cycles(4);
    check_counters();
    check_extra_regs("never written");
    if (cancel_frames != 0) sb.fail("a frame of the release 1.0 sequence has extra taps");
  endtask

  // Compare two expectations but for the tag
  function automatic bit same_outcome(srg_frame a, srg_frame b);
    if (a.exp_stat[63:16] != b.exp_stat[63:16] || a.exp_bits.size() != b.exp_bits.size()) return 0;
    foreach (a.exp_bits[w]) if (a.exp_bits[w] != b.exp_bits[w]) return 0;
    return 1;
  endfunction

  // Reduced build: a four-tap set in ISI_TAPS with extra taps
  //
  // Profile 0 holds tap 3 in ISI_TAPS_HI and profile 1 the same taps without
  // it. The reduced build ignores the field, so every frame must decode the
  // same on both, and the model must agree.
  task automatic test_cancel_tap3();
    srg_frame frame[2];
    if (BUILD_ISI_MEM != 2) begin
      sb.fail("cancel_tap3 runs on the reduced build only");
      return;
    end
    setup_block('{"r05_2048", "c1792_z224"}, '{"xtaps_tap3_m2", "xtaps_m2"});
    if (isi_prof[0].hi[31:16] == 0 || isi_prof[0].hi[15:0] != isi_prof[1].hi[15:0] || isi_prof[0].lo != isi_prof[1].lo
        || isi_prof[0].extra_lo != isi_prof[1].extra_lo || isi_prof[0].extra_hi != isi_prof[1].extra_hi)
      sb.fail("xtaps_tap3_m2 and xtaps_m2 differ in more than tap 3");
    set_traffic(20, 20, 20, 20);
    for (int i = 0; i < 3; i++) begin
      string set;
      int index;
      int p;
      set = i < 2 ? "xtap3_r05_2048" : "xtap3_c1792_z224";
      index = i < 2 ? i : 0;
      p = i < 2 ? 0 : 1;
      frame[0] = file_frame(set, index, p, 0, 4, 2);
      frame[1] = file_frame(set, index, p, 1, 4, 2);
      send_cancel(frame[0], 3);
      send_cancel(frame[1], 3);
      if (!same_outcome(frame[0], frame[1]))
        sb.fail($sformatf("%s: the model decodes differently with tap 3 set", frame[0].name));
    end
    wait_done();
    wait_cycles(4);
    check_counters();
    report_cancel();
  endtask

  // Throughput case with cancellation on a tau 0.5 set
  task automatic test_cancel_throughput();
    measure_throughput("t10240", {"ftn050", ISI_SUFFIX}, "xtput", 4);
    if (!isi_prof[0].has_extra()) sb.fail("the throughput set has no extra taps");
  endtask
