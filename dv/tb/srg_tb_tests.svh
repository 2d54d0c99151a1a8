// Srirangam-FTN top-level tests

  // Pick the ISI profiles of the build
`ifdef SRG_REDUCED
  string isi_name[4] = '{"ftn080_m2", "ftn070_m2", "ftn060_m2", "ftn080_rot_m2"};
`else
  string isi_name[4] = '{"ftn080_m3", "ftn070_m3", "ftn060_m3", "ftn080_rot_m3"};
`endif

  // Send frames of a generated set on one profile pair
  task automatic send_set(string prefix, int count, int code_id, int isi_id, int outer, int inner,
                          int first = 0);
    for (int i = first; i < first + count; i++) send_frame(file_frame(prefix, i, code_id, isi_id, outer, inner));
  endtask

  // Set gaps on the inputs and stalls on the outputs, in percent
  task automatic set_traffic(int sym_gap, int desc_gap, int bits_stall, int stat_stall);
    sym_gap_pct = sym_gap;
    desc_gap_pct = desc_gap;
    bits_stall_pct = bits_stall;
    stat_stall_pct = stat_stall;
  endtask

  task automatic test_smoke();
    setup_block('{"c256_z64"}, '{isi_name[0]});
    send_set("smoke", 1, 0, 0, 2, 2);
    wait_done();
    wait_cycles(4);
    check_counters();
  endtask

  task automatic test_main();
    setup_block('{"t10240", "r05_8192"}, '{isi_name[0], isi_name[1]});
    set_traffic(40, 50, 30, 40);
    desc_reserved_noise = 1;
    for (int i = 0; i < 3; i++) begin
      send_set("main_t10240", 1, 0, 0, 3, 2, i);
      send_set("main_r05_8192", 1, 1, 1, 3, 2, i);
    end
    wait_done();
    wait_cycles(4);
    check_counters();
  endtask

  // Send every rejection reason, each followed by a good frame
  task automatic test_reject();
    srg_frame frame;
    int good;
    int samples;
    setup_block('{"c640_z160"}, '{isi_name[0]});
    set_traffic(20, 30, 20, 20);
    desc_reserved_noise = 1;
    samples = code_prof[0].samples();
    good = 0;

    // Name invalid profiles
    frame = new_frame("bad code", 2, 0, 40, 1, 1);
    random_samples(frame, 77);
    send_frame(frame);
    send_set("reject_good", 1, 0, 0, 2, 2, good++);
    frame = new_frame("bad isi", 0, 3, 40, 1, 1);
    random_samples(frame, samples);
    send_frame(frame);
    send_set("reject_good", 1, 0, 0, 2, 2, good++);
    frame = new_frame("bad code and isi", 2, 3, 40, 1, 1);
    random_samples(frame, 5);
    send_frame(frame);

    // End frames early
    frame = new_frame("short", 0, 0, 40, 1, 1);
    random_samples(frame, samples / 2);
    send_frame(frame);
    send_set("reject_good", 1, 0, 0, 2, 2, good++);
    frame = new_frame("short by one", 0, 0, 40, 1, 1);
    random_samples(frame, samples - 1);
    send_frame(frame);
    frame = new_frame("one sample", 0, 0, 40, 1, 1);
    random_samples(frame, 1);
    send_frame(frame);
    send_set("reject_good", 1, 0, 0, 2, 2, good++);

    // Leave out tlast at sample S
    frame = new_frame("long by one", 0, 0, 40, 1, 1);
    random_samples(frame, samples + 1);
    send_frame(frame);
    send_set("reject_good", 1, 0, 0, 2, 2, good++);
    frame = new_frame("long", 0, 0, 40, 1, 1);
    random_samples(frame, 2 * samples + 37);
    send_frame(frame);
    send_set("reject_good", 1, 0, 0, 2, 2, good++);

    wait_done();
    wait_cycles(4);
    check_counters();
    apb_check(`SRG_REG_IRQ_STATUS, 32'h3, 32'h3, "IRQ_STATUS after rejections");
  endtask

  // Change profiles under traffic and run the validation checks
  task automatic test_profiles();
    srg_frame held;
    srg_code old_code;
    srg_code next_code;
    bit [31:0] data;
    string bad_names[$];
    string list_path;
    int listed;
    int fd;
    string line;

    setup_block('{"c320_z32", "c576_z96", "c960_z192"}, '{isi_name[0], isi_name[1], isi_name[2]});
    set_traffic(20, 20, 30, 30);

    // Send frames back to back across profiles
    send_set("prof_c320_z32", 1, 0, 0, 2, 2, 0);
    send_set("prof_c576_z96", 1, 1, 1, 2, 2, 0);
    send_set("prof_c960_z192", 1, 2, 2, 2, 2, 0);
    send_set("prof_c320_z32", 1, 0, 2, 2, 1, 1);
    send_set("prof_c576_z96", 1, 1, 0, 3, 1, 1);
    wait_done("mixed profiles");

    // Rewrite code profile 0 and ISI profile 0 while a frame on them is in flight
    held = file_frame("prof_c320_z32", 2, 0, 0, 8, 4);
    send_frame(held);
    send_set("prof_c576_z96", 1, 1, 1, 4, 2, 4);
    send_set("prof_c960_z192", 1, 2, 2, 4, 2, 2);
    wait_admitted(held);
    $display("[%0d] rewriting code profile 0 and ISI profile 0 under frame %0d", cycle, held.id);
    old_code = code_prof[0];
    invalidate_code(0);
    next_code = new("c576_z96");
    void'(next_code.load({cases_dir, "/c576_z96.code"}));
    write_code(0, next_code);
    validate_code(0);
    invalidate_isi(0);
    apb_write(taps_addr(0, 0), isi_prof[1].lo);
    apb_write(taps_addr(0, 1), isi_prof[1].hi);
    isi_prof[0] = isi_prof[1];
    apb_write(`SRG_REG_PROF_VALID, prof_valid_word() | 32'h100);
    isi_valid[0] = 1'b1;
    send_set("prof_c576_z96", 1, 0, 0, 2, 2, 2);
    wait_done("rewrite in flight");

    // Clear a code profile while a descriptor naming it is offered
    race_frame = file_frame("prof_c576_z96", 0, 0, 0, 2, 2);
    race_frame.expect_outcome(1, 1);
    send_samples(race_frame);
    race_desc <= race_frame.desc;
    race_write_done = 0;
    race_requests <= race_requests + 1;
    $display("[%0d] frame %0d tag %04h offered with a clear of code profile 0", cycle, race_frame.id,
             race_frame.tag());
    invalidate_code(0);
    race_write_done = 1;
    wait_done("clear at admission");
    validate_code(0);

    // Check that writes to valid profiles are refused and change nothing
    apb_write(hdr_addr(0), 32'h0, 1);
    apb_check(hdr_addr(0), code_prof[0].hdr, '1, "CODE_HDR[0] after refused write");
    apb_write(ent_addr(0, 1), 32'h7FFF, 1);
    apb_check(ent_addr(0, 1), 32'(code_prof[0].ent[1]), '1, "CODE_ENT[0][1] after refused write");
    apb_write(taps_addr(1, 0), 32'h0, 1);
    apb_check(taps_addr(1, 0), isi_prof[1].lo, '1, "ISI_TAPS_LO[1] after refused write");
    apb_write(taps_addr(1, 1), 32'h0, 1);
    apb_check(taps_addr(1, 1), isi_prof[1].hi, '1, "ISI_TAPS_HI[1] after refused write");

    // Access unlisted and read-only addresses
    apb_read(13'h01C, data, 1);
    if (data != 0) sb.fail($sformatf("read of unlisted 0x01C gave %08h", data));
    apb_write(13'h01C, 32'hFFFF_FFFF, 1);
    apb_write(`SRG_REG_ID, 32'h0, 1);
    apb_write(`SRG_REG_CHECK_ERR, 32'h0, 1);
    apb_check(`SRG_REG_ID, `SRG_ID_VALUE, '1, "ID after refused write");

    // Check that entry bits above LAST read as zero
    apb_write(ent_addr(3, 255), 32'hFFFF_FFFF);
    apb_check(ent_addr(3, 255), 32'h7FFF, '1, "CODE_ENT[3][255]");

    // Validate every illegal profile
    list_path = {frames_dir, "/bad_codes.lst"};
    fd = $fopen(list_path, "r");
    if (fd == 0) sb.fail($sformatf("cannot open %s", list_path));
    else begin
      while ($fgets(line, fd) != 0) begin
        string name;
        if ($sscanf(line, "%s", name) == 1) bad_names.push_back(name);
      end
      $fclose(fd);
    end
    if (bad_names.size() == 0) sb.fail("no illegal profiles listed");
    foreach (bad_names[i]) begin
      srg_code bad;
      bad = new(bad_names[i]);
      void'(bad.load({cases_dir, "/", bad_names[i], ".code"}));
      listed = listed_check({cases_dir, "/", bad_names[i], ".code"}, BUILD_ISI_MEM == 2);
      if (listed < 0 || 32'(listed) != model_check(bad))
        sb.fail($sformatf("%s: model CHECK_ERR %04h, file lists %04h", bad_names[i], model_check(bad), listed));
      write_code(3, bad);
      validate_code(3);
      if (code_valid[3]) begin
        $display("[%0d] %s is legal in this build", cycle, bad_names[i]);
        invalidate_code(3);
      end
    end

    // Decode on the older profiles again
    send_set("prof_c960_z192", 1, 2, 2, 2, 2, 1);
    send_set("prof_c576_z96", 1, 1, 1, 2, 2, 3);
    wait_done();
    wait_cycles(4);
    check_counters();
  endtask

  // Check that the model runs a frame to its outer limit without converging
  function automatic void expect_no_stop(srg_frame frame, string why);
    if (frame.exp_stat[`SRG_STAT_CONVERGED]
        || int'(frame.exp_stat[`SRG_STAT_OUTER]) != int'(frame.desc[`SRG_DESC_OUTER]) + 1)
      sb.fail($sformatf("%s: model status %016h, the frame must run every outer pass %s", frame.name,
                        frame.exp_stat, why));
  endfunction

  // Abort frames in flight, filling and held at the output
  //
  // The frames that are in the loop when an abort comes must still be
  // iterating then, so the model must run them for every outer pass.
  task automatic test_abort();
    srg_frame frame[13];
    int half;
    int expected_aborts;

    setup_block('{"r05_2048"}, '{isi_name[1]});
    set_traffic(10, 0, 0, 0);
    for (int i = 0; i < 13; i++) frame[i] = file_frame("abort", i, 0, 0, 8, 4);

    // Abort two frames in the loop and a third filling
    send_frame(frame[0]);
    send_frame(frame[1]);
    expect_no_stop(frame[0], "to be in the loop at the first abort");
    expect_no_stop(frame[1], "to be in the loop at the first abort");
    send_desc(frame[2]);
    half = frame[2].sample.size() / 2;
    send_samples(frame[2], 0, half);
    `TB_WAIT_UNTIL(frame[2].admit_cycle >= 0 && sym_q.size() == 0, WAIT_SHORT_CYCLES,
                   "half of the filling frame taken before the first abort",
                   $sformatf("filling %s, %s", frame_state(frame[2]), traffic_state()))
    wait_cycles(20);
    desc_hold = 1;
    abort_frames();
    expected_aborts = 3;

    // Send new descriptors ahead of the samples still owed to the aborted frame
    send_desc(frame[3]);
    send_desc(frame[4]);
    desc_hold = 0;
    wait_admitted(frame[4]);
    $display("[%0d] frames %0d and %0d admitted ahead of their samples", cycle, frame[3].id, frame[4].id);
    send_samples(frame[2], half);
    send_samples(frame[3]);
    send_samples(frame[4]);
    wait_done("first abort");

    // Hold a presented word across the abort
    bits_hold = 1;
    send_frame(frame[5]);
    send_frame(frame[6]);
    expect_no_stop(frame[5], "to be in the loop at the second abort");
    expect_no_stop(frame[6], "to be in the loop at the second abort");
    send_desc(frame[7]);
    send_samples(frame[7], 0, 100);
    `TB_WAIT_UNTIL(bits_tvalid && frame[7].admit_cycle >= 0 && sym_q.size() == 0, WAIT_DRAIN_CYCLES,
                   "a held bits word and 100 samples of the filling frame before the second abort",
                   $sformatf("bits_tvalid %0d, filling %s, %s", bits_tvalid, frame_state(frame[7]), traffic_state()))
    wait_cycles(10);
    desc_hold = 1;
    abort_frames();

    // Expect frames 6 and 7 to abort, as the held word commits frame 5
    expected_aborts += 2;
    wait_cycles(30);
    bits_hold = 0;
    desc_hold = 0;
    send_samples(frame[7], 100);
    send_frame(frame[8]);
    send_frame(frame[9]);
    wait_done("second abort");

    // Abort under FLUSH, with one frame admitted before any of its samples
    send_frame(frame[10]);
    expect_no_stop(frame[10], "to be in the loop at the abort under FLUSH");
    send_desc(frame[11]);
    `TB_WAIT_UNTIL(frame[11].admit_cycle >= 0 && sym_q.size() == 0, WAIT_SHORT_CYCLES,
                   "admission of the frame without samples before the abort under FLUSH",
                   $sformatf("%s, %s", frame_state(frame[11]), traffic_state()))
    wait_cycles(20);
    set_ctrl(1, 1);
    send_desc(frame[12]);
    abort_frames();

    // Expect frames 10 and 11 to abort, while frame 12 waits under FLUSH
    expected_aborts += 2;
    wait_cycles(50);
    if (frame[12].admit_cycle >= 0) sb.fail("descriptor admitted while FLUSH was set");
    send_samples(frame[11]);
    send_samples(frame[12]);
    set_ctrl(1, 0);
    wait_done("abort under flush");
    wait_cycles(4);
    check_counters();
    if (sb.cnt_aborted != expected_aborts)
      sb.fail($sformatf("%0d frames aborted, expected %0d", sb.cnt_aborted, expected_aborts));
  endtask

  // Reset in mid-traffic and offer transfers right after it
  task automatic test_reset();
    srg_frame frame;
    longint release_cycle;
    bit [31:0] data;

    setup_block('{"c256_z64"}, '{isi_name[0]});
    set_traffic(20, 20, 20, 20);
    send_set("reset", 3, 0, 0, 4, 2);
    `TB_WAIT_UNTIL(sb.checked >= 1 && samples_taken > code_prof[0].samples() + 20, WAIT_SHORT_CYCLES,
                   "one frame out and the second filling before the reset",
                   $sformatf("%0d frames checked, %0d samples taken, %s", sb.checked, samples_taken, traffic_state()))
    $display("[%0d] reset in mid-traffic, %0d frames pending", cycle, sb.pending.size());

    // Reset, with an APB setup phase in its last cycle
    set_traffic(0, 0, 20, 20);
    enter_reset();
    wait_cycles(5);
    apb_busy = 1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= `SRG_REG_CTRL;
    pwdata <= 32'h1;
    frame = new_frame("after reset", 0, 0, 40, 1, 1);
    random_samples(frame, 50);
    send_frame(frame);
    sources_off = 0;
    sources_on_cycle = cycle + 1;
    @(posedge clk);

    // Offer the APB access and the descriptor in the first cycle with rst_n high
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
    if (cycle <= release_cycle) sb.fail($sformatf("APB access completed in the first cycle after reset"));
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 0;
    ctrl_shadow = 32'h1;
    $display("[%0d] APB write offered at release completed %0d cycles later", cycle, cycle - release_cycle);
    wait_admitted(frame);
    if (frame.admit_cycle <= release_cycle) sb.fail("descriptor accepted in the first cycle after reset");
    $display("[%0d] descriptor offered at release admitted %0d cycles later", cycle,
             frame.admit_cycle - release_cycle);
    wait_done("frame after reset");

    // Check the registers after reset and revalidate the kept profile
    apb_check(`SRG_REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE after reset");
    apb_check(`SRG_REG_CODE_HDR, code_prof[0].hdr, '1, "CODE_HDR[0] kept by reset");
    validate_code(0);
    apb_write(`SRG_REG_PROF_VALID, prof_valid_word() | 32'h100);
    isi_valid[0] = 1'b1;
    send_set("reset", 2, 0, 0, 4, 2, 3);
    wait_done();
    wait_cycles(4);
    check_counters();
    apb_read(`SRG_REG_STATUS, data);
    if (data[0] != 1'b1 || data[6:4] != 0) sb.fail($sformatf("STATUS %08h when idle", data));
  endtask

  // Send short frames and partial windows
  task automatic test_short();
    string codes[$] = '{"c64_z32", "c192_z96", "c256_z64", "c320_z32", "c576_z96", "c640_z160", "c960_z192",
                        "c288_z96", "c480_z160"};
    string none[$];
    setup_block(none, '{isi_name[0], isi_name[1]});
    set_traffic(20, 20, 20, 20);
    foreach (codes[i]) begin
      load_code(i % 4, codes[i]);
      send_set({"short_", codes[i]}, 2, i % 4, i % 2, 3, 2);
      wait_done(codes[i]);
    end
    wait_cycles(4);
    check_counters();
  endtask

  // Count the sample components at -128 or 127
  function automatic void check_rails(srg_frame frame);
    int railed;
    railed = 0;
    foreach (frame.sample[i]) begin
      if (frame.sample[i][7:0] == 8'h80 || frame.sample[i][7:0] == 8'h7F) railed++;
      if (frame.sample[i][15:8] == 8'h80 || frame.sample[i][15:8] == 8'h7F) railed++;
    end
    $display("rails: %s has %0d of %0d components at the rails", frame.name, railed, 2 * frame.sample.size());
    if (railed * 4 < frame.sample.size()) sb.fail($sformatf("%s: too few samples at the rails", frame.name));
  endfunction

  // Send samples at the rails with noise scale 255
  task automatic test_rails();
    setup_block('{"r05_2048", "c640_z160"}, '{isi_name[0], isi_name[2]});
    set_traffic(20, 20, 20, 20);
    for (int i = 0; i < 2; i++) begin
      srg_frame frame;
      frame = file_frame("rails_r05_2048", i, 0, i, 2, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_frame(frame);
      frame = file_frame("rails_c640_z160", i, 1, 1 - i, 2, 2);
      check_rails(frame);
      frame.desc[`SRG_DESC_SCALE] = 8'd255;
      send_frame(frame);
    end
    wait_done();
    wait_cycles(4);
    check_counters();
  endtask

  // Converge a clean frame while a noisy one ahead of it iterates
  task automatic test_early();
    srg_frame slow;
    srg_frame fast;
    setup_block('{"r05_2048"}, '{isi_name[0]});
    pass_trace = 1;
    slow = file_frame("early_noisy", 0, 0, 0, 8, 4);
    fast = file_frame("early_clean", 0, 0, 0, 8, 4);
    send_frame(slow);
    send_frame(fast);
    if (slow.exp_stat[`SRG_STAT_OUTER] < 3)
      sb.fail($sformatf("noisy frame stops after %0d passes in the model, too early for the test",
                        slow.exp_stat[`SRG_STAT_OUTER]));
    if (slow.exp_stat[`SRG_STAT_CONVERGED])
      sb.fail("noisy frame converges in the model, so the first stop need not be the clean frame's");
    if (fast.exp_stat[`SRG_STAT_OUTER] != 1 || !fast.exp_stat[`SRG_STAT_CONVERGED])
      sb.fail("clean frame does not converge on its first pass in the model");
    wait_done();
    $display("early: first convergence at cycle %0d, noisy frame output from cycle %0d", first_stop_cycle,
             slow.first_valid_cycle);
    if (first_stop_cycle < 0 || first_stop_cycle >= slow.first_valid_cycle)
      sb.fail("no decoder pass stopped while the noisy frame was still in the loop");
    wait_cycles(4);
    check_counters();
  endtask

  // Exercise FLUSH, EMPTY, IRQ_STATUS and the counters
  task automatic test_flush();
    srg_frame frame;
    bit [31:0] data;
    longint held_taken;

    setup_block('{"c256_z64"}, '{isi_name[0]});
    apb_check(`SRG_REG_IRQ_STATUS, 0, '1, "IRQ_STATUS at start");
    apb_write(`SRG_REG_IRQ_ENABLE, 32'h7);
    apb_check(`SRG_REG_IRQ_ENABLE, 32'h7, '1, "IRQ_ENABLE");

    // Hold two frames at the output, then set FLUSH with descriptors waiting
    bits_hold = 1;
    stat_hold = 1;
    send_set("flush", 2, 0, 0, 2, 2);
    `TB_WAIT_UNTIL(desc_taken == 2, WAIT_SHORT_CYCLES, "admission of the two frames to hold",
                   $sformatf("%0d descriptors taken, %s", desc_taken, traffic_state()))
    set_ctrl(1, 1);
    held_taken = desc_taken;
    send_set("flush", 2, 0, 0, 2, 2, 2);
    frame = new_frame("rejected", 0, 1, 40, 1, 1);
    random_samples(frame, 9);
    send_frame(frame);
    wait_cycles(2000);
    apb_read(`SRG_REG_STATUS, data);
    if (data[0] != 1'b0 || data[6:4] == 0 || $countones(data[6:4]) != 2)
      sb.fail($sformatf("STATUS %08h with two frames held", data));
    apb_check(`SRG_REG_IRQ_STATUS, 0, 32'h4, "EMPTY while frames are held");
    if (irq) sb.fail("irq high with nothing to report");

    // Let the two frames out
    bits_hold = 0;
    stat_hold = 0;
    `TB_WAIT_UNTIL(sb.pending.size() == 0, WAIT_SHORT_CYCLES, "the held frames out under FLUSH", traffic_state())
    wait_cycles(20);
    if (desc_taken != held_taken) sb.fail("descriptor accepted while FLUSH was set");
    apb_check(`SRG_REG_STATUS, 32'h1, 32'h71, "STATUS after flush");
    apb_check(`SRG_REG_IRQ_STATUS, 32'h5, 32'h7, "IRQ_STATUS after flush");
    if (!irq) sb.fail("irq low with FRAME_DONE and EMPTY set and enabled");

    // Check that EMPTY sets again at once while FLUSH and IDLE hold
    apb_write(`SRG_REG_IRQ_STATUS, 32'h5);
    apb_check(`SRG_REG_IRQ_STATUS, 32'h4, 32'h7, "IRQ_STATUS after W1C during flush");
    apb_write(`SRG_REG_IRQ_ENABLE, 32'h3);
    wait_cycles(2);
    if (irq) sb.fail("irq high with EMPTY masked");
    check_counters();

    // Resume, then clear the counters and the status bits
    set_ctrl(1, 0);
    wait_done("after flush");
    wait_cycles(4);
    apb_check(`SRG_REG_IRQ_STATUS, 32'h7, 32'h7, "IRQ_STATUS with a rejection");
    check_counters();
    apb_write(`SRG_REG_IRQ_STATUS, 32'h7);
    apb_check(`SRG_REG_IRQ_STATUS, 0, 32'h7, "IRQ_STATUS after W1C");
    if (irq) sb.fail("irq high after W1C");
    for (int a = int'(`SRG_REG_CNT_ADMITTED); a <= int'(`SRG_REG_CNT_ITERS); a += 4) apb_write(13'(a), 32'h1234);
    clear_counts();
    check_counters();
    send_set("flush", 1, 0, 0, 3, 1, 4);
    wait_done();
    wait_cycles(4);
    check_counters();
    apb_check(`SRG_REG_IRQ_STATUS, 32'h1, 32'h7, "IRQ_STATUS after one frame");
    if (!irq) sb.fail("irq low with FRAME_DONE set and enabled");

    // Take a status word in the cycle that a W1C of FRAME_DONE completes
    stat_hold = 1;
    frame = file_frame("flush", 4, 0, 0, 1, 1);
    send_frame(frame);
    `TB_WAIT_UNTIL(stat_tvalid, WAIT_SHORT_CYCLES, "a held status word", traffic_state())
    stat_with_apb <= 1'b1;
    apb_write(`SRG_REG_IRQ_STATUS, 32'h1);
    stat_with_apb <= 1'b0;
    stat_hold = 0;
    wait_done("status with W1C");
    $display("[%0d] W1C completed at cycle %0d, status word taken at cycle %0d", cycle, apb_done_cycle,
             frame.stat_cycle);
    if (frame.stat_cycle != apb_done_cycle) sb.fail("status word and W1C did not meet in one cycle");
    apb_check(`SRG_REG_IRQ_STATUS, 32'h1, 32'h7, "FRAME_DONE after a W1C met a status word");
  endtask

  // Count the decoder's busy cycles between two cycles
  function automatic longint dec_busy_between(longint from_cycle, longint to_cycle);
    longint busy;
    busy = 0;
    foreach (dec_pass_start[i]) begin
      longint first;
      longint last;
      first = dec_pass_start[i] > from_cycle ? dec_pass_start[i] : from_cycle;
      last = dec_pass_end[i] < to_cycle ? dec_pass_end[i] : to_cycle;
      if (last > first) busy += last - first;
    end
    return busy;
  endfunction

  // Measure rate and latency at 4 by 2 iterations with no early stop
  //
  // The sustained figures start at the last sample of the first third of the
  // frames, when the loop holds frames in both contexts. A nonzero est_mode
  // gives the frames a preamble of est_periods periods.
  task automatic measure_throughput(string code, string isi, string set, int count, int est_mode = 0,
                                    int est_periods = 1);
    srg_frame frame[$];
    int n;
    int fill;
    longint span;
    longint worst;
    longint steady_span;
    longint steady_samples;
    real rate;
    real steady_rate;

    setup_block('{code}, '{isi});
    if (est_mode != 0) set_est(0, est_mode, est_periods);
    n = code_prof[0].n();
    sym_paced = 1;
    pass_trace = 1;
    for (int i = 0; i < count; i++) begin
      frame.push_back(file_frame(set, i, 0, 0, 4, 2));
      send_frame(frame[i]);
      if (frame[i].exp_stat[`SRG_STAT_CONVERGED] || frame[i].exp_stat[`SRG_STAT_OUTER] != 4)
        sb.fail($sformatf("throughput frame %0d stops early in the model", i));
    end
    wait_done("throughput frames", WAIT_THROUGHPUT_CYCLES);

    // Check the accepted sample rate over the whole run
    span = last_sample_cycle - first_sample_cycle + 1;
    rate = real'(samples_taken) / real'(span);
    $display("throughput: %0d frames, %0d samples in %0d cycles, %f samples a cycle, one every %f cycles, %0d cycles stalled",
             count, samples_taken, span, rate, 1.0 / rate, sym_stall_cycles);
    $display("throughput: the source fell at most %0d samples behind one sample every %f cycles", sym_backlog_max,
             real'(pace_den) / real'(pace_num));
    if (samples_taken * 32 < span * 10) sb.fail($sformatf("sample rate %f below one every 3.2 cycles", rate));

    // Report the rate and the decoder's share once the loop has filled
    fill = count / 3;
    if (fill >= 1 && fill < count) begin
      steady_span = frame[count-1].last_sample_cycle - frame[fill-1].last_sample_cycle;
      steady_samples = 0;
      for (int i = fill; i < count; i++) steady_samples += longint'(frame[i].sample.size());
      steady_rate = real'(steady_samples) / real'(steady_span);
      $display("throughput: sustained over frames %0d to %0d, %0d samples in %0d cycles, one every %f cycles, %0d cycles stalled",
               fill, count - 1, steady_samples, steady_span, 1.0 / steady_rate,
               frame[count-1].stalls_at_last - frame[fill-1].stalls_at_last);
      $display("throughput: decoder busy %0d of %0d cycles (%f) over frames %0d to %0d, %0d of %0d cycles (%f) over the whole arrival",
               dec_busy_between(frame[fill-1].last_sample_cycle, frame[count-1].last_sample_cycle), steady_span,
               real'(dec_busy_between(frame[fill-1].last_sample_cycle, frame[count-1].last_sample_cycle))
                   / real'(steady_span), fill, count - 1,
               dec_busy_between(first_sample_cycle, last_sample_cycle), span,
               real'(dec_busy_between(first_sample_cycle, last_sample_cycle)) / real'(span));
      // Allow the one sample that the cycle grid can hide when 3.2 times the count is not whole
      if ((steady_samples + 1) * 32 <= steady_span * 10)
        sb.fail($sformatf("sustained sample rate, one every %f cycles, below one every 3.2 cycles", 1.0 / steady_rate));
    end

    // Check the pass lengths
    $display("throughput: %0d equalizer passes, longest %0d cycles; %0d decoder passes, longest %0d cycles",
             eq_passes, eq_pass_max, dec_passes, dec_pass_max);
    if (eq_passes != 4 * frame.size() || dec_passes != 4 * frame.size())
      sb.fail($sformatf("%0d equalizer and %0d decoder passes, expected %0d each", eq_passes, dec_passes,
                        4 * frame.size()));
    if (eq_pass_max * 10 > n * 4) sb.fail($sformatf("equalizer pass of %0d cycles above 0.4 N", eq_pass_max));
    if (dec_pass_max * 10 > n * 4) sb.fail($sformatf("decoder pass of %0d cycles above 0.4 N", dec_pass_max));

    // Check the time from last sample to status word
    worst = 0;
    foreach (frame[i]) begin
      longint latency;
      latency = frame[i].stat_cycle - frame[i].last_sample_cycle;
      $display("throughput: frame %0d, last sample to status word %0d cycles (%f N), input stalled %0d cycles", i,
               latency, real'(latency) / real'(n),
               frame[i].stalls_at_last - (i == 0 ? longint'(0) : frame[i-1].stalls_at_last));
      if (latency > worst) worst = latency;
    end
    if (worst * 10 > n * 48) sb.fail($sformatf("status word %0d cycles after the last sample, above 4.8 N", worst));
  endtask

  // Run the throughput case, five frames unless +tput_frames gives a count
  task automatic test_throughput();
    int count;
    count = 5;
    void'($value$plusargs("tput_frames=%d", count));
    measure_throughput("t10240", isi_name[1], "tput", count);
  endtask

  // Send a frame and check that the model stops it at the wanted pass and iteration
  task automatic send_stop(string prefix, int index, int outer, int inner, int stop_outer, int stop_inner);
    srg_frame frame;
    frame = file_frame(prefix, index, 0, 0, outer, inner);
    send_frame(frame);
    if (!frame.exp_stat[`SRG_STAT_CONVERGED] || int'(frame.exp_stat[`SRG_STAT_OUTER]) != stop_outer
        || int'(frame.exp_stat[`SRG_STAT_INNER]) != stop_inner)
      sb.fail($sformatf("%s: model status %016h, not a stop at pass %0d iteration %0d", frame.name,
                        frame.exp_stat, stop_outer, stop_inner));
  endtask

  // Stop frames at LDPC iterations 3 and 4, mid-run and in the last pass,
  // and with one iteration a pass
  //
  // The frame of each set differs between the builds (dv/tb/tests.mk). With
  // one iteration a pass a stop is always on the last iteration of its pass,
  // so before the last pass the next pass finds it in its rebuild sweep.
`ifdef SRG_REDUCED
  int stop_index[7] = '{1, 0, 0, 2, 2, 0, 0};
`else
  int stop_index[7] = '{2, 0, 0, 0, 0, 0, 0};
`endif

  task automatic test_stops();
    setup_block('{"r05_2048"}, '{isi_name[0]});
    set_traffic(20, 20, 30, 30);
    send_stop("stop_i3_p1", stop_index[0], 2, 4, 1, 3);
    send_stop("stop_i3_p1", stop_index[0], 2, 3, 1, 3);
    send_stop("stop_i4_p1", stop_index[1], 2, 4, 1, 4);
    send_stop("stop_i4_p1", stop_index[1], 1, 4, 1, 4);
    send_stop("stop_i3_p2", stop_index[2], 2, 4, 2, 3);
    send_stop("stop_i4_p2", stop_index[3], 2, 4, 2, 4);
    send_stop("stop_i4_mid", stop_index[4], 4, 4, 2, 4);
    send_stop("stop_i1_p2", stop_index[5], 4, 1, 2, 1);
    send_stop("stop_i1_p4", stop_index[6], 4, 1, 4, 1);
    wait_done();
    wait_cycles(4);
    check_counters();
  endtask

  // Compile every test unless the build lists its own
  //
  // The Verilator build writes every test that run_test calls into one
  // coroutine, so a build that defines SRG_TB_LISTED_TESTS takes only the tests
  // named by SRG_TB_TEST_<name> and compiles faster. Any other test fails as
  // unknown.
`ifndef SRG_TB_LISTED_TESTS
`define SRG_TB_TEST_psk8_shapes
`define SRG_TB_TEST_psk8_rails
`define SRG_TB_TEST_psk8_cancel
`define SRG_TB_TEST_psk8_pilot
`define SRG_TB_TEST_psk8_n16384
`define SRG_TB_TEST_psk8_throughput
`define SRG_TB_TEST_smoke
`define SRG_TB_TEST_main
`define SRG_TB_TEST_reject
`define SRG_TB_TEST_profiles
`define SRG_TB_TEST_abort
`define SRG_TB_TEST_reset
`define SRG_TB_TEST_short
`define SRG_TB_TEST_rails
`define SRG_TB_TEST_early
`define SRG_TB_TEST_flush
`define SRG_TB_TEST_throughput
`define SRG_TB_TEST_stops
`define SRG_TB_TEST_random
`define SRG_TB_TEST_cancel_windows
`define SRG_TB_TEST_cancel_profiles
`define SRG_TB_TEST_cancel_abort
`define SRG_TB_TEST_cancel_early
`define SRG_TB_TEST_cancel_rails
`define SRG_TB_TEST_cancel_legacy
`define SRG_TB_TEST_cancel_tap3
`define SRG_TB_TEST_cancel_throughput
`define SRG_TB_TEST_pilot_modes
`define SRG_TB_TEST_pilot_periods
`define SRG_TB_TEST_pilot_back_to_back
`define SRG_TB_TEST_pilot_mixed
`define SRG_TB_TEST_pilot_short
`define SRG_TB_TEST_pilot_cancel
`define SRG_TB_TEST_pilot_throughput
`define SRG_TB_TEST_pilot_slots
`define SRG_TB_TEST_pilot_reject
`define SRG_TB_TEST_pilot_abort
`define SRG_TB_TEST_pilot_reset
`define SRG_TB_TEST_pilot_regs
`define SRG_TB_TEST_pilot_sat
`define SRG_TB_TEST_xcode_saturated
`define SRG_TB_TEST_xcode_ties
`define SRG_TB_TEST_xcode_windows
`define SRG_TB_TEST_xcode_cancel
`define SRG_TB_TEST_xcode_pilot
`define SRG_TB_TEST_xcode_abort
`endif

  task automatic run_test();
    bit found;
    run_psk8_mix_test(test_name, found);
    if (found) return;
    case (test_name)
`ifdef SRG_TB_TEST_psk8_shapes
      "psk8_shapes": test_psk8_shapes();
`endif
`ifdef SRG_TB_TEST_psk8_rails
      "psk8_rails": test_psk8_rails();
`endif
`ifdef SRG_TB_TEST_psk8_cancel
      "psk8_cancel": test_psk8_cancel();
`endif
`ifdef SRG_TB_TEST_psk8_pilot
      "psk8_pilot": test_psk8_pilot();
`endif
`ifdef SRG_TB_TEST_psk8_n16384
      "psk8_n16384": test_psk8_n16384();
`endif
`ifdef SRG_TB_TEST_psk8_throughput
      "psk8_throughput": test_psk8_throughput();
`endif
`ifdef SRG_TB_TEST_smoke
      "smoke": test_smoke();
`endif
`ifdef SRG_TB_TEST_main
      "main": test_main();
`endif
`ifdef SRG_TB_TEST_reject
      "reject": test_reject();
`endif
`ifdef SRG_TB_TEST_profiles
      "profiles": test_profiles();
`endif
`ifdef SRG_TB_TEST_abort
      "abort": test_abort();
`endif
`ifdef SRG_TB_TEST_reset
      "reset": test_reset();
`endif
`ifdef SRG_TB_TEST_short
      "short": test_short();
`endif
`ifdef SRG_TB_TEST_rails
      "rails": test_rails();
`endif
`ifdef SRG_TB_TEST_early
      "early": test_early();
`endif
`ifdef SRG_TB_TEST_flush
      "flush": test_flush();
`endif
`ifdef SRG_TB_TEST_throughput
      "throughput": test_throughput();
`endif
`ifdef SRG_TB_TEST_stops
      "stops": test_stops();
`endif
`ifdef SRG_TB_TEST_random
      "random": test_random();
`endif
`ifdef SRG_TB_TEST_cancel_windows
      "cancel_windows": test_cancel_windows();
`endif
`ifdef SRG_TB_TEST_cancel_profiles
      "cancel_profiles": test_cancel_profiles();
`endif
`ifdef SRG_TB_TEST_cancel_abort
      "cancel_abort": test_cancel_abort();
`endif
`ifdef SRG_TB_TEST_cancel_early
      "cancel_early": test_cancel_early();
`endif
`ifdef SRG_TB_TEST_cancel_rails
      "cancel_rails": test_cancel_rails();
`endif
`ifdef SRG_TB_TEST_cancel_legacy
      "cancel_legacy": test_cancel_legacy();
`endif
`ifdef SRG_TB_TEST_cancel_tap3
      "cancel_tap3": test_cancel_tap3();
`endif
`ifdef SRG_TB_TEST_cancel_throughput
      "cancel_throughput": test_cancel_throughput();
`endif
`ifdef SRG_TB_TEST_pilot_modes
      "pilot_modes": test_pilot_modes();
`endif
`ifdef SRG_TB_TEST_pilot_periods
      "pilot_periods": test_pilot_periods();
`endif
`ifdef SRG_TB_TEST_pilot_back_to_back
      "pilot_back_to_back": test_pilot_back_to_back();
`endif
`ifdef SRG_TB_TEST_pilot_mixed
      "pilot_mixed": test_pilot_mixed();
`endif
`ifdef SRG_TB_TEST_pilot_short
      "pilot_short": test_pilot_short();
`endif
`ifdef SRG_TB_TEST_pilot_cancel
      "pilot_cancel": test_pilot_cancel();
`endif
`ifdef SRG_TB_TEST_pilot_throughput
      "pilot_throughput": test_pilot_throughput();
`endif
`ifdef SRG_TB_TEST_pilot_slots
      "pilot_slots": test_pilot_slots();
`endif
`ifdef SRG_TB_TEST_pilot_reject
      "pilot_reject": test_pilot_reject();
`endif
`ifdef SRG_TB_TEST_pilot_abort
      "pilot_abort": test_pilot_abort();
`endif
`ifdef SRG_TB_TEST_pilot_reset
      "pilot_reset": test_pilot_reset();
`endif
`ifdef SRG_TB_TEST_pilot_regs
      "pilot_regs": test_pilot_regs();
`endif
`ifdef SRG_TB_TEST_pilot_sat
      "pilot_sat": test_pilot_sat();
`endif
`ifdef SRG_TB_TEST_xcode_saturated
      "xcode_saturated": test_xcode_saturated();
`endif
`ifdef SRG_TB_TEST_xcode_ties
      "xcode_ties": test_xcode_ties();
`endif
`ifdef SRG_TB_TEST_xcode_windows
      "xcode_windows": test_xcode_windows();
`endif
`ifdef SRG_TB_TEST_xcode_cancel
      "xcode_cancel": test_xcode_cancel();
`endif
`ifdef SRG_TB_TEST_xcode_pilot
      "xcode_pilot": test_xcode_pilot();
`endif
`ifdef SRG_TB_TEST_xcode_abort
      "xcode_abort": test_xcode_abort();
`endif
      default: sb.fail($sformatf("unknown test %s", test_name));
    endcase
  endtask
