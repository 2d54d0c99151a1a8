// Srirangam-FTN 8PSK mixed traffic tests

  // Name the tap sets of the build
`ifdef SRG_REDUCED
  localparam string MIX_SUFFIX = "_m2";
`else
  localparam string MIX_SUFFIX = "_m3";
`endif

  string mix_psk8_name = {"ftn080_psk8", MIX_SUFFIX};
  string mix_rot_name = {"ftn080_rot", MIX_SUFFIX};
  string mix_qpsk_name = {"ftn080", MIX_SUFFIX};
  string mix_q70_name = {"ftn070", MIX_SUFFIX};

  // Cycles from a frame's last sample until it surely left intake
  localparam longint MIX_FILL_LAG = 16;

  // Cycles from eq_done to the next eq_start when a frame waits for the equalizer
  //
  // The loop starts the waiting frame's pass two cycles after eq_done, in
  // QPSK traffic of this test's code on both builds too, so a start this
  // close counts as back to back.
  localparam longint MIX_BACK_TO_BACK = 2;

  // Log every equalizer pass and every decoder stop at the loop hand-offs
  //
  // A pass that an abort or a reset drops keeps a done cycle of -1.
  typedef struct {
    longint start;
    longint done;
  } mix_pass_t;

  mix_pass_t mix_pass[$];
  longint mix_stop_cycle[$];
  int mix_sent[2];

  always @(posedge clk) begin : psk8_mix_pass_log
    if (rst_n) begin
      if (u_dut.eq_done && mix_pass.size() != 0 && mix_pass[mix_pass.size()-1].done < 0)
        mix_pass[mix_pass.size()-1].done = cycle;
      if (u_dut.eq_start) mix_pass.push_back('{cycle, -1});
      if (u_dut.dec_done && u_dut.dec_stop) mix_stop_cycle.push_back(cycle);
    end
  end

  function automatic bit mix_pass_running();
    return mix_pass.size() != 0 && mix_pass[mix_pass.size()-1].done < 0;
  endfunction

  function automatic string mix_mod_name(bit psk8);
    return psk8 ? "8PSK" : "QPSK";
  endfunction

  // Set MODULATION and the estimation fields of an ISI profile, which is valid afterwards
  task automatic mix_set_modulation(int q, int modulation, int mode = 0, int periods = 1);
    bit [31:0] value;
    value = est_value(mode, periods);
    value[`SRG_ISI_EST_MOD] = modulation[0];
    if (isi_valid[q]) invalidate_isi(q);
    write_est(q, value);
    validate_isi(q);
    $display("[%0d] ISI profile %0d (%s) set to %s", cycle, q, isi_prof[q].name, mix_mod_name(modulation[0]));
  endtask

  // Make a frame of a set, whose sample count must fit the profile's modulation
  function automatic srg_frame mix_frame(string prefix, int index, int code_id, int isi_id, int outer, int inner);
    srg_frame frame;
    frame = file_frame(prefix, index, code_id, isi_id, outer, inner);
    if (frame.sample.size() != isi_prof[isi_id].samples(code_prof[code_id]))
      input_error($sformatf("%s: %0d samples, a %s frame of N = %0d has %0d", frame.name, frame.sample.size(),
                            mix_mod_name(isi_prof[isi_id].psk8()), code_prof[code_id].n(),
                            isi_prof[isi_id].samples(code_prof[code_id])));
    return frame;
  endfunction

  // Note the modulation of a frame as it is sent
  function automatic void mix_note(srg_frame frame);
    mix_sent[frame.isi.psk8()]++;
    $display("[%0d] frame %0d tag %04h is %s, %0d data samples", cycle, frame.id, frame.tag(),
             mix_mod_name(frame.isi.psk8()), frame.sample.size());
  endfunction

  function automatic void mix_send(srg_frame frame);
    send_frame(frame);
    mix_note(frame);
  endfunction

  // Count decodable frames of an ISI profile that have not yet sent a word
  function automatic int mix_in_flight(int q);
    int count;
    count = 0;
    foreach (sb.pending[i])
      if (sb.pending[i].exp_result == 0 && sb.pending[i].isi_id() == q && sb.pending[i].first_valid_cycle < 0)
        count++;
    return count;
  endfunction

  // Check that frames of both modulations were decoded
  task automatic mix_report();
    $display("psk8_mix: %0d QPSK and %0d 8PSK frames sent, %0d equalizer passes", mix_sent[0], mix_sent[1],
             mix_pass.size());
    if (mix_sent[0] == 0 || mix_sent[1] == 0) sb.fail("the test sent frames of one modulation only");
  endtask

  // Try every ISI field of a profile in use, and expect PSLVERR and no change
  task automatic mix_refuse_isi_writes(int q);
    bit [31:0] value;
    int count;
    count = mix_in_flight(q);
    if (count == 0) sb.fail($sformatf("no frame in flight on ISI profile %0d while its fields are written", q));
    $display("[%0d] writing the fields of ISI profile %0d (%s) with %0d frames in flight on it", cycle, q,
             mix_mod_name(isi_prof[q].psk8()), count);
    value = isi_prof[q].est;
    value[`SRG_ISI_EST_MOD] = ~value[`SRG_ISI_EST_MOD];
    write_est(q, value);
    write_est(q, isi_prof[q].est | est_value(3, 8));
    write_est(q, 32'hFFFF_FFFF);
    write_est(q, 32'h0);
    apb_write(taps_addr(q, 0), ~isi_prof[q].lo, 1);
    apb_write(taps_addr(q, 1), ~isi_prof[q].hi, 1);
    apb_check(taps_addr(q, 0), isi_prof[q].lo, '1, $sformatf("ISI_TAPS_LO[%0d] after refused write", q));
    apb_check(taps_addr(q, 1), isi_prof[q].hi, '1, $sformatf("ISI_TAPS_HI[%0d] after refused write", q));
    write_extra(q, ~isi_prof[q].extra_lo, ~isi_prof[q].extra_hi);
  endtask

  // Frames of both modulations back to back, with ISI_EST writes refused under
  // them, and profiles turned to the other modulation under admitted frames
  task automatic test_psk8_mix_profiles();
    srg_frame held[$];
    longint rewrite_done;

    setup_block('{"r05_2048", "c576_z96", "c640_z160"}, '{mix_qpsk_name, mix_psk8_name, mix_q70_name, mix_rot_name});
    mix_set_modulation(1, 1);
    mix_set_modulation(3, 1);
    set_traffic(20, 20, 30, 30);
    desc_reserved_noise = 1;

    // Send the two modulations back to back over three codes and four profiles
    for (int i = 0; i < 2; i++) begin
      mix_send(mix_frame("mixq_c576_z96", i, 1, 2, 3, 2));
      mix_send(mix_frame("mix8_r05_2048", i, 0, 1, 4, 2));
      mix_send(mix_frame("mixq_r05_2048", i, 0, 0, 3, 2));
      mix_send(mix_frame("mix8rot_c576_z96", i, 1, 3, 3, 2));
      mix_send(mix_frame("mix8_c640_z160", i, 2, 1, 2, 2));
    end

    // Write the fields of each profile while a frame that took it is in flight
    `TB_WAIT_UNTIL(mix_in_flight(1) > 0 && mix_in_flight(3) > 0, WAIT_ADMIT_CYCLES,
                   "frames in flight on both 8PSK profiles", traffic_state())
    mix_refuse_isi_writes(1);
    mix_refuse_isi_writes(3);
    `TB_WAIT_UNTIL(mix_in_flight(0) > 0 && mix_in_flight(2) > 0, WAIT_ADMIT_CYCLES,
                   "frames in flight on both QPSK profiles", traffic_state())
    mix_refuse_isi_writes(0);
    mix_refuse_isi_writes(2);
    wait_done("mixed modulations");

    // Admit frames, then turn profile 1 to QPSK and profile 0 to 8PSK under them
    //
    // The second and third frames get their samples only after the rewrite,
    // so their length checks must still count the samples of their snapshot.
    held.push_back(mix_frame("mix8_r05_2048", 2, 0, 1, 8, 2));
    held.push_back(mix_frame("mix8_c576_z96", 0, 1, 1, 4, 2));
    held.push_back(mix_frame("mixq_r05_2048", 2, 0, 0, 4, 2));
    mix_send(held[0]);
    send_desc(held[1]);
    mix_note(held[1]);
    send_desc(held[2]);
    mix_note(held[2]);
    wait_admitted(held[2]);
    mix_set_modulation(1, 0);
    mix_set_modulation(0, 1);
    rewrite_done = cycle;
    foreach (held[i])
      if (held[i].stat_cycle >= 0) sb.fail($sformatf("frame %0d left before its profile was rewritten", held[i].id));
    send_samples(held[1]);
    send_samples(held[2]);

    // Decode frames of the new modulations on the same taps
    mix_send(mix_frame("mixq8_r05_2048", 0, 0, 1, 3, 2));
    mix_send(mix_frame("mix8q_r05_2048", 0, 0, 0, 3, 2));
    mix_send(mix_frame("mixq8_r05_2048", 1, 0, 1, 3, 2));
    wait_done("profiles turned under admitted frames");
    $display("[%0d] profiles rewritten at cycle %0d, held frames out at cycles %0d, %0d and %0d", cycle, rewrite_done,
             held[0].stat_cycle, held[1].stat_cycle, held[2].stat_cycle);
    for (int q = 0; q < 4; q++) apb_check(est_ctrl_addr(q), isi_prof[q].est, '1, $sformatf("ISI_EST[%0d] at the end", q));
    wait_cycles(4);
    check_counters();
    mix_report();
  endtask

  // Equalizer passes that alternate modulation back to back, and an abort of
  // an 8PSK pass followed by a QPSK frame
  //
  // A frame's next equalizer pass must wait for its decoder pass, so a pass
  // that starts within MIX_BACK_TO_BACK cycles of the previous pass's done
  // belongs to the other frame. With one frame of each modulation in the
  // block, each such start is a change of modulation.
  task automatic test_psk8_mix_switch();
    srg_frame frame[2];
    srg_frame after;
    int first;
    int switches;
    longint abort_cycle;
    longint qpsk_start;

    setup_block('{"c480_z160", "c64_z32", "c1536_z256"}, '{mix_qpsk_name, mix_psk8_name});
    mix_set_modulation(1, 1);
    set_traffic(0, 0, 0, 0);
    pass_trace = 1;

    // Run one frame of each modulation through every pass at one iteration a pass
    //
    // The code has few entries, so a decoder pass is shorter than an
    // equalizer pass on both builds and each frame waits for the equalizer.
    first = mix_pass.size();
    frame[0] = mix_frame("mix8_noisy_c480_z160", 0, 0, 1, 8, 1);
    frame[1] = mix_frame("mixq_noisy_c480_z160", 0, 0, 0, 8, 1);
    foreach (frame[i]) begin
      mix_send(frame[i]);
      expect_no_stop(frame[i], "to keep both frames in the loop");
    end
    wait_done("one frame of each modulation");

    // Count the starts back to back with the previous done
    switches = 0;
    for (int i = first + 1; i < mix_pass.size(); i++) begin
      longint length;
      longint previous;
      if (mix_pass[i-1].done < 0 || mix_pass[i].start > mix_pass[i-1].done + MIX_BACK_TO_BACK) continue;
      switches++;
      length = mix_pass[i].done - mix_pass[i].start;
      previous = mix_pass[i-1].done - mix_pass[i-1].start;
      $display("psk8_mix: pass %0d starts %0d cycles after pass %0d ends, %0d cycles after %0d", i - first,
               mix_pass[i].start - mix_pass[i-1].done, i - 1 - first, length, previous);
      if (length == previous) sb.fail($sformatf("passes %0d and %0d, of two modulations, both take %0d cycles",
                                              i - 1 - first, i - first, length));
    end
    $display("psk8_mix: %0d of %0d equalizer passes started back to back with the other frame's pass", switches,
             mix_pass.size() - first);
    if (mix_pass.size() - first != 16) sb.fail($sformatf("%0d equalizer passes, expected 16", mix_pass.size() - first));
    if (switches < 8) sb.fail("fewer than eight back-to-back changes of modulation at the equalizer");

    // Abort an 8PSK pass and let a QPSK frame in at once
    first = mix_pass.size();
    frame[0] = mix_frame("mix8_noisy_c1536_z256", 1, 2, 1, 8, 4);
    mix_send(frame[0]);
    expect_no_stop(frame[0], "to be in its pass at the abort");
    `TB_WAIT_UNTIL(mix_pass.size() > first && mix_pass_running() && cycle >= mix_pass[first].start + 100,
                   WAIT_SHORT_CYCLES, "100 cycles into the 8PSK frame's first pass", traffic_state())
    abort_frames();
    abort_cycle = apb_done_cycle;
    after = mix_frame("mixq_c64_z32", 0, 1, 0, 2, 2);
    mix_send(after);
    wait_done("QPSK frame after the abort");
    if (mix_pass[first].done >= 0) sb.fail("the aborted 8PSK pass sent eq_done");
    if (mix_pass.size() < first + 2) sb.fail("no equalizer pass after the abort");
    else begin
      qpsk_start = mix_pass[first+1].start;
      $display("psk8_mix: the QPSK pass started %0d cycles after the abort and %0d after its frame's last sample",
               qpsk_start - abort_cycle, qpsk_start - after.last_sample_cycle);
      if (qpsk_start <= after.last_sample_cycle) sb.fail("the pass after the abort started before the QPSK frame filled");
    end
    wait_cycles(4);
    check_counters();
    if (sb.cnt_aborted != 1) sb.fail($sformatf("%0d frames aborted, expected 1", sb.cnt_aborted));
    mix_report();
  endtask

  // Converge a frame on its first pass behind an 8PSK frame that iterates
  task automatic test_psk8_mix_early();
    string fast_set[2] = '{"mixq_clean_r05_2048", "mix8_clean_r05_2048"};
    int fast_isi[2] = '{1, 0};

    setup_block('{"r05_2048"}, '{mix_psk8_name, mix_qpsk_name});
    mix_set_modulation(0, 1);
    pass_trace = 1;
    foreach (fast_set[round]) begin
      srg_frame slow;
      srg_frame fast;
      int stops;
      stops = mix_stop_cycle.size();
      slow = mix_frame("mix8_noisy_r05_2048", round, 0, 0, 8, 4);
      fast = mix_frame(fast_set[round], round, 0, fast_isi[round], 8, 4);
      mix_send(slow);
      mix_send(fast);
      expect_no_stop(slow, "so that the first stop is the younger frame's");
      if (fast.exp_stat[`SRG_STAT_OUTER] != 1 || !fast.exp_stat[`SRG_STAT_CONVERGED])
        sb.fail($sformatf("%s does not converge on its first pass in the model", fast.name));
      wait_done($sformatf("%s behind an 8PSK frame", mix_mod_name(fast.isi.psk8())));
      if (mix_stop_cycle.size() == stops || mix_stop_cycle[stops] >= slow.first_valid_cycle)
        sb.fail($sformatf("%s did not stop while the 8PSK frame was in the loop", fast.name));
      else
        $display("psk8_mix: %s stopped at cycle %0d, the 8PSK frame sent its first word at cycle %0d", fast.name,
                 mix_stop_cycle[stops], slow.first_valid_cycle);
      if (fast.stat_cycle <= slow.stat_cycle) sb.fail($sformatf("%s left ahead of the older frame", fast.name));
    end
    wait_cycles(4);
    check_counters();
    mix_report();
  endtask

  // Abort with both frames in flight and one of them in an 8PSK pass, then decode again
  task automatic test_psk8_mix_abort();
    srg_frame frame[3];
    int first;
    int half;
    int expected_aborts;

    setup_block('{"r05_2048", "c576_z96", "c64_z32", "c256_z64"}, '{mix_psk8_name, mix_qpsk_name});
    mix_set_modulation(0, 1);
    set_traffic(10, 0, 0, 0);

    // Abort two 8PSK frames in the loop, in a later pass, with a QPSK frame filling
    first = mix_pass.size();
    frame[0] = mix_frame("mix8_noisy_r05_2048", 2, 0, 0, 8, 4);
    frame[1] = mix_frame("mix8_noisy_c576_z96", 0, 1, 0, 8, 4);
    frame[2] = mix_frame("mixq_noisy_c256_z64", 0, 3, 1, 8, 4);
    mix_send(frame[0]);
    mix_send(frame[1]);
    expect_no_stop(frame[0], "to be in the loop at the first abort");
    expect_no_stop(frame[1], "to be in the loop at the first abort");
    send_desc(frame[2]);
    mix_note(frame[2]);
    half = frame[2].sample.size() / 2;
    send_samples(frame[2], 0, half);
    `TB_WAIT_UNTIL(mix_pass.size() >= first + 3 && mix_pass_running() && cycle >= mix_pass[mix_pass.size()-1].start + 50
                   && frame[2].admit_cycle >= 0 && sym_q.size() == 0, WAIT_PASS_CYCLES,
                   "a third 8PSK pass running and half of the QPSK frame taken before the first abort",
                   $sformatf("%0d passes, filling %s, %s", mix_pass.size() - first, frame_state(frame[2]),
                             traffic_state()))
    abort_frames();
    expected_aborts = 3;
    send_samples(frame[2], half);
    mix_send(mix_frame("mix8_r05_2048", 3, 0, 0, 4, 2));
    mix_send(mix_frame("mixq_c64_z32", 1, 2, 1, 2, 2));
    wait_done("abort of two 8PSK frames");

    // Abort an 8PSK frame in its first pass with a QPSK frame filled behind it
    first = mix_pass.size();
    frame[0] = mix_frame("mix8_noisy_r05_2048", 3, 0, 0, 8, 4);
    frame[1] = mix_frame("mixq_noisy_c256_z64", 1, 3, 1, 8, 4);
    mix_send(frame[0]);
    mix_send(frame[1]);
    expect_no_stop(frame[0], "to be in its first pass at the second abort");
    expect_no_stop(frame[1], "to wait in the loop at the second abort");
    `TB_WAIT_UNTIL(frame[1].last_sample_cycle >= 0 && cycle >= frame[1].last_sample_cycle + MIX_FILL_LAG
                   && mix_pass.size() == first + 1 && mix_pass_running(), WAIT_SHORT_CYCLES,
                   "the QPSK frame filled during the 8PSK frame's first pass",
                   $sformatf("%0d passes, %s, %s", mix_pass.size() - first, frame_state(frame[1]), traffic_state()))
    abort_frames();
    expected_aborts += 2;
    mix_send(mix_frame("mixq_c64_z32", 2, 2, 1, 2, 2));
    mix_send(mix_frame("mix8_c576_z96", 1, 1, 0, 4, 2));
    mix_send(mix_frame("mixq_c64_z32", 3, 2, 1, 1, 1));
    mix_send(mix_frame("mix8_c64_z32", 0, 2, 0, 2, 2));
    wait_done("abort in an 8PSK first pass");
    wait_cycles(4);
    check_counters();
    if (sb.cnt_aborted != expected_aborts)
      sb.fail($sformatf("%0d frames aborted, expected %0d", sb.cnt_aborted, expected_aborts));
    mix_report();
  endtask

  // Abort 8PSK and QPSK passes at a sweep of cycles into the pass, then decode again
  //
  // The offset grows by 37 cycles every second round, so the aborts of each
  // modulation fall on both cycles of an 8PSK step and reach the backward
  // recursions and the LLR units. A QPSK pass of c256_z64 can end before 300
  // cycles, so its offset wraps after 259. The pass cut is the first, second
  // or third of its frame in turn.
  task automatic test_psk8_abort_sweep();
    localparam int Rounds = 32;
    srg_frame frame;
    int first;
    int pass;
    int offset;

    setup_block('{"r05_2048", "c576_z96", "c64_z32", "c256_z64"}, '{mix_psk8_name, mix_qpsk_name});
    mix_set_modulation(0, 1);
    set_traffic(10, 0, 0, 0);

    for (int round = 0; round < Rounds; round++) begin
      // Send one noisy frame, 8PSK and QPSK in turn
      first = mix_pass.size();
      if (round % 2 == 0) frame = mix_frame("mix8_noisy_c576_z96", (round / 2) % 2, 1, 0, 8, 4);
      else frame = mix_frame("mixq_noisy_c256_z64", (round / 2) % 2, 3, 1, 8, 4);
      mix_send(frame);
      expect_no_stop(frame, "to be in the loop at its abort");
      pass = round % 3;
      offset = round % 2 == 0 ? 37 * (round / 2) : 37 * ((round / 2) % 8);

      // Abort at the chosen cycle of the chosen pass
      `TB_WAIT_UNTIL(mix_pass.size() >= first + pass + 1 && mix_pass_running()
                     && cycle >= mix_pass[mix_pass.size()-1].start + longint'(offset), WAIT_PASS_CYCLES,
                     $sformatf("pass %0d of round %0d running for %0d cycles", pass, round, offset),
                     $sformatf("%0d passes, %s, %s", mix_pass.size() - first, frame_state(frame), traffic_state()))
      $display("[%0d] round %0d: abort of a %s frame in pass %0d, %0d cycles after its start", cycle, round,
               mix_mod_name(frame.isi.psk8()), pass, cycle - mix_pass[mix_pass.size()-1].start);
      abort_frames();
      wait_done($sformatf("abort of round %0d", round));
    end

    // Decode frames of both modulations after the aborts
    mix_send(mix_frame("mix8_c576_z96", 0, 1, 0, 4, 2));
    mix_send(mix_frame("mixq_c64_z32", 0, 2, 1, 2, 2));
    mix_send(mix_frame("mix8_c64_z32", 1, 2, 0, 2, 2));
    wait_done("decode after the sweep");
    wait_cycles(4);
    check_counters();
    if (sb.cnt_aborted != Rounds) sb.fail($sformatf("%0d frames aborted, expected %0d", sb.cnt_aborted, Rounds));
    mix_report();
  endtask

  // Reset in an 8PSK pass, with an APB access and a descriptor offered in the
  // first cycle after reset, then frames of both modulations
  task automatic test_psk8_mix_reset();
    srg_frame frame;
    int first;
    int edges;
    bit [31:0] data;

    setup_block('{"r05_2048", "c576_z96"}, '{mix_qpsk_name, mix_psk8_name});
    mix_set_modulation(1, 1);
    set_traffic(20, 20, 20, 20);
    first = mix_pass.size();
    frame = mix_frame("mix8_noisy_r05_2048", 0, 0, 1, 8, 4);
    mix_send(frame);
    expect_no_stop(frame, "to be in its pass at the reset");
    mix_send(mix_frame("mixq_r05_2048", 0, 0, 0, 4, 2));
    `TB_WAIT_UNTIL(mix_pass.size() == first + 1 && mix_pass_running() && cycle >= mix_pass[first].start + 200,
                   WAIT_SHORT_CYCLES, "200 cycles into the 8PSK frame's first pass", traffic_state())
    $display("[%0d] reset in an 8PSK pass, %0d frames pending", cycle, sb.pending.size());

    // Reset, with an APB write of CTRL set up in its last cycle
    set_traffic(0, 0, 20, 20);
    enter_reset();
    wait_cycles(5);
    apb_busy = 1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= `SRG_REG_CTRL;
    pwdata <= 32'h1;
    frame = file_frame("mix8_r05_2048", 1, 0, 1, 2, 2);
    send_frame(frame);
    if (frame.exp_result != 1) sb.fail("the frame offered at release is not rejected for its code profile");
    sources_off = 0;
    sources_on_cycle = cycle + 1;
    @(posedge clk);

    // Release reset with the access and the descriptor offered in the same cycle
    //
    // No ready may be high in the cycle in which rst_n rises or in the cycle
    // after the edge that first samples it high.
    rst_n <= 1'b1;
    penable <= 1'b1;
    edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (edges <= 2 && (pready || desc_tready || sym_tready))
        sb.fail($sformatf("ready high %0d edges after rst_n rose: PREADY %0d, descriptor %0d, sample %0d", edges,
                          pready, desc_tready, sym_tready));
      if (pready) break;
      if (edges > 1000) begin
        sb.fail("APB write after reset never completed");
        break;
      end
    end
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 0;
    ctrl_shadow = 32'h1;
    $display("[%0d] APB write offered at release completed %0d edges later", cycle, edges);
    wait_admitted(frame);
    wait_done("8PSK frame rejected after reset");

    // Check what reset clears, then program both modulations again
    apb_check(`SRG_REG_PROF_VALID, 32'h0, '1, "PROF_VALID after reset");
    apb_check(est_ctrl_addr(1), 32'h0, '1, "ISI_EST[1] after reset");
    apb_check(extra_addr(1, 0), 32'h0, '1, "ISI_EXTRA_LO[1] after reset");
    apb_check(`SRG_REG_CODE_HDR, code_prof[0].hdr, '1, "CODE_HDR[0] kept by reset");
    validate_code(0);
    validate_code(1);
    load_isi(0, mix_qpsk_name);
    load_isi(1, mix_psk8_name);
    mix_set_modulation(1, 1);
    set_traffic(20, 20, 20, 20);
    mix_send(mix_frame("mix8_r05_2048", 1, 0, 1, 4, 2));
    mix_send(mix_frame("mixq_r05_2048", 1, 0, 0, 4, 2));
    mix_send(mix_frame("mix8_c576_z96", 1, 1, 1, 3, 2));
    mix_send(mix_frame("mixq_r05_2048", 2, 0, 0, 4, 2));
    wait_done("both modulations after reset");
    wait_cycles(4);
    check_counters();
    apb_read(`SRG_REG_STATUS, data);
    if (data[0] != 1'b1 || data[6:4] != 0) sb.fail($sformatf("STATUS %08h when idle", data));
    mix_report();
  endtask

  // Abort an 8PSK frame's first pass at two offsets one cycle apart
  //
  // A step takes two cycles and the pass schedule is the same in both rounds,
  // so one of the two aborts comes in the first cycle of a step.
  task automatic test_psk8_mix_abort_step();
    srg_frame frame;
    int first;

    setup_block('{"c1536_z256", "c64_z32"}, '{mix_qpsk_name, mix_psk8_name});
    mix_set_modulation(1, 1);
    set_traffic(0, 0, 0, 0);
    for (int round = 0; round < 2; round++) begin
      longint offset;
      first = mix_pass.size();
      frame = mix_frame("mix8_noisy_c1536_z256", round, 0, 1, 8, 4);
      mix_send(frame);
      expect_no_stop(frame, "to be in its pass at the abort");
      `TB_WAIT_UNTIL(mix_pass.size() > first && mix_pass_running() && cycle >= mix_pass[first].start + 100 + longint'(round),
                     WAIT_SHORT_CYCLES, "the abort point in the 8PSK frame's first pass", traffic_state())
      offset = cycle - mix_pass[first].start;
      abort_frames();
      $display("[%0d] abort %0d started %0d cycles into the 8PSK pass and completed %0d cycles into it", cycle, round,
               offset, apb_done_cycle - mix_pass[first].start);
      mix_send(mix_frame("mixq_c64_z32", round, 1, 0, 2, 2));
      wait_done($sformatf("QPSK frame after abort %0d", round));
      if (mix_pass[first].done >= 0) sb.fail($sformatf("the 8PSK pass of abort %0d sent eq_done", round));
    end
    wait_cycles(4);
    check_counters();
    if (sb.cnt_aborted != 2) sb.fail($sformatf("%0d frames aborted, expected 2", sb.cnt_aborted));
    mix_report();
  endtask

  // Run a test of this file, and tell whether the name is one of them
`ifndef SRG_TB_LISTED_TESTS
`define SRG_TB_TEST_psk8_mix_profiles
`define SRG_TB_TEST_psk8_mix_switch
`define SRG_TB_TEST_psk8_mix_early
`define SRG_TB_TEST_psk8_mix_abort
`define SRG_TB_TEST_psk8_mix_reset
`define SRG_TB_TEST_psk8_mix_abort_step
`define SRG_TB_TEST_psk8_abort_sweep
`endif

  task automatic run_psk8_mix_test(string name, output bit found);
    found = 1;
    case (name)
`ifdef SRG_TB_TEST_psk8_mix_profiles
      "psk8_mix_profiles": test_psk8_mix_profiles();
`endif
`ifdef SRG_TB_TEST_psk8_mix_switch
      "psk8_mix_switch": test_psk8_mix_switch();
`endif
`ifdef SRG_TB_TEST_psk8_mix_early
      "psk8_mix_early": test_psk8_mix_early();
`endif
`ifdef SRG_TB_TEST_psk8_mix_abort
      "psk8_mix_abort": test_psk8_mix_abort();
`endif
`ifdef SRG_TB_TEST_psk8_mix_reset
      "psk8_mix_reset": test_psk8_mix_reset();
`endif
`ifdef SRG_TB_TEST_psk8_mix_abort_step
      "psk8_mix_abort_step": test_psk8_mix_abort_step();
`endif
`ifdef SRG_TB_TEST_psk8_abort_sweep
      "psk8_abort_sweep": test_psk8_abort_sweep();
`endif
      default: found = 0;
    endcase
  endtask
