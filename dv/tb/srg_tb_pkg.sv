// Srirangam-FTN testbench package

`include "srg_defs.vh"

package srg_tb_pkg;

  `include "srg_dpi.svh"

`ifdef SRG_REDUCED
  localparam int BUILD_ISI_MEM = 2;
`else
  localparam int BUILD_ISI_MEM = 3;
`endif
  localparam int BUILD_NMAX = `SRG_NMAX;

  // Cycles after an abort write in which a frame may still commit
  localparam int ABORT_LAG = 2;

  // Cycles after the last pilot sample in which the estimate is published
  localparam int EST_LAG = 4;

  // Count the errors of the test files and of the model's own checks
  int unsigned input_errors = 0;

  function automatic void input_error(string msg);
    input_errors++;
    $error("%s", msg);
  endfunction

  // Read hex words from a file with // comments
  function automatic bit read_hex_words(input string path, ref bit [31:0] words[$]);
    int fd;
    string line;
    bit [31:0] value;
    bit in_word;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      input_error($sformatf("cannot open %s", path));
      return 0;
    end
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      in_word = 0;
      value = 0;
      for (int i = 0; i <= line.len(); i++) begin
        byte c;
        int digit;
        int code;
        c = (i < line.len()) ? line[i] : " ";
        if (c == "/" && i + 1 < line.len() && line[i+1] == "/") c = " ";
        digit = -1;
        code = int'(c);
        if (c >= "0" && c <= "9") digit = code - int'("0");
        else if (c >= "a" && c <= "f") digit = code - int'("a") + 10;
        else if (c >= "A" && c <= "F") digit = code - int'("A") + 10;
        if (digit >= 0) begin
          value = {value[27:0], 4'(digit)};
          in_word = 1;
        end else begin
          if (in_word) words.push_back(value);
          in_word = 0;
          value = 0;
          if (i + 1 < line.len() && line[i] == "/" && line[i+1] == "/") break;
        end
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // Expected CHECK_ERR from an illegal profile's comment, -1 when absent
  function automatic int listed_check(string path, bit reduced);
    int fd;
    string line;
    int full_mask;
    int reduced_mask;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fgets(line, fd) != 0) begin
      for (int i = 0; i + 16 < line.len(); i++) begin
        if (line.substr(i, i + 15) == "expected CHECK_E") begin
          if ($sscanf(line.substr(i, line.len() - 1), "expected CHECK_ERR full 0x%h reduced 0x%h", full_mask,
                      reduced_mask) == 2) begin
            $fclose(fd);
            return reduced ? reduced_mask : full_mask;
          end
        end
      end
    end
    $fclose(fd);
    return -1;
  endfunction

  // Code profile as held in the registers
  class srg_code;
    string name;
    bit [31:0] hdr;
    bit [14:0] ent[$];

    function new(string name = "");
      this.name = name;
    endfunction

    function bit load(string path);
      bit [31:0] words[$];
      if (!read_hex_words(path, words)) return 0;
      if (words.size() < 1) begin
        input_error($sformatf("%s holds no header", path));
        return 0;
      end
      hdr = words[0];
      ent.delete();
      for (int e = 1; e < words.size(); e++) ent.push_back(words[e][14:0]);
      if (ent.size() != nent()) begin
        input_error($sformatf("%s: header gives %0d entries, file holds %0d", path, nent(), ent.size()));
        return 0;
      end
      return 1;
    endfunction

    function int zdiv();
      return int'(hdr[`SRG_HDR_ZDIV]);
    endfunction
    function int z();
      return 32 * zdiv();
    endfunction
    function int nb();
      return int'(hdr[`SRG_HDR_NB]);
    endfunction
    function int mb();
      return int'(hdr[`SRG_HDR_MB]);
    endfunction
    function int nent();
      return int'(hdr[`SRG_HDR_NENT]);
    endfunction
    function int n();
      return nb() * z();
    endfunction
    function int k();
      return (nb() - mb()) * z();
    endfunction
    function int samples();
      return n() / 2;
    endfunction

    // Count unsatisfied checks of the decisions over the profile entries
    function int unsat(ref bit decision[]);
      bit parity[];
      int count;
      int zsize;
      zsize = z();
      parity = new[zsize];
      count = 0;
      foreach (parity[t]) parity[t] = 0;
      foreach (ent[e]) begin
        int col;
        int shift;
        col = int'(ent[e][`SRG_ENT_COL]);
        shift = int'(ent[e][`SRG_ENT_SHIFT]);
        for (int t = 0; t < zsize; t++) parity[t] ^= decision[col * zsize + (t + shift) % zsize];
        if (ent[e][`SRG_ENT_LAST]) begin
          foreach (parity[t]) begin
            count += parity[t];
            parity[t] = 0;
          end
        end
      end
      return count;
    endfunction
  endclass

  // ISI profile, with the extra taps and ISI_EST that the frame takes at admission
  class srg_isi;
    string name;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] extra_lo;
    bit [31:0] extra_hi;
    bit [31:0] est;

    function new(string name = "");
      this.name = name;
    endfunction

    // Read two tap words, or four with the extra taps
    function bit load(string path);
      bit [31:0] words[$];
      if (!read_hex_words(path, words)) return 0;
      if (words.size() != 2 && words.size() != 4) begin
        input_error($sformatf("%s: expected two or four tap words, found %0d", path, words.size()));
        return 0;
      end
      lo = words[0];
      hi = words[1];
      extra_lo = words.size() == 4 ? words[2] : 32'h0;
      extra_hi = words.size() == 4 ? words[3] : 32'h0;
      return 1;
    endfunction

    function srg_isi copy();
      srg_isi other;
      other = new(name);
      other.lo = lo;
      other.hi = hi;
      other.extra_lo = extra_lo;
      other.extra_hi = extra_hi;
      other.est = est;
      return other;
    endfunction

    function bit has_extra();
      return extra_lo != 0 || extra_hi != 0;
    endfunction

    function bit same(srg_isi other);
      return other != null && lo == other.lo && hi == other.hi && extra_lo == other.extra_lo
          && extra_hi == other.extra_hi && est == other.est;
    endfunction

    function int est_mode();
      return int'(est[`SRG_ISI_EST_MODE]);
    endfunction
    function int periods();
      return 1 << est[`SRG_ISI_EST_PERIODS];
    endfunction

    // MODULATION, and the data samples S of a code in that modulation
    function bit psk8();
      return est[`SRG_ISI_EST_MOD];
    endfunction
    function int samples(srg_code code);
      return psk8() ? (code.n() + 2) / 3 : code.samples();
    endfunction

    // Preamble length P, zero with estimation off
    function int pilot_len();
      if (est_mode() == 0) return 0;
      return `SRG_PILOT_PREFIX + `SRG_PILOT_PERIOD * periods();
    endfunction
  endclass

  // ISI_EST value of a mode and a period count M of 1, 2, 4 or 8
  function automatic bit [31:0] est_value(int mode, int periods);
    bit [31:0] value;
    value = 0;
    value[`SRG_ISI_EST_MODE] = 2'(mode);
    value[`SRG_ISI_EST_PERIODS] = 2'($clog2(periods));
    return value;
  endfunction

  // One frame, its samples and its expected outcome
  class srg_frame;
    int id;
    string name;
    bit [63:0] desc;
    srg_code code;
    srg_isi isi;
    bit [31:0] seq;
    bit [15:0] sample[$];

    // Expectation
    int exp_result;
    bit [63:0] exp_stat;
    bit [31:0] exp_bits[$];
    int ref_unsat;
    int pilot_len;
    bit est_published;
    bit [31:0] exp_est[5];

    // Progress at the ports
    int bits_seen;
    longint admit_cycle;
    longint first_valid_cycle;
    longint first_sample_cycle;
    longint pilot_done_cycle;
    longint last_sample_cycle;
    longint stalls_at_last;
    longint stat_cycle;
    bit may_abort;
    bit abort_optional;
    longint abort_cycle;

    function new(int id, string name);
      this.id = id;
      this.name = name;
      admit_cycle = -1;
      first_valid_cycle = -1;
      first_sample_cycle = -1;
      pilot_done_cycle = -1;
      last_sample_cycle = -1;
      seq = `SRG_PILOT_SEQ_RESET;
      stat_cycle = -1;
      ref_unsat = -1;
    endfunction

    function bit [15:0] tag();
      return desc[`SRG_DESC_TAG];
    endfunction
    function int code_id();
      return int'(desc[`SRG_DESC_CODE]);
    endfunction
    function int isi_id();
      return int'(desc[`SRG_DESC_ISI]);
    endfunction
    function int inner_iters();
      return int'(desc[`SRG_DESC_INNER]) + 1;
    endfunction

    // Result from the rejection rules, given the profiles valid at admission
    function int rule_result(bit code_valid, bit isi_valid);
      if (!code_valid) return 1;
      if (!isi_valid) return 2;
      if (sample.size() < pilot_len + isi.samples(code)) return 3;
      if (sample.size() > pilot_len + isi.samples(code)) return 4;
      return 0;
    endfunction

    // Expected words, from the rules or from the model
    //
    // A frame rejected with result 3 or 4 still publishes the estimate of a
    // complete preamble, so the model sees its pilot samples as well.
    function void expect_outcome(bit code_valid, bit isi_valid);
      bit decision[];
      int k32;
      int given;
      pilot_len = code_valid && isi_valid ? isi.pilot_len() : 0;
      exp_result = rule_result(code_valid, isi_valid);
      exp_bits.delete();
      est_published = pilot_len > 0 && sample.size() >= pilot_len;
      if (exp_result != 0) exp_stat = 64'(tag()) | (64'(exp_result) << 16);
      if (exp_result != 0 && !est_published) return;

      // Run the frame through the model, preamble first
      srg_dpi_frame_begin();
      srg_dpi_code_hdr(int'(code.hdr));
      foreach (code.ent[e]) srg_dpi_code_ent(e, int'(code.ent[e]));
      srg_dpi_taps(int'(isi.lo), int'(isi.hi));
      srg_dpi_extra_taps(int'(isi.extra_lo), int'(isi.extra_hi));
      srg_dpi_desc(longint'(desc));
      srg_dpi_est_ctrl(int'(isi.est), int'(seq));
      srg_dpi_modulation(int'(isi.psk8()));
      given = exp_result == 0 ? sample.size() : pilot_len;
      for (int i = 0; i < given; i++) srg_dpi_sample(int'(sample[i]));
      if (srg_dpi_estimate() != int'(est_published))
        input_error($sformatf("frame %0d: the model %s an estimate from %0d pilot samples", id,
                              est_published ? "gives no" : "gives", pilot_len));
      if (est_published) foreach (exp_est[w]) exp_est[w] = 32'(srg_dpi_est_word(w));
      if (exp_result != 0) return;
      k32 = srg_dpi_frame_run();
      if (k32 < 0) begin
        input_error($sformatf("frame %0d: the model refused the frame", id));
        k32 = 0;
      end
      for (int w = 0; w < k32; w++) exp_bits.push_back(32'(srg_dpi_bits_word(w)));
      exp_stat = 64'(srg_dpi_status());
      if (k32 != code.k() / 32)
        input_error($sformatf("frame %0d: model gives %0d words, code has K/32 = %0d", id, k32, code.k() / 32));

      // Check the model's decisions with an own parity check
      decision = new[code.n()];
      foreach (decision[i]) decision[i] = srg_dpi_decision(i) != 0;
      ref_unsat = code.unsat(decision);
      if (exp_stat[`SRG_STAT_CONVERGED] && ref_unsat != 0)
        input_error($sformatf("frame %0d: model reports convergence, parity check finds %0d unsatisfied", id,
                              ref_unsat));
      if (int'(exp_stat[`SRG_STAT_UNSAT]) != ref_unsat)
        input_error($sformatf("frame %0d: model UNSAT %0d, parity check %0d", id, exp_stat[`SRG_STAT_UNSAT],
                              ref_unsat));
      for (int i = 0; i < code.k(); i++) begin
        if (exp_bits[i / 32][i % 32] != decision[i]) begin
          input_error($sformatf("frame %0d: model bit %0d differs from its decision", id, i));
          break;
        end
      end
      if (exp_stat[`SRG_STAT_TAG] != tag() || exp_stat[`SRG_STAT_RESULT] != 0)
        input_error($sformatf("frame %0d: model status %016h does not carry tag %04h and result 0", id, exp_stat,
                              tag()));
    endfunction

    // Replace the expectation by a rejection
    function void reject_as(int result);
      exp_result = result;
      exp_bits.delete();
      exp_stat = 64'(tag()) | (64'(result) << 16);
    endfunction
  endclass

  // Register addresses
  function automatic bit [12:0] hdr_addr(int p);
    return 13'(int'(`SRG_REG_CODE_HDR) + 4 * p);
  endfunction
  function automatic bit [12:0] ent_addr(int p, int e);
    return 13'(int'(`SRG_REG_CODE_ENT) + 'h400 * p + 4 * e);
  endfunction
  function automatic bit [12:0] taps_addr(int q, int high);
    return 13'(int'(`SRG_REG_ISI_TAPS) + 8 * q + 4 * high);
  endfunction
  function automatic bit [12:0] extra_addr(int q, int high);
    return 13'(int'(`SRG_REG_ISI_EXTRA) + 8 * q + 4 * high);
  endfunction
  function automatic bit [12:0] est_ctrl_addr(int q);
    return 13'(int'(`SRG_REG_ISI_EST) + 4 * q);
  endfunction

  // Estimate registers in the order of the model's words
  function automatic bit [12:0] est_word_addr(int index);
    return 13'(int'(`SRG_REG_EST_TAPS) + 4 * index);
  endfunction

  // Descriptor word
  function automatic bit [63:0] make_desc(bit [15:0] tag, int code_id, int isi_id, int scale, int outer,
                                          int inner);
    bit [63:0] desc;
    desc = 0;
    desc[`SRG_DESC_TAG] = tag;
    desc[`SRG_DESC_CODE] = 2'(code_id);
    desc[`SRG_DESC_ISI] = 2'(isi_id);
    desc[`SRG_DESC_SCALE] = 8'(scale);
    desc[`SRG_DESC_OUTER] = 3'(outer - 1);
    desc[`SRG_DESC_INNER] = 2'(inner - 1);
    return desc;
  endfunction

  // Output checking in admission order
  class srg_scoreboard;
    srg_frame pending[$];
    int errors;
    int checked;
    int cnt_decoded;
    int cnt_converged;
    int cnt_rejected;
    int cnt_aborted;
    longint cnt_iters;
    longint last_abort_cycle;
    int irq_done_events;
    int irq_reject_events;
    bit verbose;

    function new();
      verbose = 1;
      last_abort_cycle = -1;
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    // A descriptor taken in the cycle an abort write completes may be aborted or not
    function void admit(srg_frame frame, longint cycle);
      frame.admit_cycle = cycle;
      if (cycle == last_abort_cycle) begin
        frame.may_abort = 1;
        frame.abort_optional = 1;
        frame.abort_cycle = cycle;
      end
      pending.push_back(frame);
    endfunction

    function void clear();
      pending.delete();
    endfunction

    function void abort(longint cycle);
      last_abort_cycle = cycle;
      foreach (pending[i]) begin
        if (!pending[i].may_abort) begin
          pending[i].may_abort = 1;
          pending[i].abort_optional = pending[i].admit_cycle == cycle;
          pending[i].abort_cycle = cycle;
        end
      end
    endfunction

    // Note output tvalid for the head frame
    function void note_valid(longint cycle);
      if (pending.size() == 0) begin
        fail($sformatf("cycle %0d: output tvalid with no frame admitted", cycle));
        return;
      end
      if (pending[0].first_valid_cycle < 0) pending[0].first_valid_cycle = cycle;
    endfunction

    // Check that status follows the frame's last bits word
    function void note_stat_valid(bit [63:0] data, longint cycle);
      if (pending.size() == 0 || data[`SRG_STAT_RESULT] == 5) return;
      if (pending[0].bits_seen < pending[0].exp_bits.size() && pending[0].exp_result == 0)
        fail($sformatf("cycle %0d: frame %0d tag %04h status presented after %0d of %0d bits words", cycle,
                       pending[0].id, pending[0].tag(), pending[0].bits_seen, pending[0].exp_bits.size()));
    endfunction

    // Whether the head frame may send result 5, and must send it
    function bit abort_allowed(srg_frame frame);
      return frame.may_abort && frame.first_valid_cycle > frame.abort_cycle;
    endfunction
    function bit abort_required(srg_frame frame);
      return frame.may_abort && !frame.abort_optional
          && frame.first_valid_cycle > frame.abort_cycle + longint'(ABORT_LAG);
    endfunction

    function void bits_word(bit [31:0] data, bit last, longint cycle);
      srg_frame frame;
      if (pending.size() == 0) begin
        fail($sformatf("cycle %0d: bits word %08h with no frame pending", cycle, data));
        return;
      end
      frame = pending[0];
      if (frame.bits_seen == 0 && abort_required(frame)) begin
        fail($sformatf("frame %0d tag %04h: bits sent %0d cycles after the abort, frame was not committed",
                       frame.id, frame.tag(), frame.first_valid_cycle - frame.abort_cycle));
      end
      if (frame.exp_result != 0 || frame.bits_seen >= frame.exp_bits.size()) begin
        fail($sformatf("frame %0d tag %04h: unexpected bits word %0d, %08h (expected result %0d, %0d words)",
                       frame.id, frame.tag(), frame.bits_seen, data, frame.exp_result,
                       frame.exp_bits.size()));
        frame.bits_seen++;
        return;
      end
      if (data != frame.exp_bits[frame.bits_seen])
        fail($sformatf("frame %0d tag %04h: bits word %0d model %08h DUT %08h", frame.id, frame.tag(),
                       frame.bits_seen, frame.exp_bits[frame.bits_seen], data));
      if (last != (frame.bits_seen == frame.exp_bits.size() - 1))
        fail($sformatf("frame %0d tag %04h: tlast %0d on bits word %0d of %0d", frame.id, frame.tag(), last,
                       frame.bits_seen, frame.exp_bits.size()));
      frame.bits_seen++;
    endfunction

    function void stat_word(bit [63:0] data, longint cycle);
      srg_frame frame;
      bit [63:0] expected;
      int result;
      int iters;
      bit aborted;
      if (pending.size() == 0) begin
        fail($sformatf("cycle %0d: status word %016h with no frame pending", cycle, data));
        return;
      end
      frame = pending.pop_front();
      frame.stat_cycle = cycle;
      result = int'(data[`SRG_STAT_RESULT]);
      expected = frame.exp_stat;

      // Accept result 5 from a frame not committed at the abort
      aborted = 0;
      if (result == 5 && frame.bits_seen == 0 && abort_allowed(frame)) begin
        aborted = 1;
        expected = 64'(frame.tag()) | (64'd5 << 16);
      end else if (abort_required(frame) && frame.bits_seen == 0) begin
        fail($sformatf("frame %0d tag %04h: not committed at the abort, result %0d instead of 5", frame.id,
                       frame.tag(), result));
      end

      if (frame.bits_seen != (aborted ? 0 : frame.exp_bits.size()))
        fail($sformatf("frame %0d tag %04h: %0d bits words before status, expected %0d", frame.id,
                       frame.tag(), frame.bits_seen, frame.exp_bits.size()));
      if (data != expected)
        fail($sformatf("frame %0d tag %04h (%s): status model %016h DUT %016h", frame.id, frame.tag(),
                       frame.name, expected, data));
      if (data[`SRG_STAT_CONVERGED] && frame.exp_result == 0 && frame.ref_unsat != 0)
        fail($sformatf("frame %0d tag %04h: DUT converged, parity check of the model decisions finds %0d",
                       frame.id, frame.tag(), frame.ref_unsat));

      // Count as the registers do
      irq_done_events++;
      case (result)
        0: begin
          cnt_decoded++;
          if (data[`SRG_STAT_CONVERGED]) cnt_converged++;
          iters = (int'(data[`SRG_STAT_OUTER]) - 1) * frame.inner_iters() + int'(data[`SRG_STAT_INNER]);
          cnt_iters += longint'(iters);
        end
        1, 2, 3, 4: begin
          cnt_rejected++;
          irq_reject_events++;
        end
        5: cnt_aborted++;
        default: ;
      endcase
      checked++;
      if (verbose)
        $display("[%0d] frame %0d tag %04h %s checked: result %0d, converged %0d, outer %0d, inner %0d, unsat %0d, %0d words",
                 cycle, frame.id, frame.tag(), frame.name, result, data[`SRG_STAT_CONVERGED],
                 data[`SRG_STAT_OUTER], data[`SRG_STAT_INNER], data[`SRG_STAT_UNSAT], frame.bits_seen);
    endfunction
  endclass

endpackage
