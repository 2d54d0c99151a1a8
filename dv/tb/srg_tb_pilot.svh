// Srirangam-FTN tap estimation tests

  // Pilot sequence of the sets built with --seq (dv/tb/tests.mk), not of zero autocorrelation
  localparam bit [31:0] PILOT_SEQ_OTHER = 32'h0123_ABCD;

  int pilot_frames = 0;

  // Send a frame that the rules must let through, and check its outer passes in the model
  task automatic send_pilot(srg_frame frame, int min_passes = 1);
    send_frame(frame);
    if (frame.exp_result != 0) begin
      sb.fail($sformatf("%s: %0d samples on a profile with a preamble of %0d give result %0d", frame.name,
                        frame.sample.size(), frame.pilot_len, frame.exp_result));
      return;
    end
    if (int'(frame.exp_stat[`SRG_STAT_OUTER]) < min_passes)
      sb.fail($sformatf("%s: the model stops after %0d outer passes, the test needs %0d", frame.name,
                        frame.exp_stat[`SRG_STAT_OUTER], min_passes));
    if (frame.pilot_len > 0) pilot_frames++;
  endtask

  // Expect a frame decoded with another ISI_EST on the same taps, without sending it
  function automatic srg_frame frame_in_mode(srg_frame frame, int mode);
    srg_frame other;
    other = new(-1, {frame.name, " in another mode"});
    other.desc = frame.desc;
    other.code = frame.code;
    other.isi = frame.isi.copy();
    other.isi.est[`SRG_ISI_EST_MODE] = 2'(mode);
    other.seq = frame.seq;
    other.sample = frame.sample;
    other.expect_outcome(1, 1);
    return other;
  endfunction

  // Tell whether another mode changes what the model decodes, so the test can tell the modes apart
  function automatic bit mode_matters(srg_frame frame, int other_mode);
    return !same_outcome(frame, frame_in_mode(frame, other_mode));
  endfunction

  // Wait for the traffic, reading the estimate now and then while it runs
  task automatic drain_with_estimates(string what, int gap_min = 200, int gap_max = 2000);
    longint start;
    start = cycle;
    waiting_for = {what, " done, reading estimates"};
    while (desc_q.size() != 0 || sym_q.size() != 0 || sb.pending.size() != 0) begin
      if (cycle - start >= WAIT_DRAIN_CYCLES) wait_expired(waiting_for, WAIT_DRAIN_CYCLES, traffic_state());
      wait_cycles($urandom_range(gap_min, gap_max));
      check_estimate($sformatf("%s, under traffic", what));
    end
    wait_ended(start, WAIT_DRAIN_CYCLES);
    wait_done(what, WAIT_DRAIN_CYCLES - (cycle - start));
    wait_cycles(2 * EST_LAG);
    check_estimate(what);
  endtask

  task automatic report_pilot();
    $display("pilot: %0d frames with a preamble, %0d estimate checks", pilot_frames, est_checks);
    if (pilot_frames == 0) sb.fail("no frame with a preamble was sent");
  endtask

  // Decode in each mode, with the profile taps wrong where the estimate replaces them
  //
  // Profile 0 has ESTIMATE 0 with PERIODS set, so its frames carry no
  // preamble. Profiles 2 and 3 hold the taps of another channel, so their
  // frames decode well only with the estimate, and profile 3 holds no extra
  // taps, so only mode 3 cancels them.
  task automatic test_pilot_modes();
    int differing[4];
    bit [31:0] data;

    setup_block('{"r05_2048"}, '{xtaps_name, xtaps_name, isi_name[3], isi_name[3]});
    rewrite_extra(2, isi_prof[0].extra_lo, isi_prof[0].extra_hi);
    check_estimate("after reset");
    set_est(0, 0, 8);
    set_est(1, 1, 2);
    set_est(2, 2, 2);
    set_est(3, 3, 2);

    // Check that the estimate registers refuse writes
    for (int i = 0; i < 5; i++) apb_write(est_word_addr(i), 32'hFFFF_FFFF, 1);
    apb_write(`SRG_REG_EST_COUNT, 32'hFFFF_FFFF, 1);
    check_estimate("after refused writes");

    // Send one frame at a time in every mode
    set_traffic(20, 20, 20, 20);
    foreach (differing[m]) differing[m] = 0;
    for (int i = 0; i < 2; i++) begin
      srg_frame frame;
      send_pilot(file_frame("pmode_plain", i, 0, 0, 4, 2));
      wait_done("mode 0");
      for (int q = 1; q < 4; q++) begin
        frame = file_frame("pmode", i, 0, q, 4, 2);
        send_pilot(frame);
        if (q == 2 && mode_matters(frame, 1)) differing[2]++;
        if (q == 3 && mode_matters(frame, 2)) differing[3]++;
        wait_done($sformatf("mode %0d", q));
        wait_cycles(2 * EST_LAG);
        check_estimate($sformatf("mode %0d", q));
      end
    end

    // Send the modes back to back
    for (int i = 2; i < 4; i++) begin
      send_pilot(file_frame("pmode_plain", i % 2, 0, 0, 3, 2));
      for (int q = 1; q < 4; q++) send_pilot(file_frame("pmode", i, 0, q, 3, 2));
    end
    drain_with_estimates("modes back to back");

    // Limit the estimate of samples at the rails, in modes 1 and 2
    for (int i = 0; i < 2; i++) begin
      srg_frame frame;
      frame = file_frame("prails", i, 0, 1 + i, 2, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_pilot(frame);
      if (!frame.exp_est[4][`SRG_EST_INFO_SAT]) sb.fail($sformatf("%s: the model's estimate is not limited", frame.name));
      wait_done("rails");
      wait_cycles(2 * EST_LAG);
      check_estimate("at the rails");
    end

    // Check that the stimulus tells the modes apart
    $display("pilot_modes: mode 2 differs from mode 1 on %0d frames, mode 3 from mode 2 on %0d", differing[2],
             differing[3]);
    if (differing[2] == 0) sb.fail("the model decodes every mode 2 frame as in mode 1");
    if (differing[3] == 0) sb.fail("the model decodes every mode 3 frame as in mode 2");
    apb_read(`SRG_REG_EST_COUNT, data);
    if (data != 14) sb.fail($sformatf("EST_COUNT %0d after 14 preambles", data));
    wait_cycles(4);
    check_counters();
    report_pilot();
  endtask

  // Preambles of 1, 2, 4 and 8 periods, one profile each
  task automatic test_pilot_periods();
    int periods[4] = '{1, 2, 4, 8};
    int modes[4] = '{2, 3, 1, 2};

    setup_block('{"c576_z96"}, '{isi_name[3], isi_name[3], isi_name[3], isi_name[3]});
    for (int q = 0; q < 4; q++) set_est(q, modes[q], periods[q]);
    set_traffic(20, 20, 20, 20);

    // Send one frame at a time
    for (int q = 0; q < 4; q++) begin
      send_pilot(file_frame($sformatf("pper_m%0d", periods[q]), 0, 0, q, 3, 2));
      wait_done($sformatf("M = %0d", periods[q]));
      wait_cycles(2 * EST_LAG);
      check_estimate($sformatf("M = %0d", periods[q]));
    end

    // Send all period counts back to back, twice
    for (int i = 1; i < 3; i++)
      for (int q = 0; q < 4; q++) send_pilot(file_frame($sformatf("pper_m%0d", periods[q]), i, 0, q, 3, 2));
    drain_with_estimates("every period count");
    wait_cycles(4);
    check_counters();
    report_pilot();
  endtask

  // Note each tlast that is followed at once by an offered sample, and whether it is taken
  int joins_offered = 0;
  int joins_taken = 0;
  bit tlast_taken = 0;

  always @(posedge clk) begin : join_monitor
    if (tlast_taken && sym_tvalid) begin
      joins_offered++;
      if (sym_tready) joins_taken++;
    end
    tlast_taken = rst_n && sym_tvalid && sym_tready && sym_tlast;
  end

  // Send preamble frames with no idle cycle between tlast and the next preamble
  task automatic test_pilot_back_to_back();
    srg_frame frame[$];
    int count;

    setup_block('{"c256_z64"}, '{isi_name[1]});
    set_est(0, 2, 4);
    set_traffic(0, 0, 0, 0);
    count = 6;

    // Queue every descriptor and sample ahead of the first transfer
    for (int i = 0; i < count; i++) begin
      frame.push_back(file_frame("pb2b", i, 0, 0, 1, 1));
      send_pilot(frame[i]);
    end
    wait_done("back to back");
    wait_cycles(2 * EST_LAG);
    check_estimate("back to back");

    // Report the joins, with the cycles from each tlast to the next first sample
    for (int i = 1; i < count; i++)
      $display("pilot_back_to_back: frame %0d ends at cycle %0d, frame %0d starts at cycle %0d, descriptor admitted at %0d",
               frame[i-1].id, frame[i-1].last_sample_cycle, frame[i].id, frame[i].first_sample_cycle,
               frame[i].admit_cycle);
    $display("pilot_back_to_back: %0d of %0d tlast transfers followed at once by an offered sample, %0d of them taken",
             joins_offered, count - 1, joins_taken);
    if (joins_offered != count - 1) sb.fail("the source left an idle cycle after a tlast");
    if (joins_taken == 0) sb.fail("no preamble started in the cycle after the tlast before it");
    wait_cycles(4);
    check_counters();
    report_pilot();
  endtask

  // Mix frames with and without preambles over the four profiles
  //
  // ISI_EST and PILOT_SEQ are rewritten while frames that took them are in
  // flight, and the estimate is read under traffic.
  task automatic test_pilot_mixed();
    int periods[4] = '{1, 1, 4, 8};
    srg_frame held;
    srg_frame waiting;

    setup_block('{"c960_z192", "c320_z32"}, '{isi_name[3], isi_name[3], isi_name[3], isi_name[3]});
    set_est(1, 1, 1);
    set_est(2, 2, 4);
    set_est(3, 3, 8);
    set_traffic(20, 20, 30, 30);

    // Cycle over the profiles
    for (int i = 0; i < 3; i++) begin
      send_pilot(file_frame("pmix_c960_z192_p0", i, 0, 0, 3, 2));
      send_pilot(file_frame("pmix_c960_z192_p1", i, 0, 1, 3, 2));
      send_pilot(file_frame("pmix_c960_z192_p4", i, 0, 2, 3, 2));
      send_pilot(file_frame("pmix_c960_z192_p8", i, 0, 3, 3, 2));
      if (i < 2) send_pilot(file_frame("pmix_c320_z32_p4", i, 1, 2, 4, 1));
    end
    drain_with_estimates("mixed profiles");

    // Turn estimation off under a frame that took profile 1 with it on
    held = file_frame("pmix_c960_z192_p1", 0, 0, 1, 8, 4);
    send_pilot(held);
    wait_admitted(held);
    set_est(1, 0, 1);
    send_pilot(file_frame("pmix_c960_z192_p0", 0, 0, 1, 3, 2));
    send_pilot(file_frame("pmix_c960_z192_p8", 1, 0, 3, 3, 2));
    if (held.stat_cycle >= 0) sb.fail($sformatf("frame %0d left before its profile was rewritten", held.id));
    drain_with_estimates("estimation turned off in flight");

    // Change PILOT_SEQ after a descriptor is taken and before its samples
    waiting = file_frame("pmix_c960_z192_p4", 2, 0, 2, 3, 2);
    send_desc(waiting);
    wait_admitted(waiting);
    write_pilot_seq(PILOT_SEQ_OTHER);
    send_samples(waiting);
    if (waiting.exp_result != 0) sb.fail("the frame held for the PILOT_SEQ write is rejected by the rules");
    pilot_frames++;
    send_pilot(file_frame("pseq_c960_z192_p4", 0, 0, 2, 3, 2));
    send_pilot(file_frame("pseq_c960_z192_p4", 1, 0, 2, 3, 2));
    drain_with_estimates("other pilot sequence");

    // Put the first settings back
    write_pilot_seq(`SRG_PILOT_SEQ_RESET);
    set_est(1, 1, 1);
    apb_check(`SRG_REG_PILOT_SEQ, `SRG_PILOT_SEQ_RESET, '1, "PILOT_SEQ");
    for (int i = 0; i < 2; i++) begin
      send_pilot(file_frame("pmix_c960_z192_p8", i, 0, 3, 3, 2));
      send_pilot(file_frame("pmix_c960_z192_p1", i, 0, 1, 3, 2));
      send_pilot(file_frame("pmix_c320_z32_p4", i, 1, 2, 4, 1));
    end
    drain_with_estimates("first settings again");
    wait_cycles(4);
    check_counters();
    report_pilot();
  endtask

  // Shortest frames, S = 32, with preambles shorter and longer than the data
  task automatic test_pilot_short();
    setup_block('{"c64_z32"}, '{isi_name[0], isi_name[0]});
    set_est(0, 2, 1);
    set_est(1, 3, 8);
    set_traffic(20, 20, 20, 20);
    for (int i = 0; i < 4; i++) begin
      send_pilot(file_frame("pshort_p1", i, 0, 0, 3, 2));
      send_pilot(file_frame("pshort_p8", i, 0, 1, 3, 2));
    end
    drain_with_estimates("short frames", 50, 400);

    // Send them with no gaps
    set_traffic(0, 0, 0, 0);
    for (int i = 0; i < 4; i++) begin
      send_pilot(file_frame("pshort_p8", i, 0, 1, 2, 1));
      send_pilot(file_frame("pshort_p1", i, 0, 0, 2, 1));
    end
    drain_with_estimates("short frames without gaps", 50, 400);
    wait_cycles(4);
    check_counters();
    report_pilot();
  endtask

  // Cancel on estimated extra taps in mode 3
  //
  // The profiles hold the main taps of the tau 0.5 set and no extra taps,
  // so every cancelled sample comes from the estimated extra taps.
  task automatic test_pilot_cancel();
    int differing;
    int extra;
    string codes[2] = '{"r05_2048", "c1536_z256"};
    int periods[2] = '{8, 2};

    setup_block('{codes[0], codes[1]}, '{{"ftn050", ISI_SUFFIX}, {"ftn050", ISI_SUFFIX}});
    for (int q = 0; q < 2; q++) begin
      invalidate_isi(q);
      write_extra(q, 0, 0);
      write_est(q, est_value(3, periods[q]));
      validate_isi(q);
    end
    set_traffic(20, 20, 20, 20);
    differing = 0;
    extra = 0;
    for (int i = 0; i < 3; i++) begin
      for (int p = 0; p < 2; p++) begin
        srg_frame frame;
        if (p == 1 && i == 2) continue;
        frame = file_frame({"pcancel_", codes[p]}, i, p, p, 6, 2);
        send_pilot(frame, 3);
        if (frame.exp_est[2] != 0 || frame.exp_est[3] != 0) extra++;
        if (mode_matters(frame, 2)) differing++;
      end
    end
    drain_with_estimates("cancelling on estimated extra taps");
    $display("pilot_cancel: %0d frames with nonzero estimated extra taps, %0d decode otherwise in mode 2", extra,
             differing);
    if (extra != 5) sb.fail("a frame has zero estimated extra taps");
    if (differing == 0) sb.fail("the model decodes every frame as without the estimated extra taps");
    wait_cycles(4);
    check_counters();
    report_pilot();
  endtask

  // Throughput case with a preamble of eight periods in mode 3
  task automatic test_pilot_throughput();
    measure_throughput("t10240", isi_name[1], "ptput", 5, 3, 8);
    wait_cycles(2 * EST_LAG);
    check_estimate("throughput");
  endtask
