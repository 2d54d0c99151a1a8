// Srirangam-FTN top-level testbench

`include "srg_defs.vh"

module tb;

  import srg_tb_pkg::*;

  // Drive the clock and count cycles
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic                       sym_tvalid = 1'b0;
  wire                        sym_tready;
  logic [15:0]                sym_tdata = '0;
  logic                       sym_tlast = 1'b0;
  logic                       desc_tvalid = 1'b0;
  wire                        desc_tready;
  logic [`SRG_DESC_W-1:0]     desc_tdata = '0;
  wire                        bits_tvalid;
  logic                       bits_tready = 1'b0;
  wire [31:0]                 bits_tdata;
  wire                        bits_tlast;
  wire                        stat_tvalid;
  logic                       stat_tready = 1'b0;
  wire [`SRG_STAT_W-1:0]      stat_tdata;
  logic                       psel = 1'b0;
  logic                       penable = 1'b0;
  logic                       pwrite = 1'b0;
  logic [`SRG_APB_ADDR_W-1:0] paddr = '0;
  logic [31:0]                pwdata = '0;
  wire [31:0]                 prdata;
  wire                        pready;
  wire                        pslverr;
  wire                        irq;

  // Offer one descriptor from the first cycle of an APB access until it is taken
  srg_frame race_frame;
  int race_requests = 0;
  int race_served = 0;
  logic race_held = 1'b0;
  logic [`SRG_DESC_W-1:0] race_desc = '0;
  bit race_write_done = 0;
  wire race_offer = (race_requests != race_served) && (race_held || (psel && penable));
  wire desc_tvalid_port = desc_tvalid || race_offer;
  wire [`SRG_DESC_W-1:0] desc_tdata_port = race_offer ? race_desc : desc_tdata;

  // Take a held status word exactly when an APB access completes
  logic stat_with_apb = 1'b0;
  wire stat_tready_port = stat_tready || (stat_with_apb && psel && penable && pready);

  srg_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_sym_tvalid (sym_tvalid),
      .s_axis_sym_tready (sym_tready),
      .s_axis_sym_tdata  (sym_tdata),
      .s_axis_sym_tlast  (sym_tlast),
      .s_axis_desc_tvalid(desc_tvalid_port),
      .s_axis_desc_tready(desc_tready),
      .s_axis_desc_tdata (desc_tdata_port),
      .m_axis_bits_tvalid(bits_tvalid),
      .m_axis_bits_tready(bits_tready),
      .m_axis_bits_tdata (bits_tdata),
      .m_axis_bits_tlast (bits_tlast),
      .m_axis_stat_tvalid(stat_tvalid),
      .m_axis_stat_tready(stat_tready_port),
      .m_axis_stat_tdata (stat_tdata),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .irq               (irq)
  );

  // Settings from plusargs
  string test_name = "smoke";
  string frames_dir = "build/tb/frames";
  string cases_dir = "dv/tests/cases";
  int seed = 1;
  longint max_cycles = 2000000;

  srg_scoreboard sb = new();

  // Register shadow
  srg_code code_prof[4];
  srg_isi isi_prof[4];
  bit [3:0] code_valid = '0;
  bit [3:0] isi_valid = '0;
  bit [31:0] ctrl_shadow = '0;

  // PILOT_SEQ, with the value it replaced and the cycle its last write completed
  bit [31:0] pilot_seq = `SRG_PILOT_SEQ_RESET;
  bit [31:0] pilot_seq_before = `SRG_PILOT_SEQ_RESET;
  longint pilot_seq_cycle = -1;

  // Preambles completed since reset, in the order of their last pilot samples
  srg_frame preambles[$];

  // Stream source and sink settings
  int sym_gap_pct = 0;
  int desc_gap_pct = 0;
  int bits_stall_pct = 0;
  int stat_stall_pct = 0;
  bit sym_paced = 0;
  int pace_num = 10;
  int pace_den = 32;
  bit desc_hold = 0;
  bit bits_hold = 0;
  bit stat_hold = 0;

  // Source queues, one entry a transfer
  typedef struct {
    bit [15:0] data;
    bit last;
    bit first;
    bit pilot_last;
    srg_frame frame;
  } sym_item_t;

  sym_item_t sym_q[$];
  srg_frame desc_q[$];
  int frames_made = 0;
  int samples_taken = 0;
  longint first_sample_cycle = -1;
  longint last_sample_cycle = -1;
  longint sym_stall_cycles = 0;
  longint sym_backlog_max = 0;
  longint desc_taken = 0;
  longint desc_since_reset = 0;
  longint frames_filled = 0;

  // Stop a test that runs past its cycle limit, naming the wait in progress
  string waiting_for = "";

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("tb: %s: %0d frames checked, %0d errors, %0d frames pending, %0d samples queued", test_name,
               sb.checked, sb.errors, sb.pending.size(), sym_q.size());
      $display("TEST %s FAIL, %0d errors, %0d input errors, %0d assertion failures", test_name, sb.errors,
               input_errors, srg_chk_pkg::failures);
      $fatal(1, "watchdog: %s passed %0d cycles%s", test_name, max_cycles,
             waiting_for == "" ? "" : {" waiting for ", waiting_for});
    end
  end

  // Count sample frames owed to accepted descriptors
  function automatic longint frames_owed();
    return desc_since_reset - frames_filled;
  endfunction

  // Start the sources in a given cycle, so a test can offer in a chosen cycle
  bit sources_off = 1;
  longint sources_on_cycle = 0;

  function automatic bit sources_idle();
    return sources_off || cycle < sources_on_cycle;
  endfunction

  // Drive samples with random gaps or at a paced rate

  always @(posedge clk) begin : sym_source
    int credit;
    if (sources_idle()) begin
      sym_tvalid <= 1'b0;
      credit = pace_den;
    end else if (sym_tvalid && !sym_tready) begin
      sym_stall_cycles++;
    end else if (sym_tvalid && sym_tready) begin
      sym_item_t item;
      if (frames_owed() == 0) sb.fail($sformatf("cycle %0d: sample accepted with no descriptor owed samples", cycle));
      item = sym_q.pop_front();
      if (item.last) frames_filled++;
      samples_taken++;
      if (first_sample_cycle < 0) first_sample_cycle = cycle;
      last_sample_cycle = cycle;
      if (item.last && item.frame != null) begin
        item.frame.last_sample_cycle = cycle;
        item.frame.stalls_at_last = sym_stall_cycles;
      end
      if (item.first && item.frame != null) item.frame.first_sample_cycle = cycle;
      if (item.pilot_last && item.frame != null) begin
        item.frame.pilot_done_cycle = cycle;
        preambles.push_back(item.frame);
      end
    end

    // Track how far a paced source falls behind its schedule
    if (sym_paced && first_sample_cycle >= 0 && sym_q.size() > 0) begin
      longint backlog;
      backlog = (cycle - first_sample_cycle) * longint'(pace_num) / longint'(pace_den) + 1 - longint'(samples_taken);
      if (backlog > sym_backlog_max) sym_backlog_max = backlog;
    end
    if (sym_paced && first_sample_cycle >= 0) credit = credit + pace_num;
    if (!sources_idle() && !(sym_tvalid && !sym_tready)) begin
      bit offer;
      offer = sym_q.size() > 0;
      if (sym_paced) offer = offer && credit >= pace_den;
      else offer = offer && ($urandom_range(99) >= sym_gap_pct);
      if (offer) begin
        if (sym_paced) credit = credit - pace_den;
        sym_tvalid <= 1'b1;
        sym_tdata <= sym_q[0].data;
        sym_tlast <= sym_q[0].last;
      end else begin
        sym_tvalid <= 1'b0;
      end
      if (sym_paced && sym_q.size() == 0 && credit > pace_den) credit = pace_den;
    end
  end

  // Drive descriptors and hand admitted frames to the scoreboard
  always @(posedge clk) begin : desc_source
    if (race_offer && desc_tready) begin
      admit_race_frame();
      race_held <= 1'b0;
      race_served <= race_requests;
    end else if (race_offer) begin
      race_held <= 1'b1;
    end
    if (sources_idle()) begin
      desc_tvalid <= 1'b0;
    end else if (desc_tvalid && desc_tready) begin
      srg_frame frame;
      frame = desc_q.pop_front();
      check_admission(frame);
      sb.admit(frame, cycle);
      desc_taken++;
      desc_since_reset++;
      $display("[%0d] frame %0d tag %04h %s admitted, expected result %0d", cycle, frame.id, frame.tag(),
               frame.name, frame.exp_result);
    end
    if (!sources_idle() && !(desc_tvalid && !desc_tready)) begin
      if (desc_q.size() > 0 && !desc_hold && $urandom_range(99) >= desc_gap_pct) begin
        desc_tvalid <= 1'b1;
        desc_tdata <= desc_q[0].desc;
      end else begin
        desc_tvalid <= 1'b0;
      end
    end
  end

  // Take the outputs under backpressure and note commits
  always @(posedge clk) begin : sinks
    if (rst_n) begin
      if (bits_tvalid || stat_tvalid) sb.note_valid(cycle);
      if (stat_tvalid) sb.note_stat_valid(stat_tdata, cycle);
      if (bits_tvalid && bits_tready) sb.bits_word(bits_tdata, bits_tlast, cycle);
      if (stat_tvalid && stat_tready_port) sb.stat_word(stat_tdata, cycle);
    end
    bits_tready <= !bits_hold && ($urandom_range(99) >= bits_stall_pct);
    stat_tready <= !stat_hold && ($urandom_range(99) >= stat_stall_pct);
  end

  // Time the passes from the loop hand-offs
  longint eq_start_cycle = -1;
  longint dec_start_cycle = -1;
  longint eq_pass_max = 0;
  longint dec_pass_max = 0;
  longint first_stop_cycle = -1;
  int eq_passes = 0;
  int dec_passes = 0;
  bit pass_trace = 0;
  longint dec_pass_start[$];
  longint dec_pass_end[$];

  always @(posedge clk) begin : pass_monitor
    if (!rst_n) begin
      eq_start_cycle = -1;
      dec_start_cycle = -1;
    end else begin
      if (u_dut.eq_start) eq_start_cycle = cycle;
      if (u_dut.eq_done && eq_start_cycle >= 0) begin
        eq_passes++;
        if (cycle - eq_start_cycle > eq_pass_max) eq_pass_max = cycle - eq_start_cycle;
        if (pass_trace) $display("[%0d] equalizer pass %0d: %0d cycles", cycle, eq_passes, cycle - eq_start_cycle);
        eq_start_cycle = -1;
      end
      if (u_dut.dec_start) dec_start_cycle = cycle;
      if (u_dut.dec_done && dec_start_cycle >= 0) begin
        dec_passes++;
        if (cycle - dec_start_cycle > dec_pass_max) dec_pass_max = cycle - dec_start_cycle;
        if (u_dut.dec_stop && first_stop_cycle < 0) first_stop_cycle = cycle;
        dec_pass_start.push_back(dec_start_cycle);
        dec_pass_end.push_back(cycle);
        if (pass_trace) $display("[%0d] decoder pass %0d: %0d cycles", cycle, dec_passes, cycle - dec_start_cycle);
        dec_start_cycle = -1;
      end
    end
  end

  // Admit the descriptor offered with a PROF_VALID write that clears its code profile
  //
  // The profile is valid for the frame unless the write completed in an
  // earlier cycle. A write completing in the admission cycle itself breaks
  // the rule that it waits for the profile copy.
  //
  // With race_seq set the write is one of PILOT_SEQ. A frame taken in its
  // access cycle keeps the sequence it was sent with, and a frame taken
  // later gets race_seq_value.
  bit race_seq = 0;
  bit [31:0] race_seq_value;

  function automatic void admit_race_frame();
    bit completing;
    completing = psel && penable && pready;
    if (race_seq) begin
      if (!(psel && penable)) begin
        race_frame.seq = race_seq_value;
        race_frame.expect_outcome(code_valid[race_frame.code_id()], isi_valid[race_frame.isi_id()]);
      end
    end else begin
      if (completing) sb.fail($sformatf("cycle %0d: PROF_VALID clear completed in the cycle its profile was taken", cycle));
      if (race_write_done && !completing) race_frame.reject_as(1);
    end
    sb.admit(race_frame, cycle);
    desc_taken++;
    desc_since_reset++;
    $display("[%0d] frame %0d tag %04h %s admitted with the clear pending %0d, expected result %0d", cycle,
             race_frame.id, race_frame.tag(), race_frame.name, !race_write_done, race_frame.exp_result);
  endfunction

  // Check that admission saw the profiles the expectation was built from
  bit [3:0] code_valid_at_send[int];
  bit [3:0] isi_valid_at_send[int];

  function automatic void check_admission(srg_frame frame);
    if (code_valid[frame.code_id()] != code_valid_at_send[frame.id][frame.code_id()]
        || isi_valid[frame.isi_id()] != isi_valid_at_send[frame.id][frame.isi_id()])
      sb.fail($sformatf("testbench: profiles of frame %0d changed between send and admission", frame.id));
    if (isi_valid[frame.isi_id()] && !frame.isi.same(isi_prof[frame.isi_id()]))
      sb.fail($sformatf("testbench: ISI profile %0d of frame %0d rewritten between send and admission",
                        frame.isi_id(), frame.id));
    if (frame.pilot_len > 0 && frame.seq != pilot_seq_at(cycle))
      sb.fail($sformatf("testbench: PILOT_SEQ of frame %0d rewritten between send and admission", frame.id));
  endfunction

  // PILOT_SEQ that a descriptor accepted in a cycle takes
  function automatic bit [31:0] pilot_seq_at(longint at_cycle);
    return at_cycle > pilot_seq_cycle ? pilot_seq : pilot_seq_before;
  endfunction

  `include "srg_tb_bfm.svh"
  `include "srg_tb_tests.svh"
  `include "srg_tb_random.svh"
  `include "srg_tb_psk8_mix.svh"
  `include "srg_tb_cancel.svh"
  `include "srg_tb_pilot.svh"
  `include "srg_tb_psk8.svh"
  `include "srg_tb_pilot_err.svh"
  `include "srg_tb_xcode.svh"

  // Read the plusargs and run the selected test
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%s", frames_dir));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait_trace = $test$plusargs("wait_trace");
    void'($urandom(seed));
    $display("tb: test %s, seed %0d, watchdog %0d cycles", test_name, seed, max_cycles);
    srg_dpi_build(BUILD_ISI_MEM, BUILD_NMAX);
    for (int i = 0; i < 4; i++) begin
      code_prof[i] = new($sformatf("code%0d", i));
      isi_prof[i] = new($sformatf("isi%0d", i));
    end
    reset_dut(8);
    run_test();
    finish_test();
  end

endmodule
