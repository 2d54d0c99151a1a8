// Srirangam-FTN testbench bus tasks

  // Wait a number of cycles
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until a condition holds, and fail the test when it has not after LIMIT cycles
  //
  // SEEN is evaluated only at the time-out, so it can describe the state
  // then. A wait also ends in the cycle before the watchdog would stop the
  // test, so a stuck wait fails with its own message. With +wait_trace
  // every wait prints its length, which is how the limits were measured.
`define TB_WAIT_UNTIL(COND, LIMIT, WHAT, SEEN) \
  begin \
    longint wait_start; \
    wait_start = cycle; \
    waiting_for = WHAT; \
    while (!(COND)) begin \
      if (cycle - wait_start >= longint'(LIMIT) || cycle >= max_cycles) \
        wait_expired(waiting_for, cycle - wait_start, SEEN); \
      @(posedge clk); \
    end \
    wait_ended(wait_start, LIMIT); \
  end

  bit wait_trace = 0;

  // Wait limits, about four times the longest wait seen on either build
  //
  // WAIT_ADMIT_CYCLES is for descriptors of the random test, which can wait
  // behind frames whose outputs are held or stalled, and was taken over
  // seeds 1 to 30.
  localparam longint WAIT_SHORT_CYCLES = 12000;
  localparam longint WAIT_PASS_CYCLES = 55000;
  localparam longint WAIT_ADMIT_CYCLES = 165000;
  localparam longint WAIT_DRAIN_CYCLES = 280000;
  localparam longint WAIT_THROUGHPUT_CYCLES = 1470000;

  // Limit of each of the two waits of an APB access, for the bus and for PREADY
  //
  // A PROF_VALID write that sets four code bits may take 4 x 300 cycles
  // plus a copy of up to 260 cycles for every descriptor taken meanwhile.
  localparam longint WAIT_APB_CYCLES = 12000;

  function automatic void wait_ended(longint start, longint limit);
    if (wait_trace) $display("[%0d] wait for %s: %0d of %0d cycles", cycle, waiting_for, cycle - start, limit);
    waiting_for = "";
  endfunction

  task automatic wait_expired(string what, longint waited, string seen);
    sb.fail($sformatf("wait for %s: not reached in %0d cycles%s, %s", what, waited,
                      cycle >= max_cycles ? ", the rest of the test's cycle limit" : "", seen));
    finish_test();
  endtask

  // Describe a frame's progress and the traffic in flight, for time-out messages
  function automatic string frame_state(srg_frame frame);
    if (frame.admit_cycle < 0) return $sformatf("frame %0d tag %04h not admitted", frame.id, frame.tag());
    return $sformatf("frame %0d tag %04h admitted in cycle %0d, %0d of %0d samples queued, %0d of %0d words out%s",
                     frame.id, frame.tag(), frame.admit_cycle, queued_samples(frame), frame.sample.size(),
                     frame.bits_seen, frame.exp_bits.size(), frame.stat_cycle >= 0 ? ", status out" : "");
  endfunction

  function automatic int queued_samples(srg_frame frame);
    int count;
    count = 0;
    foreach (sym_q[i]) if (sym_q[i].frame == frame) count++;
    return count;
  endfunction

  function automatic string traffic_state();
    string text;
    text = $sformatf("%0d descriptors and %0d samples queued, %0d frames pending, %0d equalizer and %0d decoder passes",
                     desc_q.size(), sym_q.size(), sb.pending.size(), eq_passes, dec_passes);
    if (sb.pending.size() != 0) text = {text, ", oldest ", frame_state(sb.pending[0])};
    return text;
  endfunction

  // Clear the counts that reset and counter writes clear
  task automatic clear_counts();
    desc_taken = 0;
    sb.cnt_decoded = 0;
    sb.cnt_converged = 0;
    sb.cnt_rejected = 0;
    sb.cnt_aborted = 0;
    sb.cnt_iters = 0;
  endtask

  // Drive reset low and drop everything in flight
  //
  // The scoreboard is cleared one cycle later, so a transfer in the last
  // cycle before reset is still checked.
  task automatic enter_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    sources_off = 1;
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
    sym_q.delete();
    desc_q.delete();
    desc_since_reset = 0;
    frames_filled = 0;
    sb.clear();
    code_valid = '0;
    isi_valid = '0;
    clear_isi_shadow();
    pilot_seq = `SRG_PILOT_SEQ_RESET;
    pilot_seq_before = `SRG_PILOT_SEQ_RESET;
    pilot_seq_cycle = cycle;
    preambles.delete();
    ctrl_shadow = '0;
    clear_counts();
  endtask

  // Zero the extra taps and ISI_EST of the shadow, as reset does in the registers
  //
  // The profile objects are replaced, not changed, because frames keep a
  // reference to the profile they were sent with.
  function automatic void clear_isi_shadow();
    foreach (isi_prof[q]) begin
      if (isi_prof[q] != null) begin
        isi_prof[q] = isi_prof[q].copy();
        isi_prof[q].extra_lo = 0;
        isi_prof[q].extra_hi = 0;
        isi_prof[q].est = 0;
      end
    end
  endfunction

  task automatic reset_dut(int cycles);
    enter_reset();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    sources_off = 0;
    @(posedge clk);
    $display("[%0d] reset released", cycle);
  endtask

  // Run one APB access and wait for PREADY
  //
  // The wait for the bus and the wait for PREADY each have the limit
  // WAIT_APB_CYCLES, which apb_watch checks. The task only notes its waits,
  // because Verilator inlines it at every call, and a failure report in its
  // body made the testbench's coroutine twice as large.
  bit apb_busy = 0;
  bit apb_bus_write;
  bit [12:0] apb_bus_addr;
  longint apb_bus_start = -1;
  longint apb_pready_start = -1;
  int apb_last_wait = 0;
  longint apb_done_cycle = -1;

  task automatic apb_access(input bit write, input bit [12:0] addr, input bit [31:0] wdata, output bit [31:0] rdata,
                            output bit err);
    int waited;
    apb_bus_write = write;
    apb_bus_addr = addr;
    apb_bus_start = cycle;
    while (apb_busy) @(posedge clk);
    apb_bus_start = -1;
    apb_busy = 1;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    apb_pready_start = cycle;
    waited = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waited++;
    end
    apb_pready_start = -1;
    rdata = prdata;
    err = pslverr;
    apb_last_wait = waited;
    apb_done_cycle = cycle;
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 0;
  endtask

  // Fail a test whose APB access waits too long, naming the access and the test's own wait
  //
  // Like the other waits, these end in the cycle before the watchdog. The
  // access in progress is read from the bus, which also shows the accesses
  // that a test drives itself. The longest waits are kept for +wait_trace.
  longint apb_longest_wait = 0;
  longint apb_longest_bus_wait = 0;

  function automatic string apb_name(bit write, bit [12:0] addr);
    return $sformatf("APB %s of %03h", write ? "write" : "read", addr);
  endfunction

  always @(posedge clk) begin : apb_watch
    string outer;
    if (apb_pready_start >= 0 && !pready && cycle - apb_pready_start > apb_longest_wait)
      apb_longest_wait = cycle - apb_pready_start;
    if (apb_bus_start >= 0 && apb_busy && cycle - apb_bus_start > apb_longest_bus_wait)
      apb_longest_bus_wait = cycle - apb_bus_start;
    outer = waiting_for == "" ? "" : {", during the wait for ", waiting_for};
    if (apb_pready_start >= 0 && !pready
        && (cycle - apb_pready_start >= WAIT_APB_CYCLES || cycle >= max_cycles))
      wait_expired({"PREADY of the ", apb_name(pwrite, paddr), outer}, cycle - apb_pready_start,
                   $sformatf("PSEL %0d, PENABLE %0d, %s", psel, penable, traffic_state()));
    if (apb_bus_start >= 0 && apb_busy && (cycle - apb_bus_start >= WAIT_APB_CYCLES || cycle >= max_cycles))
      wait_expired({"the bus for the ", apb_name(apb_bus_write, apb_bus_addr), outer}, cycle - apb_bus_start,
                   psel ? $sformatf("%s still in progress", apb_name(pwrite, paddr)) :
                          "an access that has not yet driven the bus still in progress");
  end

  task automatic apb_write(input bit [12:0] addr, input bit [31:0] data, input bit exp_err = 0);
    bit [31:0] rdata;
    bit err;
    apb_access(1, addr, data, rdata, err);
    if (err != exp_err)
      sb.fail($sformatf("APB write %08h to %03h: PSLVERR %0d, expected %0d", data, addr, err, exp_err));
  endtask

  task automatic apb_read(input bit [12:0] addr, output bit [31:0] data, input bit exp_err = 0);
    bit err;
    apb_access(0, addr, 0, data, err);
    if (err != exp_err) sb.fail($sformatf("APB read of %03h: PSLVERR %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic apb_check(input bit [12:0] addr, input bit [31:0] expected, input bit [31:0] mask = '1,
                           input string what = "");
    bit [31:0] data;
    apb_read(addr, data);
    if ((data & mask) != (expected & mask))
      sb.fail($sformatf("register %03h %s: read %08h, expected %08h (mask %08h)", addr, what, data, expected, mask));
  endtask

  // Write CTRL
  task automatic set_ctrl(bit enable, bit flush);
    ctrl_shadow = 0;
    ctrl_shadow[`SRG_CTRL_ENABLE] = enable;
    ctrl_shadow[`SRG_CTRL_FLUSH] = flush;
    apb_write(`SRG_REG_CTRL, ctrl_shadow);
  endtask

  // Write ABORT and tell the scoreboard the cycle it took effect
  task automatic abort_frames();
    bit [31:0] value;
    value = ctrl_shadow;
    value[`SRG_CTRL_ABORT] = 1'b1;
    apb_write(`SRG_REG_CTRL, value);
    sb.abort(apb_done_cycle);
    $display("[%0d] abort written, %0d frames pending", apb_done_cycle, sb.pending.size());
  endtask

  // Build the PROF_VALID word from the shadow
  function automatic bit [31:0] prof_valid_word();
    return {20'd0, isi_valid, 4'd0, code_valid};
  endfunction

  // Clear one valid bit, which waits while the profile is copied
  task automatic invalidate_code(int p);
    bit [31:0] value;
    value = prof_valid_word();
    value[p] = 1'b0;
    apb_write(`SRG_REG_PROF_VALID, value);
    if (apb_last_wait > 300) sb.fail($sformatf("clearing code profile %0d waited %0d cycles", p, apb_last_wait));
    $display("[%0d] code profile %0d cleared after %0d wait cycles", cycle, p, apb_last_wait);
    code_valid[p] = 1'b0;
  endtask

  task automatic invalidate_isi(int q);
    bit [31:0] value;
    value = prof_valid_word();
    value[8+q] = 1'b0;
    apb_write(`SRG_REG_PROF_VALID, value);
    if (apb_last_wait > 300) sb.fail($sformatf("clearing ISI profile %0d waited %0d cycles", q, apb_last_wait));
    isi_valid[q] = 1'b0;
  endtask

  // Write a code profile into an invalid slot
  task automatic write_code(int p, srg_code code);
    apb_write(hdr_addr(p), code.hdr);
    foreach (code.ent[e]) apb_write(ent_addr(p, e), 32'(code.ent[e]));
    code_prof[p] = code;
  endtask

  // Ask the model for the CHECK_ERR mask of a profile
  function automatic bit [31:0] model_check(srg_code code);
    srg_dpi_frame_begin();
    srg_dpi_code_hdr(int'(code.hdr));
    foreach (code.ent[e]) srg_dpi_code_ent(e, int'(code.ent[e]));
    return 32'(srg_dpi_code_check());
  endfunction

  // Validate a code profile, expecting the model's verdict
  task automatic validate_code(int p);
    bit [31:0] mask;
    bit [31:0] value;
    mask = model_check(code_prof[p]);
    value = prof_valid_word();
    value[p] = 1'b1;
    apb_write(`SRG_REG_PROF_VALID, value, mask != 0);
    if (apb_last_wait > 300)
      sb.fail($sformatf("validation of code profile %0d took %0d cycles", p, apb_last_wait));
    $display("[%0d] code profile %0d (%s) validation: %0d cycles, model CHECK_ERR %04h", cycle, p,
             code_prof[p].name, apb_last_wait, mask);
    apb_check(`SRG_REG_CHECK_ERR, mask, '1, "CHECK_ERR");
    if (mask == 0) code_valid[p] = 1'b1;
    apb_check(`SRG_REG_PROF_VALID, prof_valid_word(), 32'h0F0F, "PROF_VALID");
  endtask

  task automatic load_code(int p, string name);
    srg_code code;
    code = new(name);
    if (!code.load({cases_dir, "/", name, ".code"})) sb.fail($sformatf("cannot load code %s", name));
    if (code_valid[p]) invalidate_code(p);
    write_code(p, code);
    validate_code(p);
  endtask

  // Write the extra taps of an ISI profile
  //
  // A write to a valid profile must return PSLVERR and leave both words as
  // they were.
  task automatic write_extra(int q, bit [31:0] lo, bit [31:0] hi);
    srg_isi isi;
    apb_write(extra_addr(q, 0), lo, isi_valid[q]);
    apb_write(extra_addr(q, 1), hi, isi_valid[q]);
    if (isi_valid[q]) begin
      apb_check(extra_addr(q, 0), isi_prof[q].extra_lo, '1, $sformatf("ISI_EXTRA_LO[%0d] after refused write", q));
      apb_check(extra_addr(q, 1), isi_prof[q].extra_hi, '1, $sformatf("ISI_EXTRA_HI[%0d] after refused write", q));
      return;
    end
    isi = isi_prof[q].copy();
    isi.extra_lo = lo;
    isi.extra_hi = hi;
    isi_prof[q] = isi;
    $display("[%0d] ISI profile %0d extra taps %08h %08h written", cycle, q, hi, lo);
  endtask

  // Write ISI_EST of a profile
  //
  // As with the taps, a write to a valid profile must return PSLVERR and
  // change nothing.
  task automatic write_est(int q, bit [31:0] value);
    srg_isi isi;
    apb_write(est_ctrl_addr(q), value, isi_valid[q]);
    if (isi_valid[q]) begin
      apb_check(est_ctrl_addr(q), isi_prof[q].est, '1, $sformatf("ISI_EST[%0d] after refused write", q));
      return;
    end
    isi = isi_prof[q].copy();
    isi.est = value & 32'h133;
    isi_prof[q] = isi;
    apb_check(est_ctrl_addr(q), isi.est, '1, $sformatf("ISI_EST[%0d]", q));
    $display("[%0d] ISI profile %0d ISI_EST %02h written, preamble of %0d samples", cycle, q, isi.est,
             isi.pilot_len());
  endtask

  // Set the estimation mode and period count of a profile, which is valid afterwards
  task automatic set_est(int q, int mode, int periods);
    if (isi_valid[q]) invalidate_isi(q);
    write_est(q, est_value(mode, periods));
    validate_isi(q);
  endtask

  // Write PILOT_SEQ, which takes no wait state
  task automatic write_pilot_seq(bit [31:0] value);
    apb_write(`SRG_REG_PILOT_SEQ, value);
    if (apb_last_wait != 0) sb.fail($sformatf("PILOT_SEQ write waited %0d cycles", apb_last_wait));
    pilot_seq_before = pilot_seq;
    pilot_seq = value;
    pilot_seq_cycle = apb_done_cycle;
    $display("[%0d] PILOT_SEQ %08h written", cycle, value);
  endtask

  task automatic validate_isi(int q);
    bit [31:0] value;
    value = prof_valid_word();
    value[8+q] = 1'b1;
    apb_write(`SRG_REG_PROF_VALID, value);
    isi_valid[q] = 1'b1;
  endtask

  // Load an ISI profile from a case file
  //
  // The extra taps are written only when they differ from the registers, so
  // a load of taps without extra taps over zero extra taps follows the
  // release 1.0 sequence. With isi_extra_writes clear they are never
  // written, and the profile keeps the extra taps that the registers hold.
  bit isi_extra_writes = 1;

  task automatic load_isi(int q, string name);
    srg_isi isi;
    isi = new(name);
    if (!isi.load({cases_dir, "/", name, ".isi"})) sb.fail($sformatf("cannot load ISI profile %s", name));
    if (isi_valid[q]) invalidate_isi(q);
    apb_write(taps_addr(q, 0), isi.lo);
    apb_write(taps_addr(q, 1), isi.hi);
    if (isi_extra_writes && (isi.extra_lo != isi_prof[q].extra_lo || isi.extra_hi != isi_prof[q].extra_hi)) begin
      apb_write(extra_addr(q, 0), isi.extra_lo);
      apb_write(extra_addr(q, 1), isi.extra_hi);
    end else begin
      isi.extra_lo = isi_prof[q].extra_lo;
      isi.extra_hi = isi_prof[q].extra_hi;
    end
    isi.est = isi_prof[q].est;
    isi_prof[q] = isi;
    validate_isi(q);
    $display("[%0d] ISI profile %0d (%s) valid, extra taps %08h %08h", cycle, q, name, isi.extra_hi, isi.extra_lo);
  endtask

  // Set reserved descriptor bits at random where a test asks for it
  localparam bit [63:0] DESC_RESERVED = 64'hFFFF_FFFF_FFFF_FFFF ^ 64'h0000_0037_FF33_FFFF;
  bit desc_reserved_noise = 0;

  // Make a frame on the current profiles
  function automatic srg_frame new_frame(string name, int code_id, int isi_id, int scale, int outer, int inner);
    srg_frame frame;
    frame = new(frames_made, name);
    frame.desc = make_desc(16'(16'hA000 + frames_made), code_id, isi_id, scale, outer, inner);
    if (desc_reserved_noise) frame.desc = frame.desc | ({$urandom(), $urandom()} & DESC_RESERVED);
    frame.code = code_prof[code_id];
    frame.isi = isi_prof[isi_id];
    frames_made++;
    return frame;
  endfunction

  // Name the frame sets of the build
`ifdef SRG_REDUCED
  localparam string SET_SUFFIX = "_m2";
`else
  localparam string SET_SUFFIX = "";
`endif

  // Read samples from the frame builder's files
  function automatic void read_samples(srg_frame frame, string prefix, int index);
    bit [31:0] words[$];
    if (!read_hex_words($sformatf("%s/%s%s_%0d.sym", frames_dir, prefix, SET_SUFFIX, index), words))
      sb.fail($sformatf("no samples for %s_%0d", prefix, index));
    foreach (words[i]) frame.sample.push_back(words[i][15:0]);
  endfunction

  // Read the noise scale of a set, two hex digits
  function automatic int read_sigma(string prefix);
    bit [31:0] words[$];
    if (!read_hex_words($sformatf("%s/%s%s.sigma", frames_dir, prefix, SET_SUFFIX), words) || words.size() != 1) begin
      sb.fail($sformatf("no noise scale for %s", prefix));
      return 0;
    end
    return int'(words[0]);
  endfunction

  function automatic void random_samples(srg_frame frame, int count);
    repeat (count) frame.sample.push_back(16'($urandom()));
  endfunction

  function automatic srg_frame file_frame(string prefix, int index, int code_id, int isi_id, int outer, int inner);
    srg_frame frame;
    frame = new_frame($sformatf("%s_%0d", prefix, index), code_id, isi_id, read_sigma(prefix), outer, inner);
    read_samples(frame, prefix, index);
    return frame;
  endfunction

  // Compute the expectation and queue the descriptor
  function automatic void send_desc(srg_frame frame);
    code_valid_at_send[frame.id] = code_valid;
    isi_valid_at_send[frame.id] = isi_valid;
    frame.seq = pilot_seq;
    frame.expect_outcome(code_valid[frame.code_id()], isi_valid[frame.isi_id()]);
    desc_q.push_back(frame);
    $display("[%0d] frame %0d tag %04h %s sent: descriptor %016h, N %0d, %0d samples, outer %0d, inner %0d%s%s", cycle,
             frame.id, frame.tag(), frame.name, frame.desc, frame.code.n(), frame.sample.size(),
             frame.desc[`SRG_DESC_OUTER] + 1, frame.inner_iters(),
             frame.isi.has_extra() ? $sformatf(", extra taps %08h %08h", frame.isi.extra_hi, frame.isi.extra_lo) : "",
             frame.pilot_len > 0 ? $sformatf(", preamble of %0d samples, mode %0d, sequence %08h", frame.pilot_len,
                                             frame.isi.est_mode(), frame.seq) : "");
  endfunction

  // Queue samples first to last - 1 of a frame, with tlast on its final sample
  function automatic void send_samples(srg_frame frame, int first = 0, int last = -1);
    if (last < 0) last = frame.sample.size();
    for (int i = first; i < last; i++) begin
      sym_item_t item;
      item.data = frame.sample[i];
      item.last = (i == frame.sample.size() - 1);
      item.first = (i == 0);
      item.pilot_last = (i == frame.pilot_len - 1);
      item.frame = frame;
      sym_q.push_back(item);
    end
  endfunction

  function automatic void send_frame(srg_frame frame);
    send_desc(frame);
    send_samples(frame);
  endfunction

  // Wait for the sources to drain and every status word to arrive
  task automatic wait_done(string what = "traffic", longint limit = WAIT_DRAIN_CYCLES);
    longint start;
    start = cycle;
    `TB_WAIT_UNTIL(desc_q.size() == 0 && sym_q.size() == 0 && !sym_tvalid && !desc_tvalid && sb.pending.size() == 0,
                   limit, ({what, " done"}), traffic_state())
    @(posedge clk);
    $display("[%0d] %s done after %0d cycles, %0d frames checked", cycle, what, cycle - start, sb.checked);
  endtask

  task automatic wait_admitted(srg_frame frame, longint limit = WAIT_SHORT_CYCLES);
    `TB_WAIT_UNTIL(frame.admit_cycle >= 0, limit, $sformatf("admission of frame %0d tag %04h", frame.id, frame.tag()),
                   traffic_state())
  endtask

  // Load the profiles a test uses and enable the block
  task automatic setup_block(string codes[$], string isis[$]);
    apb_check(`SRG_REG_ID, `SRG_ID_VALUE, '1, "ID");
    foreach (codes[p]) load_code(p, codes[p]);
    foreach (isis[q]) load_isi(q, isis[q]);
    set_ctrl(1, 0);
  endtask

  // Compare the counters with the scoreboard's own counts
  task automatic check_counters();
    apb_check(`SRG_REG_CNT_ADMITTED, 32'(desc_taken), '1, "CNT_ADMITTED");
    apb_check(`SRG_REG_CNT_DECODED, 32'(sb.cnt_decoded), '1, "CNT_DECODED");
    apb_check(`SRG_REG_CNT_CONVERGED, 32'(sb.cnt_converged), '1, "CNT_CONVERGED");
    apb_check(`SRG_REG_CNT_REJECTED, 32'(sb.cnt_rejected), '1, "CNT_REJECTED");
    apb_check(`SRG_REG_CNT_ABORTED, 32'(sb.cnt_aborted), '1, "CNT_ABORTED");
    apb_check(`SRG_REG_CNT_ITERS, 32'(sb.cnt_iters), '1, "CNT_ITERS");
  endtask

  // Whether a completed preamble publishes: 0 never, 1 either way, 2 always
  //
  // An abort that completed before the last pilot sample drops the
  // estimate, and one within EST_LAG cycles after it may or may not.
  function automatic int publishes(srg_frame frame);
    longint done;
    done = frame.pilot_done_cycle;
    if (!frame.may_abort || frame.abort_cycle > done + longint'(EST_LAG)) return 2;
    if (frame.abort_cycle >= done) return 1;
    return frame.abort_optional ? 1 : 0;
  endfunction

  // Read the estimate registers by the read rule and compare them with the model
  //
  // The count read must lie between the preambles that were surely
  // published before the reads began and those that may have been by their
  // end. The words must then be the model's words of a preamble that can be
  // the one counted last.
  int est_checks = 0;

  task automatic check_estimate(string what = "");
    bit [31:0] count_first;
    bit [31:0] count_last;
    bit [31:0] word[5];
    longint start_cycle;
    longint end_cycle;
    int low;
    int high;
    int sure_last;
    int published_before;
    int surely_before;
    srg_frame match;
    srg_frame candidate;

    // Read until both counts agree
    for (int attempt = 0; attempt < 8; attempt++) begin
      start_cycle = cycle;
      apb_read(`SRG_REG_EST_COUNT, count_first);
      foreach (word[i]) apb_read(est_word_addr(i), word[i]);
      apb_read(`SRG_REG_EST_COUNT, count_last);
      end_cycle = apb_done_cycle;
      if (count_first == count_last) break;
      $display("[%0d] estimate count moved from %0d to %0d during the reads, reading again", cycle, count_first,
               count_last);
    end
    if (count_first != count_last) begin
      sb.fail($sformatf("estimate %s: EST_COUNT never read the same twice around the other registers", what));
      return;
    end

    // Bound the count
    low = 0;
    high = 0;
    sure_last = -1;
    foreach (preambles[i]) begin
      int kind;
      kind = publishes(preambles[i]);
      if (kind == 2 && preambles[i].pilot_done_cycle + longint'(EST_LAG) < start_cycle) begin
        low++;
        sure_last = i;
      end
      if (kind != 0 && preambles[i].pilot_done_cycle < end_cycle) high++;
    end
    if (longint'(count_first) < longint'(low) || longint'(count_first) > longint'(high)) begin
      sb.fail($sformatf("estimate %s: EST_COUNT %0d, expected %0d to %0d from %0d completed preambles", what,
                        count_first, low, high, preambles.size()));
      return;
    end

    // Find a preamble that can be the one counted last
    if (count_first == 0) begin
      foreach (word[i])
        if (word[i] != 0) sb.fail($sformatf("estimate %s: register %03h reads %08h with no estimate published", what,
                                            est_word_addr(i), word[i]));
      est_checks++;
      $display("[%0d] estimate %s checked: none published", cycle, what);
      return;
    end
    published_before = 0;
    surely_before = 0;
    match = null;
    candidate = null;
    foreach (preambles[i]) begin
      int kind;
      kind = publishes(preambles[i]);
      if (kind != 0 && i >= sure_last && preambles[i].pilot_done_cycle < end_cycle
          && surely_before <= int'(count_first) - 1 && int'(count_first) - 1 <= published_before) begin
        if (candidate == null) candidate = preambles[i];
        if (word == preambles[i].exp_est && match == null) match = preambles[i];
      end
      if (kind == 2) surely_before++;
      if (kind != 0) published_before++;
    end
    est_checks++;
    if (match == null) begin
      if (candidate == null) sb.fail($sformatf("estimate %s: no preamble can be estimate %0d", what, count_first));
      else
        sb.fail($sformatf("estimate %s: estimate %0d of frame %0d tag %04h, model %08h %08h %08h %08h %08h, DUT %08h %08h %08h %08h %08h",
                          what, count_first, candidate.id, candidate.tag(), candidate.exp_est[0], candidate.exp_est[1],
                          candidate.exp_est[2], candidate.exp_est[3], candidate.exp_est[4], word[0], word[1], word[2],
                          word[3], word[4]));
      return;
    end
    $display("[%0d] estimate %s checked: %0d published, last from frame %0d tag %04h, taps %08h %08h extra %08h %08h, SAT %0d",
             cycle, what, count_first, match.id, match.tag(), word[0], word[1], word[2], word[3],
             word[4][`SRG_EST_INFO_SAT]);
  endtask

  // Print the verdict and finish
  bit finishing = 0;

  task automatic finish_test();
    if (finishing) return;
    finishing = 1;
    if (sb.pending.size() != 0 && sb.errors == 0)
      sb.fail($sformatf("%0d frames still pending at the end", sb.pending.size()));
    $display("tb: %s: %0d frames checked, %0d errors, %0d input errors, %0d assertion failures, %0d cycles", test_name,
             sb.checked, sb.errors, input_errors, srg_chk_pkg::failures, cycle);
    if (wait_trace)
      $display("tb: longest APB waits: %0d cycles for PREADY, %0d for the bus", apb_longest_wait, apb_longest_bus_wait);
    if (sb.errors == 0 && input_errors == 0 && srg_chk_pkg::failures == 0) begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
      // End a failed test with $fatal. Verilator runs these tests past their errors and would exit 0 at $finish.
      $display("TEST %s FAIL, %0d errors, %0d input errors, %0d assertion failures", test_name, sb.errors,
               input_errors, srg_chk_pkg::failures);
      $fatal(1, "%s failed", test_name);
    end
  endtask
