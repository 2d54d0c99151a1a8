// Srirangam-FTN exchange code tests

`include "srg_xc_dir.svh"

  localparam int XC_LEVELS = `SRG_XCODE_LEVELS;
  localparam int XC_NEGATIVE = 1 << `SRG_XCODE_SIGN;
  localparam int XC_TOP = XC_LEVELS - 1;
  localparam int XC_MAX = `SRG_LLR_MAX;
  localparam int XC_EQ = `SRG_XC_FROM_EQ;
  localparam int XC_DEC = `SRG_XC_FROM_DEC;

  // Limit of a wait for a point in the traffic, about four times the longest seen on either build
  localparam longint XC_WAIT_CYCLES = 25000;

  // Model's counts of coded exchange writes, indexed by direction
  typedef struct {
    int saturated[2];
    int ties[2][XC_LEVELS];
    int codes[2][2*XC_LEVELS];
  } xc_counts_t;

  xc_counts_t xc_total;
  int xc_frames = 0;

  function automatic string xc_side(int direction);
    return direction == XC_EQ ? "equalizer" : "decoder";
  endfunction

  import "DPI-C" function int srg_xc_expand(
    input int direction,
    input int code
  );

  // Magnitude of level q in the model's table of a direction
  //
  // Take the levels from the model, because the tables of srg_defs.vh are
  // the design's.
  function automatic int xc_level(int direction, int q);
    return srg_xc_expand(direction, q);
  endfunction

  // Tell whether a value can lie exactly between levels q - 1 and q
  function automatic bit xc_can_tie(int direction, int q);
    return (xc_level(direction, q - 1) + xc_level(direction, q)) % 2 == 0;
  endfunction

  function automatic xc_counts_t xc_sum(xc_counts_t a, xc_counts_t b);
    xc_counts_t sum;
    for (int d = XC_EQ; d <= XC_DEC; d++) begin
      sum.saturated[d] = a.saturated[d] + b.saturated[d];
      for (int q = 0; q < XC_LEVELS; q++) sum.ties[d][q] = a.ties[d][q] + b.ties[d][q];
      for (int c = 0; c < 2 * XC_LEVELS; c++) sum.codes[d][c] = a.codes[d][c] + b.codes[d][c];
    end
    return sum;
  endfunction

  // Read the model's counts since the last clear and add them to the test's
  function automatic xc_counts_t xc_take(srg_frame frame);
    xc_counts_t counts;
    string ties[2];
    for (int d = XC_EQ; d <= XC_DEC; d++) begin
      counts.saturated[d] = srg_dpi_xc_saturated(d);
      counts.ties[d][0] = 0;
      for (int q = 1; q < XC_LEVELS; q++) counts.ties[d][q] = srg_dpi_xc_tie(d, q);
      for (int c = 0; c < 2 * XC_LEVELS; c++) counts.codes[d][c] = srg_dpi_xc_code_count(d, c);
      ties[d] = "";
      for (int q = 1; q < XC_LEVELS; q++) begin
        ties[d] = {ties[d], $sformatf("%s%0d", q == 1 ? "" : " ", counts.ties[d][q])};
        if (counts.ties[d][q] < 0) sb.fail($sformatf("%s: the model refused the tie count of level %0d", frame.name, q));
      end
      if (counts.saturated[d] < 0) sb.fail($sformatf("%s: the model refused the saturation count", frame.name));
      if (counts.codes[d][XC_NEGATIVE] != 0)
        sb.fail($sformatf("%s: the model wrote %0d negative zero codes from the %s", frame.name,
                          counts.codes[d][XC_NEGATIVE], xc_side(d)));
    end
    xc_total = xc_sum(xc_total, counts);
    xc_frames++;
    $display("xcode: %s, outer %0d: equalizer writes %0d at +/-%0d, ties %s; decoder writes %0d at +/-%0d, ties %s",
             frame.name, frame.exp_stat[`SRG_STAT_OUTER], counts.saturated[XC_EQ], XC_MAX, ties[XC_EQ],
             counts.saturated[XC_DEC], XC_MAX, ties[XC_DEC]);
    return counts;
  endfunction

  // Send a frame and take the model's counts of its exchange writes
  task automatic send_xcode(srg_frame frame, int min_passes, output xc_counts_t counts);
    srg_dpi_xc_clear();
    send_checked(frame, min_passes);
    counts = xc_take(frame);
  endtask

  // Require a value on every tie that the tables allow, in both directions
  function automatic void xc_need_ties(string what, xc_counts_t counts);
    for (int d = XC_EQ; d <= XC_DEC; d++) begin
      for (int q = 1; q < XC_LEVELS; q++) begin
        int low;
        int high;
        low = xc_level(d, q - 1);
        high = xc_level(d, q);
        if (!xc_can_tie(d, q)) begin
          $display("xcode: %s, %s writes: levels %0d and %0d (%0d and %0d) have no tie", what, xc_side(d), q - 1, q,
                   low, high);
        end else begin
          $display("xcode: %s, %s writes: tie at +/-%0d between levels %0d and %0d (%0d and %0d) written %0d times", what,
                   xc_side(d), (low + high) / 2, q - 1, q, low, high, counts.ties[d][q]);
          if (counts.ties[d][q] == 0)
            sb.fail($sformatf("%s: no %s write at the tie +/-%0d between levels %0d and %0d", what, xc_side(d),
                              (low + high) / 2, q - 1, q));
        end
      end
    end
  endfunction

  // Require values at the LLR limit and the top level written with both signs
  function automatic void xc_need_saturated(string what, xc_counts_t counts, int direction);
    $display("xcode: %s, %s writes: %0d values at +/-%0d, level %0d written %0d times positive and %0d negative", what,
             xc_side(direction), counts.saturated[direction], XC_MAX, XC_TOP, counts.codes[direction][XC_TOP],
             counts.codes[direction][XC_NEGATIVE|XC_TOP]);
    if (counts.saturated[direction] == 0)
      sb.fail($sformatf("%s: no %s write at +/-%0d", what, xc_side(direction), XC_MAX));
    if (counts.codes[direction][XC_TOP] == 0 || counts.codes[direction][XC_NEGATIVE|XC_TOP] == 0)
      sb.fail($sformatf("%s: the %s never writes level %0d with both signs", what, xc_side(direction), XC_TOP));
  endfunction

  // Print the codes written over the test
  task automatic report_xcode();
    for (int d = XC_EQ; d <= XC_DEC; d++) begin
      string line;
      line = "";
      for (int c = 0; c < 2 * XC_LEVELS; c++) begin
        if (c == XC_NEGATIVE) continue;
        line = {line, $sformatf(" %s%0d:%0d", c >= XC_NEGATIVE ? "-" : "+", c % XC_LEVELS, xc_total.codes[d][c])};
      end
      $display("xcode: %0d frames, %s codes written in the model:%s", xc_frames, xc_side(d), line);
    end
    if (xc_frames == 0) sb.fail("no frame was counted");
  endtask

  // Window layout of a frame's code, with the shapes the window tests need
  function automatic bit [3:0] xc_shape(srg_frame frame);
    shape_t shape;
    bit [3:0] seen;
    shape = code_shape(frame.code);
    $display("xcode: %s, %0d symbols, %0d windows, %0d on engine 0 and %0d on engine 1, last window %0d symbols",
             frame.name, frame.code.samples(), shape.windows, shape.engine0, shape.engine1, shape.last);
    seen = '0;
    seen[0] = shape.windows == 1 && shape.last == 128;
    seen[1] = shape.windows == 2 && shape.last == 128;
    seen[2] = shape.windows == 2 && shape.last < 128;
    seen[3] = shape.engine0 >= 3 && shape.engine1 >= 3;
    return seen;
  endfunction

  // Saturated exchange values from high-SNR frames and from samples at the rails
  //
  // The high-SNR frames run one LDPC iteration a pass, so some of them need
  // a second pass and the decoder writes saturated values too.
  task automatic test_xcode_saturated();
    xc_counts_t counts;
    xc_counts_t high;
    xc_counts_t rails;
    int later;

    setup_block('{"r05_2048", "c640_z160"}, '{isi_name[0], isi_name[2]});
    set_traffic(20, 20, 20, 20);
    later = 0;
    for (int i = 0; i < 4; i++) begin
      srg_frame frame;
      frame = file_frame("xcode_sat_high", i, 0, 0, 4, 1);
      send_xcode(frame, 1, counts);
      if (counts.saturated[XC_EQ] == 0) sb.fail($sformatf("%s: no equalizer write at +/-%0d", frame.name, XC_MAX));
      if (frame.exp_stat[`SRG_STAT_OUTER] > 1) later++;
      high = xc_sum(high, counts);
    end
    $display("xcode_saturated: %0d of 4 high-SNR frames run a second pass", later);
    xc_need_saturated("high SNR", high, XC_EQ);
    xc_need_saturated("high SNR", high, XC_DEC);

    // Drive the samples to the rails at noise scale 255, each set on its own channel
    for (int i = 0; i < 2; i++) begin
      srg_frame frame;
      frame = file_frame("xcode_rails_r05_2048", i, 0, 0, 4, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_xcode(frame, 2, counts);
      if (counts.saturated[XC_EQ] == 0) sb.fail($sformatf("%s: no equalizer write at +/-%0d", frame.name, XC_MAX));
      rails = xc_sum(rails, counts);
      frame = file_frame("xcode_rails_c640_z160", i, 1, 1, 4, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_xcode(frame, 2, counts);
      if (counts.saturated[XC_EQ] == 0) sb.fail($sformatf("%s: no equalizer write at +/-%0d", frame.name, XC_MAX));
      rails = xc_sum(rails, counts);
    end
    xc_need_saturated("rails", rails, XC_EQ);
    xc_need_saturated("rails", rails, XC_DEC);
    wait_done();
    wait_cycles(4);
    check_counters();
    report_xcode();
  endtask

  // Values on every tie of both tables
  task automatic test_xcode_ties();
    xc_counts_t counts;
    xc_counts_t ties;

    setup_block('{"r05_2048"}, '{isi_name[1]});
    set_traffic(20, 20, 20, 20);
    for (int i = 0; i < 2; i++) begin
      send_xcode(file_frame("xcode_ties", i, 0, 0, 4, 1), 2, counts);
      ties = xc_sum(ties, counts);
    end
    xc_need_ties("ties", ties);
    wait_done();
    wait_cycles(4);
    check_counters();
    report_xcode();
  endtask

  // Frames of one window, two windows and four windows an engine, several passes each
  //
  // The codes alternate, so each context takes a frame of another size than
  // the one before it. A long frame must also stop early after its coded
  // passes.
  task automatic test_xcode_windows();
    string codes[4] = '{"r05_2048", "c256_z64", "c512_z128", "c480_z160"};
    xc_counts_t counts;
    bit [3:0] seen;
    int stops;

    setup_block('{codes[0], codes[1], codes[2], codes[3]}, '{isi_name[0]});
    set_traffic(20, 20, 20, 20);
    seen = '0;
    stops = 0;
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 4; p++) begin
        srg_frame frame;
        frame = file_frame({"xcode_win_", codes[p]}, i, p, 0, 6, 2);
        seen |= xc_shape(frame);
        send_xcode(frame, 3, counts);
        if (p == 0 && frame.exp_stat[`SRG_STAT_CONVERGED]
            && int'(frame.exp_stat[`SRG_STAT_OUTER]) < int'(frame.desc[`SRG_DESC_OUTER]) + 1)
          stops++;
      end
    end
    wait_done();
    if (seen != '1)
      sb.fail($sformatf("window shapes missing (bits: one, two full, two partial, three an engine): %04b", seen));
    if (stops == 0) sb.fail("no r05_2048 frame converges before its last pass in the model");
    wait_cycles(4);
    check_counters();
    report_xcode();
  endtask

  // Cancel from coded a-priori values on passes 2 to 4, over every window shape
  task automatic test_xcode_cancel();
    string codes[4] = '{"c256_z64", "c512_z128", "r05_2048", "c1536_z256"};
    xc_counts_t counts;
    bit [3:0] seen;

    setup_block('{codes[0], codes[1], codes[2], codes[3]}, '{xtaps_name});
    set_traffic(20, 20, 20, 20);
    seen = '0;
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 4; p++) begin
        srg_frame frame;
        frame = file_frame({"xcode_cancel_", codes[p]}, i, p, 0, 6, 2);
        seen |= xc_shape(frame);
        srg_dpi_xc_clear();
        send_cancel(frame, 4);
        counts = xc_take(frame);
      end
    end
    wait_done();
    if (seen != 4'b1011)
      sb.fail($sformatf("window shapes missing (bits: one, two full, two partial, three an engine): %04b", seen));
    wait_cycles(4);
    check_counters();
    report_cancel();
    report_xcode();
  endtask

  // Estimate the channel in mode 3 and cancel with the estimated extra taps
  //
  // The profiles hold the main taps of the tau 0.5 set and no extra taps,
  // so every cancelled sample comes from the estimate.
  task automatic test_xcode_pilot();
    string codes[2] = '{"r05_2048", "c512_z128"};
    int periods[2] = '{8, 2};
    xc_counts_t counts;
    int differing;
    int extra;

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
    for (int i = 0; i < 2; i++) begin
      for (int p = 0; p < 2; p++) begin
        srg_frame frame;
        frame = file_frame({"xcode_pilot_", codes[p]}, i, p, p, 6, 2);
        srg_dpi_xc_clear();
        send_pilot(frame, 4);
        counts = xc_take(frame);
        if (frame.exp_est[2] != 0 || frame.exp_est[3] != 0) extra++;
        if (mode_matters(frame, 2)) differing++;
      end
    end
    drain_with_estimates("mode 3 with coded exchange");
    $display("xcode_pilot: %0d of 4 frames with nonzero estimated extra taps, %0d decode otherwise in mode 2", extra,
             differing);
    if (extra != 4) sb.fail("a frame has zero estimated extra taps");
    if (differing == 0) sb.fail("the model decodes every frame as without the estimated extra taps");
    wait_cycles(4);
    check_counters();
    report_pilot();
    report_xcode();
  endtask

  // Wait until three equalizer passes follow a pass count and a frame is admitted
  //
  // With drained set, the samples sent so far must also be taken.
  task automatic xc_wait_passes(string what, int passes, srg_frame frame, bit drained);
    `TB_WAIT_UNTIL(eq_passes >= passes + 3 && frame.admit_cycle >= 0 && !(drained && sym_q.size() != 0),
                   XC_WAIT_CYCLES, what,
                   $sformatf("%0d of 3 equalizer passes, %s %s, %0d samples queued", eq_passes - passes, frame.name,
                             frame.admit_cycle < 0 ? "not admitted" : "admitted", sym_q.size()))
  endtask

  // Abort with frames in both contexts, then decode new frames in them
  //
  // Each context holds codes of both directions when the abort comes, and
  // the new frames must start from zero a-priori values.
  task automatic test_xcode_abort();
    srg_frame older;
    srg_frame younger;
    srg_frame filling;
    xc_counts_t counts;
    int passes;
    int half;

    setup_block('{"r05_2048", "c512_z128"}, '{isi_name[1], xtaps_name});
    set_traffic(10, 0, 0, 0);

    // Abort once the younger frame has finished a pass and the older two
    passes = eq_passes;
    older = file_frame("xcode_abort_r05_2048", 0, 0, 0, 8, 4);
    younger = file_frame("xcode_abort_r05_2048", 1, 0, 0, 8, 4);
    send_xcode(older, 8, counts);
    send_xcode(younger, 8, counts);
    xc_wait_passes("abort in both contexts", passes, younger, 0);
    wait_cycles(100);
    if (older.first_valid_cycle >= 0 || younger.first_valid_cycle >= 0)
      sb.fail("a frame reached the output before the abort");
    $display("[%0d] aborting frames %0d and %0d after %0d equalizer passes", cycle, older.id, younger.id,
             eq_passes - passes);
    abort_frames();
    send_xcode(file_frame("xcode_abort_r05_2048", 2, 0, 0, 4, 2), 4, counts);
    send_xcode(file_frame("xcode_abort_r05_2048", 3, 0, 0, 4, 2), 4, counts);
    wait_done("abort in both contexts");

    // Abort two cancelling frames with a third filling
    passes = eq_passes;
    older = file_frame("xcode_abort_c512_z128", 0, 1, 1, 8, 4);
    younger = file_frame("xcode_abort_c512_z128", 1, 1, 1, 8, 4);
    filling = file_frame("xcode_abort_c512_z128", 2, 1, 1, 8, 4);
    send_xcode(older, 8, counts);
    send_xcode(younger, 8, counts);
    srg_dpi_xc_clear();
    send_desc(filling);
    counts = xc_take(filling);
    half = filling.sample.size() / 2;
    send_samples(filling, 0, half);
    xc_wait_passes("abort of cancelling frames", passes, filling, 1);
    wait_cycles(50);
    if (older.first_valid_cycle >= 0 || younger.first_valid_cycle >= 0)
      sb.fail("a cancelling frame reached the output before the abort");
    $display("[%0d] aborting frames %0d and %0d with frame %0d filling", cycle, older.id, younger.id, filling.id);
    abort_frames();
    send_samples(filling, half);
    send_xcode(file_frame("xcode_abort_c512_z128", 3, 1, 1, 4, 2), 4, counts);
    send_xcode(file_frame("xcode_abort_r05_2048", 4, 0, 0, 4, 2), 4, counts);
    wait_done("abort of cancelling frames");
    wait_cycles(4);
    check_counters();
    if (sb.cnt_aborted != 5) sb.fail($sformatf("%0d frames aborted, expected 5", sb.cnt_aborted));
    report_xcode();
  endtask
