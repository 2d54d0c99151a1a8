// Srirangam-FTN tap estimation tests: rejections, aborts, reset and registers

  // Name the tap sets of the estimation tests
  string pilot_rot_name = {"ftn080_rot", ISI_SUFFIX};
  string pilot_plain_name = {"ftn070", ISI_SUFFIX};

  // Pilot sequence without perfect periodic autocorrelation, as built by --seq
  localparam bit [31:0] PILOT_SEQ_MIXED = 32'h0123_ABCD;

  // Check that a frame of a preamble set holds P + S samples
  function automatic void check_preamble_frame(srg_frame frame);
    if (frame.pilot_len == 0) begin
      sb.fail($sformatf("%s: its ISI profile sends no preamble", frame.name));
    end else if (frame.sample.size() != frame.pilot_len + frame.code.samples() && frame.exp_result == 0) begin
      sb.fail($sformatf("%s: %0d samples, expected a preamble of %0d and %0d data samples", frame.name,
                        frame.sample.size(), frame.pilot_len, frame.code.samples()));
    end
  endfunction

  // Cut a frame's samples to a count, the last of them with tlast
  function automatic void keep_samples(srg_frame frame, int count);
    while (frame.sample.size() > count) void'(frame.sample.pop_back());
  endfunction

  // Wait until a frame's last pilot sample has been taken
  task automatic wait_pilot_done(srg_frame frame);
    `TB_WAIT_UNTIL(frame.pilot_done_cycle >= 0, WAIT_SHORT_CYCLES,
                   $sformatf("the last pilot sample of frame %0d tag %04h", frame.id, frame.tag()),
                   $sformatf("%s, %s", frame_state(frame), traffic_state()))
  endtask

  // Wait until every queued sample has been taken
  task automatic wait_samples_taken();
    `TB_WAIT_UNTIL(sym_q.size() == 0 && !sym_tvalid, WAIT_SHORT_CYCLES, "every queued sample taken",
                   $sformatf("sym_tvalid %0d, %s", sym_tvalid, traffic_state()))
  endtask

  // Whether the model decodes a frame the same with the taps of another frame's estimate
  //
  // A stray write of that estimate into the frame's taps can only be seen
  // when the outcome changes, so the tests require that it does.
  function automatic bit same_with_estimate(srg_frame frame, srg_frame source);
    int k32;
    bit [31:0] extra_lo;
    bit [31:0] extra_hi;
    extra_lo = source.isi.est_mode() == 3 ? source.exp_est[2] : frame.isi.extra_lo;
    extra_hi = source.isi.est_mode() == 3 ? source.exp_est[3] : frame.isi.extra_hi;
    srg_dpi_frame_begin();
    srg_dpi_code_hdr(int'(frame.code.hdr));
    foreach (frame.code.ent[e]) srg_dpi_code_ent(e, int'(frame.code.ent[e]));
    srg_dpi_taps(int'(source.exp_est[0]), int'(source.exp_est[1]));
    srg_dpi_extra_taps(int'(extra_lo), int'(extra_hi));
    srg_dpi_desc(longint'(frame.desc));
    srg_dpi_est_ctrl(int'(frame.isi.est), int'(frame.seq));
    foreach (frame.sample[i]) srg_dpi_sample(int'(frame.sample[i]));
    k32 = srg_dpi_frame_run();
    if (k32 != frame.exp_bits.size() || 64'(srg_dpi_status()) != frame.exp_stat) return 0;
    for (int w = 0; w < k32; w++) if (32'(srg_dpi_bits_word(w)) != frame.exp_bits[w]) return 0;
    return 1;
  endfunction

  // Fill the three slots with A, B and C, keep D's descriptor waiting, then
  // send the samples of all four with B's preamble right after A's tlast
  //
  // A's estimate is read while B's preamble runs, so B must have a long one.
  task automatic slots_round(string what, srg_frame a, srg_frame b, srg_frame c, srg_frame d);
    bit [31:0] status;

    $display("[%0d] pilot_slots: %s", cycle, what);
    send_desc(a);
    send_desc(b);
    send_desc(c);
    send_desc(d);
    check_preamble_frame(b);
    if (a.est_published && same_with_estimate(d, a))
      sb.fail($sformatf("%s: frame %0d decodes the same with the estimate of frame %0d", what, d.id, a.id));

    // Hold D while the slots are full
    wait_admitted(c);
    wait_cycles(20);
    if (d.admit_cycle >= 0) sb.fail($sformatf("%s: descriptor of frame %0d taken with three frames in the slots", what, d.id));
    apb_read(`SRG_REG_STATUS, status);
    if (status[6:4] != 3'b111) sb.fail($sformatf("%s: STATUS %08h with three frames admitted", what, status));

    // Send the samples and read A's estimate during B's preamble
    send_samples(a);
    send_samples(b);
    send_samples(c);
    send_samples(d);
    if (a.est_published) begin
      wait_pilot_done(a);
      wait_cycles(EST_LAG + 1);
      check_estimate({what, ", during the next preamble"});
      if (b.pilot_done_cycle >= 0 && b.pilot_done_cycle <= apb_done_cycle)
        sb.fail($sformatf("%s: the next preamble ended before its estimate check", what));
    end
    wait_done(what);

    $display("pilot_slots: %s: A's tlast at cycle %0d, last pilot at cycle %0d, B's first sample at cycle %0d, D admitted at cycle %0d",
             what, a.last_sample_cycle, a.pilot_done_cycle, b.first_sample_cycle, d.admit_cycle);
    if (b.first_sample_cycle != a.last_sample_cycle + 1)
      sb.fail($sformatf("%s: B's preamble began %0d cycles after A's tlast, not in the next cycle", what,
                        b.first_sample_cycle - a.last_sample_cycle));
    if (d.admit_cycle <= a.last_sample_cycle)
      sb.fail($sformatf("%s: D admitted before A's tlast", what));
    check_estimate({what, ", after the frames"});
  endtask

  // End A early while the slots are full and D's descriptor waits
  task automatic test_pilot_slots();
    srg_frame a;
    int p;
    setup_block('{"c256_z64"}, '{pilot_rot_name, pilot_plain_name, xtaps_name});
    set_est(0, 2, 1);
    set_est(2, 3, 8);
    set_traffic(0, 0, 0, 0);

    // tlast on A's first data sample, in mode 2 and in mode 3
    a = file_frame("perr_rot_p1", 0, 0, 0, 2, 2);
    p = isi_prof[0].pilot_len();
    keep_samples(a, p + 1);
    slots_round("tlast on the first data sample, mode 2", a, file_frame("perr_x_p8", 0, 0, 2, 3, 2),
                file_frame("perr_plain", 0, 0, 1, 2, 2), file_frame("perr_plain", 1, 0, 1, 2, 2));
    set_est(0, 3, 1);
    a = file_frame("perr_rot_p1", 1, 0, 0, 2, 2);
    keep_samples(a, p + 1);
    slots_round("tlast on the first data sample, mode 3", a, file_frame("perr_x_p8", 1, 0, 2, 3, 2),
                file_frame("perr_plain", 2, 0, 1, 2, 2), file_frame("perr_plain", 3, 0, 1, 2, 2));

    // tlast on A's last pilot sample
    set_est(0, 2, 1);
    a = file_frame("perr_rot_p1", 2, 0, 0, 2, 2);
    keep_samples(a, p);
    slots_round("tlast on the last pilot", a, file_frame("perr_x_p8", 2, 0, 2, 3, 2),
                file_frame("perr_plain", 4, 0, 1, 2, 2), file_frame("perr_plain", 5, 0, 1, 2, 2));

    // tlast inside A's preamble, which publishes nothing
    a = file_frame("perr_rot_p1", 3, 0, 0, 2, 2);
    keep_samples(a, p / 2);
    slots_round("tlast inside the preamble", a, file_frame("perr_x_p8", 3, 0, 2, 3, 2),
                file_frame("perr_plain", 6, 0, 1, 2, 2), file_frame("perr_plain", 7, 0, 1, 2, 2));

    wait_cycles(4);
    check_counters();
  endtask

  // Results 4, 1 and 2 on frames that carry a preamble
  task automatic test_pilot_reject();
    srg_frame frame;
    int good;
    setup_block('{"c256_z64"}, '{pilot_rot_name, pilot_plain_name});
    set_est(0, 2, 4);
    write_est(3, est_value(2, 4));
    set_traffic(20, 20, 20, 20);
    good = 0;

    // Leave out tlast at sample P + S, by one and by a whole frame
    frame = file_frame("perr_rot_p4", good++, 0, 0, 2, 2);
    random_samples(frame, 1);
    send_frame(frame);
    send_frame(file_frame("perr_rot_p4", good++, 0, 0, 2, 2));
    frame = file_frame("perr_rot_p4", good++, 0, 0, 2, 2);
    random_samples(frame, frame.sample.size());
    send_frame(frame);
    wait_done("long frames");
    check_estimate("after the long frames");

    // Name an invalid code profile, an invalid ISI profile with ESTIMATE set, and both
    send_frame(file_frame("perr_rot_p4", good++, 3, 0, 2, 2));
    send_frame(file_frame("perr_rot_p4", good++, 0, 3, 2, 2));
    send_frame(file_frame("perr_rot_p4", good++, 3, 3, 2, 2));
    wait_done("bad profiles");
    check_estimate("after the bad profiles");

    // Decode with a preamble again
    send_frame(file_frame("perr_rot_p4", good++, 0, 0, 2, 2));
    send_frame(file_frame("perr_plain", 0, 0, 1, 2, 2));
    wait_done("good frames");
    check_estimate("after the good frames");
    wait_cycles(4);
    check_counters();
    if (sb.cnt_rejected != 5) sb.fail($sformatf("%0d frames rejected, expected 5", sb.cnt_rejected));
  endtask

  // Compare the aborted frames with the count that the stimulus gives
  function automatic void check_aborts(int expected, string what);
    $display("[%0d] %s: %0d frames aborted, expected %0d", cycle, what, sb.cnt_aborted, expected);
    if (sb.cnt_aborted != expected)
      sb.fail($sformatf("%s: %0d frames aborted, expected %0d", what, sb.cnt_aborted, expected));
  endfunction

  // Abort in mid-preamble, and at every cycle around the last pilot sample
  task automatic test_pilot_abort();
    srg_frame frame;
    srg_frame behind;
    int offsets[int];
    int lowest;
    int highest;
    int p;
    int expected_aborts;
    setup_block('{"c256_z64"}, '{pilot_rot_name, pilot_rot_name});
    set_est(0, 2, 8);
    set_est(1, 3, 2);
    lowest = EST_LAG;
    highest = 0;
    set_traffic(0, 0, 10, 10);

    // Abort with half of a preamble taken, a frame behind it waiting for samples
    frame = file_frame("perr_rot_p8", 0, 0, 0, 2, 2);
    behind = file_frame("perr_rot_p8", 1, 0, 0, 2, 2);
    send_desc(frame);
    send_desc(behind);
    p = frame.pilot_len;
    send_samples(frame, 0, p / 2);
    wait_admitted(behind);
    wait_samples_taken();
    wait_cycles(10);
    abort_frames();

    // Expect both frames to abort, the one in its preamble and the one behind it without samples
    expected_aborts = 2;
    send_samples(frame, p / 2);
    send_samples(behind);
    send_frame(file_frame("perr_rot_p8", 2, 0, 0, 2, 2));
    wait_done("abort in mid-preamble");
    check_aborts(expected_aborts, "abort in mid-preamble");
    check_estimate("after the abort in mid-preamble");

    // Complete the abort write from a cycle before the last pilot to two cycles past EST_LAG
    //
    // The last pilot sample is queued at a falling edge, away from the
    // edge at which the source and the APB tasks act, so its cycle does not
    // depend on the order in which the simulator runs them.
    for (int shift = -2; shift <= EST_LAG + 1; shift++) begin
      int offset;
      frame = file_frame("perr_rot_p2", shift + 2, 0, 1, 2, 2);
      send_desc(frame);
      p = frame.pilot_len;
      send_samples(frame, 0, p - 1);
      wait_admitted(frame);
      wait_samples_taken();
      wait_cycles(8);
      fork
        begin
          wait_cycles(shift > 0 ? shift : 0);
          abort_frames();
        end
        begin
          wait_cycles(shift < 0 ? -shift : 0);
          @(negedge clk);
          send_samples(frame, p - 1);
        end
      join

      // Expect the frame to abort, as it is admitted and still owed most of its data samples
      if (frame.last_sample_cycle >= 0)
        sb.fail($sformatf("frame %0d took its last sample before the abort at shift %0d", frame.id, shift));
      expected_aborts++;
      wait_pilot_done(frame);
      offset = int'(sb.last_abort_cycle - frame.pilot_done_cycle);
      offsets[offset]++;
      if (offset < lowest) lowest = offset;
      if (offset > highest) highest = offset;
      $display("[%0d] pilot_abort: abort completed %0d cycles after the last pilot sample of frame %0d", cycle, offset,
               frame.id);
      send_frame(file_frame("perr_rot_p2", EST_LAG + 6 + shift, 0, 1, 2, 2));
      wait_done($sformatf("abort at offset %0d", offset));
      check_aborts(expected_aborts, $sformatf("abort at offset %0d", offset));
      check_estimate($sformatf("after the abort at offset %0d", offset));
    end

    // Check that the sweep reached every offset of the table and one on each side
    //
    // An abort that completes in the cycle before the last pilot holds the
    // sample back a cycle, so offset -1 is not reached, and -2 stands for
    // an abort before the last pilot.
    for (int offset = 0; offset <= EST_LAG; offset++)
      if (!offsets.exists(offset)) sb.fail($sformatf("no abort completed %0d cycles after the last pilot", offset));
    if (lowest >= 0) sb.fail("no abort completed before the last pilot");
    if (highest <= EST_LAG) sb.fail($sformatf("no abort completed after %0d cycles", EST_LAG));
    wait_cycles(4);
    check_counters();
  endtask

  // Check the reset values of the estimation registers
  task automatic check_estimation_reset(string what);
    for (int i = 0; i < 5; i++) apb_check(est_word_addr(i), 0, '1, $sformatf("estimate word %0d %s", i, what));
    apb_check(`SRG_REG_EST_COUNT, 0, '1, {"EST_COUNT ", what});
    apb_check(`SRG_REG_PILOT_SEQ, `SRG_PILOT_SEQ_RESET, '1, {"PILOT_SEQ ", what});
    for (int q = 0; q < 4; q++) apb_check(est_ctrl_addr(q), 0, '1, $sformatf("ISI_EST[%0d] %s", q, what));
  endtask

  // Release reset with an APB write of CTRL and a descriptor offered in the first cycle after it
  task automatic release_with_offers();
    srg_frame frame;
    longint release_cycle;
    apb_busy = 1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= `SRG_REG_CTRL;
    pwdata <= 32'h1;
    frame = file_frame("perr_rot_p8", 4, 0, 0, 2, 2);
    send_frame(frame);
    sources_off = 0;
    sources_on_cycle = cycle + 1;
    @(posedge clk);
    rst_n <= 1'b1;
    penable <= 1'b1;
    release_cycle = cycle + 1;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (cycle > release_cycle + 1000) begin
        sb.fail("APB write after reset never completed");
        break;
      end
    end
    if (cycle <= release_cycle) sb.fail("APB access completed in the first cycle after reset");
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 0;
    ctrl_shadow = 32'h1;
    $display("[%0d] APB write offered at release completed %0d cycles later", cycle, cycle - release_cycle);
    wait_admitted(frame);
    if (frame.admit_cycle <= release_cycle) sb.fail("descriptor accepted in the first cycle after reset");
    $display("[%0d] descriptor offered at release admitted %0d cycles later", cycle, frame.admit_cycle - release_cycle);
    wait_done("frame after reset");
  endtask

  // Restore the profiles that reset left invalid
  task automatic revalidate_after_reset();
    validate_code(0);
    set_est(0, 2, 8);
  endtask

  // Reset in mid-preamble and just after a last pilot sample
  task automatic test_pilot_reset();
    srg_frame frame;
    longint reset_cycle;
    int reset_offsets[int];
    setup_block('{"c256_z64"}, '{pilot_rot_name});
    set_est(0, 2, 8);
    write_est(2, est_value(3, 4));
    write_est(3, est_value(1, 1));
    set_traffic(10, 10, 10, 10);

    // Publish an estimate and set PILOT_SEQ, so that reset has values to clear
    send_frame(file_frame("perr_rot_p8", 0, 0, 0, 2, 2));
    wait_done("frame before reset");
    check_estimate("before reset");
    write_pilot_seq(PILOT_SEQ_MIXED);

    // Reset with half of a preamble taken
    frame = file_frame("perr_rot_p8", 1, 0, 0, 2, 2);
    send_desc(frame);
    send_samples(frame, 0, frame.pilot_len / 2);
    wait_samples_taken();
    wait_cycles(3);
    $display("[%0d] reset in mid-preamble", cycle);
    set_traffic(0, 0, 10, 10);
    enter_reset();
    wait_cycles(5);
    release_with_offers();
    check_estimation_reset("after a reset in mid-preamble");

    // Decode with a preamble after reset
    revalidate_after_reset();
    set_traffic(10, 10, 10, 10);
    send_frame(file_frame("perr_rot_p8", 2, 0, 0, 2, 2));
    wait_done("frame after reset");
    check_estimate("after reset");

    // Reset one to three cycles after a last pilot sample, while its estimate is rounded
    //
    // The last pilot and the reset are driven at falling edges, so their
    // cycles do not depend on the order of the processes at a rising edge.
    // Reset in the cycle of the last pilot would hold it back, because the
    // ready outputs follow rst_n at once.
    set_traffic(0, 0, 0, 0);
    for (int delay = 2; delay <= 4; delay++) begin
      frame = file_frame("perr_rot_p8", delay + 1, 0, 0, 2, 2);
      send_desc(frame);
      send_samples(frame, 0, frame.pilot_len - 1);
      wait_admitted(frame);
      wait_samples_taken();
      wait_cycles(5);
      @(negedge clk);
      send_samples(frame, frame.pilot_len - 1);
      repeat (delay) @(negedge clk);
      rst_n = 1'b0;
      reset_cycle = cycle;
      enter_reset();
      wait_cycles(3);
      rst_n <= 1'b1;
      sources_off = 0;
      @(posedge clk);
      if (frame.pilot_done_cycle < 0) begin
        sb.fail("the last pilot sample was not taken before reset");
      end else begin
        $display("[%0d] reset from %0d cycles after the last pilot sample", cycle, reset_cycle - frame.pilot_done_cycle);
        reset_offsets[int'(reset_cycle - frame.pilot_done_cycle)]++;
      end
      wait_cycles(20);
      check_estimation_reset($sformatf("after a reset %0d cycles after the last pilot", reset_cycle - frame.pilot_done_cycle));
      revalidate_after_reset();
      set_ctrl(1, 0);
    end
    for (int offset = 1; offset <= 2; offset++)
      if (!reset_offsets.exists(offset)) sb.fail($sformatf("no reset %0d cycles after the last pilot", offset));

    // Decode with a preamble once more
    send_frame(file_frame("perr_rot_p8", 6, 0, 0, 2, 2));
    wait_done("last frame");
    check_estimate("at the end");
    wait_cycles(4);
    check_counters();
  endtask

  // Offer a descriptor in the cycle in which a PILOT_SEQ write completes
  //
  // The frame takes the sequence that was in place before the write when it
  // is accepted in that cycle, and the new one when later. The expectation
  // is made again at acceptance from the cycle.
  task automatic seq_race(srg_frame frame, bit [31:0] value);
    race_seq = 1;
    race_seq_value = value;
    race_frame = frame;
    race_frame.seq = pilot_seq;
    race_frame.expect_outcome(code_valid[frame.code_id()], isi_valid[frame.isi_id()]);
    race_desc <= race_frame.desc;
    race_requests <= race_requests + 1;
    write_pilot_seq(value);
    wait_admitted(race_frame);
    $display("[%0d] frame %0d admitted %0d cycles after the PILOT_SEQ write completed, with sequence %08h", cycle,
             race_frame.id, race_frame.admit_cycle - pilot_seq_cycle, race_frame.seq);
    if (race_frame.admit_cycle != pilot_seq_cycle)
      sb.fail("descriptor offered with the PILOT_SEQ write was not accepted in its completion cycle");
    race_seq = 0;
  endtask

  // ISI_EST of a valid profile, PILOT_SEQ writes with frames admitted, and a
  // sequence without perfect autocorrelation
  task automatic test_pilot_regs();
    srg_frame frame[$];
    setup_block('{"c256_z64"}, '{pilot_rot_name, pilot_plain_name, pilot_rot_name});
    set_est(0, 2, 4);
    set_est(2, 3, 4);
    set_traffic(10, 0, 10, 10);

    // Refuse writes to ISI_EST of a valid profile
    write_est(0, est_value(3, 8));
    write_est(0, 0);
    write_est(0, 32'hFFFF_FFFF);
    write_est(1, est_value(2, 1));
    send_frame(file_frame("perr_rot_p4", 0, 0, 0, 2, 2));
    send_frame(file_frame("perr_plain", 0, 0, 1, 2, 2));
    wait_done("after refused ISI_EST writes");
    check_estimate("after refused ISI_EST writes");

    // Admit two frames on the reset sequence, then write another
    frame.push_back(file_frame("perr_rot_p4", 1, 0, 0, 2, 2));
    frame.push_back(file_frame("perr_rot_p4", 2, 0, 2, 2, 2));
    send_desc(frame[0]);
    send_desc(frame[1]);
    wait_admitted(frame[1]);
    write_pilot_seq(PILOT_SEQ_MIXED);
    frame.push_back(file_frame("perr_seq", 0, 0, 0, 2, 2));
    frame.push_back(file_frame("perr_seq", 1, 0, 2, 2, 2));
    send_desc(frame[2]);
    send_desc(frame[3]);

    // Send the samples one frame at a time and read each estimate
    foreach (frame[i]) begin
      send_samples(frame[i]);
      wait_pilot_done(frame[i]);
      wait_samples_taken();
      wait_cycles(EST_LAG + 1);
      check_estimate($sformatf("of frame %0d, sequence %08h", frame[i].id, frame[i].seq));
    end
    wait_done("frames across a PILOT_SEQ write");

    // A descriptor taken in the cycle a write completes keeps the old sequence
    frame.push_back(file_frame("perr_seq", 2, 0, 0, 2, 2));
    seq_race(frame[4], `SRG_PILOT_SEQ_RESET);
    send_samples(frame[4]);
    wait_pilot_done(frame[4]);
    wait_samples_taken();
    wait_cycles(EST_LAG + 1);
    check_estimate($sformatf("of frame %0d, sequence %08h", frame[4].id, frame[4].seq));
    wait_done("frame taken with a PILOT_SEQ write");
    if (frame[0].seq != `SRG_PILOT_SEQ_RESET || frame[2].seq != PILOT_SEQ_MIXED || frame[4].seq != PILOT_SEQ_MIXED)
      sb.fail("testbench: frames did not take the sequences the test intends");

    // Decode on the reset sequence again
    send_frame(file_frame("perr_rot_p4", 3, 0, 0, 2, 2));
    wait_done("after the sequence is back");
    check_estimate("at the end");
    apb_check(`SRG_REG_PILOT_SEQ, `SRG_PILOT_SEQ_RESET, '1, "PILOT_SEQ");
    wait_cycles(4);
    check_counters();
  endtask

  // Estimates that saturate: inputs at the rails and noise scale 255
  task automatic test_pilot_sat();
    int saturated;
    setup_block('{"c256_z64", "c640_z160"}, '{isi_name[0], isi_name[0]});
    set_est(0, 2, 2);
    set_est(1, 3, 8);
    set_traffic(10, 10, 10, 10);
    saturated = 0;
    for (int i = 0; i < 4; i++) begin
      srg_frame frame;
      frame = i % 2 == 0 ? file_frame("perr_rails_p2", i / 2, 0, 0, 2, 2) : file_frame("perr_rails_p8", i / 2, 1, 1, 2, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_frame(frame);
      check_preamble_frame(frame);
      if (!frame.exp_est[4][`SRG_EST_INFO_SAT]) sb.fail($sformatf("%s: the model's estimate does not saturate", frame.name));
      else saturated++;
      wait_pilot_done(frame);
      wait_cycles(EST_LAG + 1);
      check_estimate($sformatf("of %s", frame.name));
    end
    wait_done();
    check_estimate("at the end");
    wait_cycles(4);
    check_counters();
    $display("pilot_sat: %0d saturated estimates", saturated);
  endtask
