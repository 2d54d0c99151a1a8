// Srirangam-FTN random top-level regression

  // Codes of the reduced build and the noise levels of their frame sets (dv/tb/tests.mk)
  string rnd_codes[$] = '{"r05_2048", "c1536_z256", "c1792_z224", "c1088_l32", "c960_z192", "c640_z160",
                          "c576_z96", "c480_z160", "c320_z32", "c288_z96", "c256_z64", "c192_z96", "c64_z32"};
  string rnd_levels[5] = '{"clean", "high", "mid", "low", "fail"};
  int rnd_level_weight[5] = '{15, 30, 25, 15, 15};
  localparam int RND_SET_FRAMES = 4;

  // Steps of the random run
  typedef enum int {
    EV_FRAME,
    EV_BAD_CODE,
    EV_BAD_ISI,
    EV_BAD_BOTH,
    EV_SHORT,
    EV_LONG,
    EV_ABORT,
    EV_FLUSH,
    EV_CODE_REWRITE,
    EV_ISI_REWRITE,
    EV_TRAFFIC,
    EV_HOLD,
    EV_IDLE_CHECK,
    EV_EST_READ,
    EV_PILOT_SEQ,
    EV_KINDS
  } rnd_event_t;

  int rnd_event_weight[EV_KINDS] = '{50, 3, 3, 1, 3, 3, 4, 3, 4, 3, 6, 3, 3, 3, 1};
  string rnd_event_name[EV_KINDS] = '{"frame", "bad code", "bad ISI", "bad code and ISI", "short", "long",
                                      "abort", "flush", "code rewrite", "ISI rewrite", "traffic", "hold",
                                      "idle check", "estimate read", "pilot sequence"};
  int rnd_event_count[EV_KINDS];

  // Run statistics
  string rnd_code_name[4];
  srg_frame rnd_sent[$];
  int rnd_frames_target = 60;
  int rnd_rewrites_in_flight = 0;
  int rnd_stop_inner[5];
  int rnd_not_converged = 0;
  int rnd_est_modes[4];

  // 8PSK draws, on with +random_psk8=1
  //
  // With them off the run draws exactly as before, so the QPSK seeds keep
  // their traffic. An 8PSK frame comes from the rnd8 or rnd8p sets, built on
  // the 8PSK tap set, which its profiles then most often hold.
  bit rnd_psk8 = 0;
  string rnd_psk8_isi = BUILD_ISI_MEM == 2 ? "ftn080_psk8_m2" : "ftn080_psk8_m3";
  int rnd_psk8_sent = 0;
  int rnd_psk8_decoded = 0;
  int rnd_psk8_preambles = 0;

  // Fail a run in which no output moves for too long
  longint rnd_stall_limit = 200000;
  bit rnd_watch = 0;
  longint rnd_progress_cycle = 0;

  always @(posedge clk) begin : rnd_stall_watchdog
    if (!rnd_watch || sb.pending.size() == 0 || (bits_tvalid && bits_tready)
        || (stat_tvalid && stat_tready_port)) begin
      rnd_progress_cycle = cycle;
    end else if (cycle - rnd_progress_cycle > rnd_stall_limit) begin
      $display("tb: %s: %0d frames pending, %0d descriptors and %0d samples queued", test_name,
               sb.pending.size(), desc_q.size(), sym_q.size());
      $fatal(1, "stall watchdog: no output transfer for %0d cycles with frames pending", rnd_stall_limit);
    end
  end

  // Draw an index from a weight table
  function automatic int rnd_weighted(int weight[]);
    int total;
    int pick;
    total = 0;
    foreach (weight[i]) total += weight[i];
    pick = $urandom_range(total - 1);
    foreach (weight[i]) begin
      if (pick < weight[i]) return i;
      pick -= weight[i];
    end
    return 0;
  endfunction

  // Pick a profile slot that is valid or invalid, -1 when there is none
  function automatic int rnd_slot(bit [3:0] valid, bit want_valid);
    int slots[$];
    for (int s = 0; s < 4; s++) if (valid[s] == want_valid) slots.push_back(s);
    if (slots.size() == 0) return -1;
    return slots[$urandom_range(slots.size() - 1)];
  endfunction

  // Taps that the frame sets of a profile's modulation were built with
  function automatic string rnd_matched_name(int q);
    if (rnd_psk8 && isi_prof[q].psk8()) return rnd_psk8_isi;
    return isi_name[0];
  endfunction

  // Pick a valid ISI profile, most often one with the taps that the frame sets were built with
  function automatic int rnd_matched_isi();
    int slots[$];
    for (int q = 0; q < 4; q++) if (isi_valid[q] && isi_prof[q].name == rnd_matched_name(q)) slots.push_back(q);
    if (slots.size() == 0 || $urandom_range(99) < 30) return rnd_slot(isi_valid, 1);
    return slots[$urandom_range(slots.size() - 1)];
  endfunction

  // Queue a frame and note it
  function automatic void rnd_send(srg_frame frame);
    send_frame(frame);
    rnd_sent.push_back(frame);
    if (frame.isi.psk8()) rnd_psk8_sent++;
  endfunction

  // Draw an ISI_EST value, estimation off in about half of the draws
  function automatic bit [31:0] rnd_est_value();
    int mode;
    mode = $urandom_range(99) < 45 ? 0 : $urandom_range(1, 3);
    return est_value(mode, 1 << $urandom_range(3));
  endfunction

  // Draw MODULATION for a profile of the named taps, mostly 8PSK on the 8PSK taps
  function automatic bit rnd_modulation(string name);
    if (!rnd_psk8) return 0;
    return $urandom_range(99) < (name == rnd_psk8_isi ? 85 : 25);
  endfunction

  // Make a decodable frame on the profiles in slots p and q
  //
  // A frame on a profile with a preamble comes from the rndp sets, whose
  // preamble holds eight periods, and keeps its last P pilot samples. The
  // preamble repeats every 16 symbols, so these are the preamble of the
  // profile's period count, sent after pilot symbols instead of random ones.
  function automatic srg_frame rnd_frame(int p, int q, string level = "", int outer = 0, int inner = 0);
    srg_frame frame;
    int pick;
    int sigma;
    int cut;
    if (level == "") level = rnd_levels[rnd_weighted(rnd_level_weight)];
    if (outer == 0) outer = $urandom_range(1, 8);
    if (inner == 0) inner = $urandom_range(1, 4);
    if (isi_prof[q].pilot_len() == 0) begin
      frame = file_frame({isi_prof[q].psk8() ? "rnd8_" : "rnd_", rnd_code_name[p], "_", level},
                         $urandom_range(RND_SET_FRAMES - 1), p, q, outer, inner);
    end else begin
      frame = file_frame({isi_prof[q].psk8() ? "rnd8p_" : "rndp_", rnd_code_name[p], "_", level},
                         $urandom_range(RND_SET_FRAMES - 1), p, q, outer, inner);
      cut = `SRG_PILOT_PREFIX + 8 * `SRG_PILOT_PERIOD - isi_prof[q].pilot_len();
      frame.sample = frame.sample[cut:$];
      rnd_est_modes[isi_prof[q].est_mode()]++;
    end

    // Move the noise scale off the set's value now and then
    pick = $urandom_range(99);
    sigma = int'(frame.desc[`SRG_DESC_SCALE]);
    if (pick < 4) sigma = pick[0] ? 255 : 0;
    else if (pick < 10) sigma = $urandom_range(255);
    else if (pick < 20) sigma = sigma + $urandom_range(sigma) - sigma / 2;
    if (sigma > 255) sigma = 255;
    frame.desc[`SRG_DESC_SCALE] = 8'(sigma);
    return frame;
  endfunction

  // Make a frame with a random sample count that names the given slots
  function automatic srg_frame rnd_junk_frame(string name, int p, int q);
    srg_frame frame;
    frame = new_frame(name, p, q, $urandom_range(255), $urandom_range(1, 8), $urandom_range(1, 4));
    random_samples(frame, $urandom_range(1, 1200));
    return frame;
  endfunction

  // Wait until every queued descriptor has been accepted
  task automatic rnd_drain_descriptors();
    `TB_WAIT_UNTIL(desc_q.size() == 0 && !desc_tvalid, WAIT_ADMIT_CYCLES, "every queued descriptor taken",
                   $sformatf("desc_tvalid %0d, %s", desc_tvalid, traffic_state()))
  endtask

  // Wait until the block reports IDLE
  task automatic rnd_wait_idle();
    bit [31:0] data;
    longint start;
    wait_done("random traffic");
    start = cycle;
    waiting_for = "STATUS.IDLE with no slot in use";
    forever begin
      apb_read(`SRG_REG_STATUS, data);
      if (data[0] && data[6:4] == 0) break;
      if (cycle - start >= WAIT_SHORT_CYCLES) wait_expired(waiting_for, WAIT_SHORT_CYCLES, $sformatf("STATUS %08h", data));
      wait_cycles(16);
    end
    wait_ended(start, WAIT_SHORT_CYCLES);
  endtask

  // Send a frame of each rejection kind
  task automatic rnd_reject(rnd_event_t kind);
    srg_frame frame;
    int p;
    int q;
    int samples;
    p = rnd_slot(code_valid, 1);
    q = rnd_slot(isi_valid, 1);
    case (kind)
      EV_BAD_CODE, EV_BAD_BOTH: begin
        if (rnd_slot(code_valid, 0) < 0) rnd_clear_code(p);
        if (kind == EV_BAD_BOTH && rnd_slot(isi_valid, 0) < 0) rnd_clear_isi(q);
        frame = rnd_junk_frame(kind == EV_BAD_BOTH ? "bad code and ISI" : "bad code", rnd_slot(code_valid, 0),
                               kind == EV_BAD_BOTH ? rnd_slot(isi_valid, 0) : $urandom_range(3));
      end
      EV_BAD_ISI: begin
        if (rnd_slot(isi_valid, 0) < 0) rnd_clear_isi(q);
        frame = rnd_junk_frame("bad ISI", rnd_slot(code_valid, 1), rnd_slot(isi_valid, 0));
      end
      EV_SHORT: begin
        frame = rnd_frame(p, q);
        samples = $urandom_range(1, frame.sample.size() - 1);
        frame.sample = frame.sample[0:samples-1];
        frame.name = {frame.name, " short"};
      end
      default: begin
        frame = rnd_frame(p, q);
        random_samples(frame, $urandom_range(1, 300));
        frame.name = {frame.name, " long"};
      end
    endcase
    rnd_send(frame);
    if (frame.exp_result == 0) sb.fail($sformatf("frame %0d (%s) is not rejected by the rules", frame.id, frame.name));
  endtask

  // Clear one profile with no descriptor waiting, keeping one valid profile of each kind
  task automatic rnd_clear_code(int p);
    rnd_drain_descriptors();
    if ($countones(code_valid) > 1) invalidate_code(p);
  endtask

  task automatic rnd_clear_isi(int q);
    rnd_drain_descriptors();
    if ($countones(isi_valid) > 1) invalidate_isi(q);
  endtask

  // Pick the slot of a frame in flight, or any slot
  function automatic int rnd_busy_slot(bit isi);
    int slots[$];
    foreach (sb.pending[i])
      if (sb.pending[i].exp_result == 0 && sb.pending[i].first_valid_cycle < 0)
        slots.push_back(isi ? sb.pending[i].isi_id() : sb.pending[i].code_id());
    if (slots.size() == 0) return $urandom_range(3);
    return slots[$urandom_range(slots.size() - 1)];
  endfunction

  // Count decodable frames on a slot that have not yet sent a word
  function automatic int rnd_in_flight(int slot, bit isi);
    int count;
    count = 0;
    foreach (sb.pending[i])
      if (sb.pending[i].exp_result == 0 && sb.pending[i].first_valid_cycle < 0
          && (isi ? sb.pending[i].isi_id() : sb.pending[i].code_id()) == slot)
        count++;
    return count;
  endfunction

  // Rewrite a code profile, often while a frame that took a snapshot of it is in flight
  task automatic rnd_code_rewrite(bit force_in_flight);
    srg_code code;
    srg_frame frame;
    string name;
    int p;
    int count_before;
    int count_after;

    // Put a long frame on the largest valid code when one in flight is wanted
    if (force_in_flight) begin
      p = rnd_slot(code_valid, 1);
      for (int s = 0; s < 4; s++) if (code_valid[s] && code_prof[s].n() > code_prof[p].n()) p = s;
      frame = rnd_frame(p, rnd_slot(isi_valid, 1), "fail", 8, 4);
      rnd_send(frame);
      wait_admitted(frame, WAIT_ADMIT_CYCLES);
    end
    rnd_drain_descriptors();
    if (!force_in_flight) p = rnd_busy_slot(0);
    count_before = rnd_in_flight(p, 0);
    if (code_valid[p]) invalidate_code(p);

    // Name the cleared profile in a frame now and then
    if ($urandom_range(1) != 0) begin
      frame = rnd_junk_frame("bad code in rewrite", p, rnd_slot(isi_valid, 1));
      rnd_send(frame);
      wait_admitted(frame, WAIT_ADMIT_CYCLES);
    end

    name = rnd_codes[$urandom_range(rnd_codes.size() - 1)];
    code = new(name);
    if (!code.load({cases_dir, "/", name, ".code"})) sb.fail($sformatf("cannot load code %s", name));
    write_code(p, code);
    rnd_code_name[p] = name;
    if (force_in_flight || $urandom_range(99) < 85 || $countones(code_valid) == 0) validate_code(p);
    count_after = rnd_in_flight(p, 0);
    $display("[%0d] code profile %0d rewritten to %s, valid %0d, frames in flight on it %0d before and %0d after",
             cycle, p, name, code_valid[p], count_before, count_after);
    if (count_after > 0) rnd_rewrites_in_flight++;
    if (force_in_flight && count_after == 0) sb.fail("the frame held for the code rewrite left before the rewrite ended");
  endtask

  // Rewrite an ISI profile
  task automatic rnd_isi_rewrite();
    srg_isi isi;
    srg_frame frame;
    string name;
    int q;
    int count_before;
    rnd_drain_descriptors();
    q = rnd_busy_slot(1);
    count_before = rnd_in_flight(q, 1);
    if (isi_valid[q]) invalidate_isi(q);
    if ($urandom_range(1) != 0) begin
      frame = rnd_junk_frame("bad ISI in rewrite", rnd_slot(code_valid, 1), q);
      rnd_send(frame);
      wait_admitted(frame, WAIT_ADMIT_CYCLES);
    end
    if (rnd_psk8 && $urandom_range(3) == 0) name = rnd_psk8_isi;
    else name = isi_name[$urandom_range(3)];
    isi = new(name);
    if (!isi.load({cases_dir, "/", name, ".isi"})) sb.fail($sformatf("cannot load ISI profile %s", name));
    apb_write(taps_addr(q, 0), isi.lo);
    apb_write(taps_addr(q, 1), isi.hi);

    // Write the extra taps too, which only the 8PSK tap set has
    if (rnd_psk8) begin
      apb_write(extra_addr(q, 0), isi.extra_lo);
      apb_write(extra_addr(q, 1), isi.extra_hi);
    end
    isi.est = isi_prof[q].est;
    isi_prof[q] = isi;
    if (rnd_psk8) write_est(q, rnd_est_value() | (32'(rnd_modulation(name)) << `SRG_ISI_EST_MOD));
    else write_est(q, rnd_est_value());
    if ($urandom_range(99) < 85 || $countones(isi_valid) == 0) begin
      apb_write(`SRG_REG_PROF_VALID, prof_valid_word() | (32'h100 << q));
      isi_valid[q] = 1'b1;
    end
    $display("[%0d] ISI profile %0d rewritten to %s, valid %0d, frames in flight on it %0d before and %0d after",
             cycle, q, name, isi_valid[q], count_before, rnd_in_flight(q, 1));
  endtask

  // Abort at a random point, most often while a frame is not yet committed
  task automatic rnd_abort();
    longint limit;
    limit = cycle + 20000;
    while (cycle < limit) begin
      bit open;
      open = 0;
      foreach (sb.pending[i]) if (sb.pending[i].first_valid_cycle < 0) open = 1;
      if (open) break;
      @(posedge clk);
    end
    wait_cycles($urandom_range(0, 1500));
    abort_frames();
  endtask

  // Set FLUSH, let the block empty or not, and check that no descriptor is taken meanwhile
  //
  // abort_frames writes CTRL with FLUSH from the shadow, so an abort here
  // keeps FLUSH set.
  task automatic rnd_flush();
    longint flush_set;
    longint flush_clear;
    bit [31:0] data;
    bit emptied;
    set_ctrl(1, 1);
    flush_set = apb_done_cycle;
    emptied = 0;

    // Abort under FLUSH now and then
    if ($urandom_range(99) < 30) begin
      wait_cycles($urandom_range(0, 500));
      abort_frames();
    end
    if ($urandom_range(99) < 70) begin
      longint start;
      start = cycle;
      waiting_for = "STATUS.IDLE under FLUSH";
      forever begin
        apb_read(`SRG_REG_STATUS, data);
        if (data[0]) break;
        if (cycle - start >= WAIT_DRAIN_CYCLES)
          wait_expired(waiting_for, WAIT_DRAIN_CYCLES, $sformatf("STATUS %08h, %s", data, traffic_state()));
        wait_cycles(32);
      end
      wait_ended(start, WAIT_DRAIN_CYCLES);
      emptied = 1;
      apb_check(`SRG_REG_IRQ_STATUS, 32'h4, 32'h4, "EMPTY while flushed and idle");
    end else begin
      wait_cycles($urandom_range(0, 3000));
    end
    set_ctrl(1, 0);
    flush_clear = apb_done_cycle;
    $display("[%0d] flush from cycle %0d to %0d, block emptied %0d", cycle, flush_set, flush_clear, emptied);
    foreach (rnd_sent[i])
      if (rnd_sent[i].admit_cycle > flush_set && rnd_sent[i].admit_cycle < flush_clear)
        sb.fail($sformatf("frame %0d admitted in cycle %0d while FLUSH was set", rnd_sent[i].id,
                          rnd_sent[i].admit_cycle));
    if (emptied) begin
      apb_write(`SRG_REG_IRQ_STATUS, 32'h4);
      apb_check(`SRG_REG_IRQ_STATUS, 32'h0, 32'h4, "EMPTY after FLUSH cleared");
    end
  endtask

  // Draw new gaps and stalls
  task automatic rnd_traffic();
    int gaps[4] = '{0, 10, 30, 60};
    int stalls[5] = '{0, 20, 50, 80, 95};
    set_traffic(gaps[$urandom_range(3)], gaps[$urandom_range(3)], stalls[$urandom_range(4)],
                stalls[$urandom_range(4)]);
    desc_reserved_noise = $urandom_range(1) != 0;
    $display("[%0d] traffic: sample gaps %0d%%, descriptor gaps %0d%%, bits stalls %0d%%, status stalls %0d%%",
             cycle, sym_gap_pct, desc_gap_pct, bits_stall_pct, stat_stall_pct);
  endtask

  // Hold one or both outputs for a while
  task automatic rnd_hold();
    int which;
    which = $urandom_range(2);
    bits_hold = which != 1;
    stat_hold = which != 0;
    wait_cycles($urandom_range(100, 3000));
    bits_hold = 0;
    stat_hold = 0;
  endtask

  // Write another PILOT_SEQ, or put the reset value back
  //
  // The rndp sets use the reset value, so frames taken meanwhile decode
  // with an estimate that mixes the taps.
  task automatic rnd_pilot_seq();
    rnd_drain_descriptors();
    if (pilot_seq == `SRG_PILOT_SEQ_RESET) write_pilot_seq($urandom());
    else write_pilot_seq(`SRG_PILOT_SEQ_RESET);
  endtask

  // Check the counters and irq with nothing in flight
  task automatic rnd_idle_check();
    bit [31:0] status;
    bit [31:0] enable;
    rnd_wait_idle();
    wait_cycles(4);
    check_counters();
    check_estimate("at an idle check");
    apb_read(`SRG_REG_IRQ_STATUS, status);
    apb_read(`SRG_REG_IRQ_ENABLE, enable);
    wait_cycles(2);
    if (irq != ((status & enable & 32'h7) != 0))
      sb.fail($sformatf("irq %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", irq, status, enable));
  endtask

  // Plan the steps, with every kind of step at least once
  function automatic void rnd_plan(ref rnd_event_t plan[$], input int steps);
    int slots[$];
    plan.delete();
    for (int i = 0; i < steps; i++) plan.push_back(rnd_event_t'(rnd_weighted(rnd_event_weight)));
    for (int k = 1; k < EV_KINDS; k++) begin
      bit present;
      int at;
      present = 0;
      foreach (plan[i]) if (plan[i] == rnd_event_t'(k)) present = 1;
      if (present) continue;
      slots.delete();
      foreach (plan[i]) if (plan[i] == EV_FRAME) slots.push_back(i);
      at = slots[$urandom_range(slots.size() - 1)];
      plan[at] = rnd_event_t'(k);
    end
  endfunction

  task automatic test_random();
    rnd_event_t plan[$];
    bit code_rewrite_done;
    int step;
    int pilot_slot;
    int psk8_slot;
    string none[$];

    void'($value$plusargs("random_frames=%d", rnd_frames_target));
    void'($value$plusargs("stall_limit=%d", rnd_stall_limit));
    void'($value$plusargs("random_psk8=%d", rnd_psk8));

    // Load three codes and three ISI profiles, leaving slot 3 of each invalid
    rnd_codes.shuffle();
    setup_block(none, '{isi_name[0], isi_name[$urandom_range(3)], isi_name[$urandom_range(3)]});

    // Put the 8PSK taps in one of the other profiles, which starts as 8PSK
    psk8_slot = -1;
    if (rnd_psk8) begin
      psk8_slot = $urandom_range(1, 2);
      load_isi(psk8_slot, rnd_psk8_isi);
    end

    // Turn estimation on in at least one ISI profile, and draw the modulation
    pilot_slot = $urandom_range(2);
    for (int q = 0; q < 3; q++) begin
      bit [31:0] value;
      value = rnd_est_value();
      if (q == pilot_slot && value[`SRG_ISI_EST_MODE] == 0) value[`SRG_ISI_EST_MODE] = 2'($urandom_range(1, 3));
      value[`SRG_ISI_EST_MOD] = q == psk8_slot ? 1'b1 : rnd_modulation(isi_prof[q].name);
      if (value[`SRG_ISI_EST_MOD]) begin
        if (isi_valid[q]) invalidate_isi(q);
        write_est(q, value);
        validate_isi(q);
        $display("[%0d] ISI profile %0d (%s) is 8PSK", cycle, q, isi_prof[q].name);
      end else if (value != 0) begin
        set_est(q, int'(value[`SRG_ISI_EST_MODE]), 1 << value[`SRG_ISI_EST_PERIODS]);
      end
    end
    for (int p = 0; p < 3; p++) begin
      load_code(p, rnd_codes[p]);
      rnd_code_name[p] = rnd_codes[p];
    end
    rnd_code_name[3] = rnd_codes[3];
    apb_write(`SRG_REG_IRQ_ENABLE, 32'($urandom_range(7)));
    rnd_traffic();
    rnd_watch = 1;

    // Run the plan, then frames until the target is reached
    rnd_plan(plan, rnd_frames_target + rnd_frames_target / 2);
    code_rewrite_done = 0;
    step = 0;
    while (step < plan.size() || rnd_sent.size() < rnd_frames_target) begin
      rnd_event_t kind;
      int p;
      int q;
      kind = step < plan.size() ? plan[step] : EV_FRAME;
      step++;
      rnd_event_count[kind]++;
      `TB_WAIT_UNTIL(desc_q.size() < 2, WAIT_ADMIT_CYCLES, "room for a descriptor in the queue", traffic_state())
      $display("[%0d] step %0d: %s", cycle, step, rnd_event_name[kind]);
      case (kind)
        EV_FRAME: begin
          p = rnd_slot(code_valid, 1);
          q = rnd_matched_isi();
          rnd_send(rnd_frame(p, q));
        end
        EV_BAD_CODE, EV_BAD_ISI, EV_BAD_BOTH, EV_SHORT, EV_LONG: rnd_reject(kind);
        EV_ABORT: rnd_abort();
        EV_FLUSH: rnd_flush();
        EV_CODE_REWRITE: begin
          rnd_code_rewrite(!code_rewrite_done);
          code_rewrite_done = 1;
        end
        EV_ISI_REWRITE: rnd_isi_rewrite();
        EV_TRAFFIC: rnd_traffic();
        EV_HOLD: rnd_hold();
        EV_IDLE_CHECK: rnd_idle_check();
        EV_EST_READ: check_estimate("under random traffic");
        EV_PILOT_SEQ: rnd_pilot_seq();
        default: sb.fail($sformatf("unknown step %0d", kind));
      endcase
    end

    // Drain, then check the counters and the interrupt status
    rnd_wait_idle();
    rnd_watch = 0;
    wait_cycles(4);
    check_counters();
    check_estimate("at the end");
    apb_check(`SRG_REG_IRQ_STATUS, {30'd0, sb.cnt_rejected != 0, sb.checked != 0}, 32'h3, "IRQ_STATUS at the end");

    // Report what the seed exercised
    foreach (rnd_sent[i]) begin
      if (rnd_sent[i].exp_result != 0 || rnd_sent[i].bits_seen == 0) continue;
      if (rnd_sent[i].isi.psk8()) begin
        rnd_psk8_decoded++;
        if (rnd_sent[i].pilot_len > 0) rnd_psk8_preambles++;
      end
      if (rnd_sent[i].exp_stat[`SRG_STAT_CONVERGED]) rnd_stop_inner[rnd_sent[i].exp_stat[`SRG_STAT_INNER]]++;
      else rnd_not_converged++;
    end
    $display("random: %0d frames sent, %0d checked: %0d decoded, %0d converged, %0d rejected, %0d aborted",
             rnd_sent.size(), sb.checked, sb.cnt_decoded, sb.cnt_converged, sb.cnt_rejected, sb.cnt_aborted);
    $display("random: model stops at iterations 1 to 4: %0d %0d %0d %0d, not converged %0d", rnd_stop_inner[1],
             rnd_stop_inner[2], rnd_stop_inner[3], rnd_stop_inner[4], rnd_not_converged);
    $display("random: code rewrites with a frame in flight on the profile: %0d", rnd_rewrites_in_flight);
    $display("random: frames with a preamble in modes 1 to 3: %0d %0d %0d, %0d preambles completed, %0d estimate checks",
             rnd_est_modes[1], rnd_est_modes[2], rnd_est_modes[3], preambles.size(), est_checks);
    for (int k = 0; k < EV_KINDS; k++) $display("random: %0d steps of kind %s", rnd_event_count[k], rnd_event_name[k]);
    if (rnd_sent.size() < rnd_frames_target)
      sb.fail($sformatf("only %0d frames sent, %0d wanted", rnd_sent.size(), rnd_frames_target));
    if (rnd_rewrites_in_flight == 0) sb.fail("no code profile was rewritten under a frame in flight");
    if (preambles.size() == 0) sb.fail("no preamble was completed");
    if (rnd_psk8) begin
      $display("random: %0d 8PSK frames sent, %0d of them decoded, %0d of those with a preamble", rnd_psk8_sent,
               rnd_psk8_decoded, rnd_psk8_preambles);
      if (rnd_psk8_decoded == 0) sb.fail("no 8PSK frame was decoded");
    end
  endtask
