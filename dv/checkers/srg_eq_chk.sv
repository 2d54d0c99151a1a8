// Equalizer checkers

`include "srg_defs.vh"
`include "srg_chk.svh"
`include "srg_eq_tags.vh"

// Pass handshake and memory port use
module srg_eq_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      eq_start,
    input wire                      eq_abort,
    input wire                      eq_done,
    input wire                      eq_busy,
    input wire                      psk8,
    input wire                      start_psk8,
    input wire                      table_start,
    input wire                      eq_sym_rd_en,
    input wire                      xe_rd_en,
    input wire                      xe_wr_en,
    input wire [`SRG_XC_ADDR_W-1:0] xe_wr_addr,
    input wire [`SRG_XC_DATA_W-1:0] xe_wr_data,
    input wire [`SRG_EQ_NB_W+`SRG_EQ_ZDIV_W-1:0] words,
    input wire [               1:0] pending,
    input wire [               1:0] issue,
    input wire [               1:0] pending_load
);

  localparam int CodeW = `SRG_XCODE_W;
  localparam int IdxW = `SRG_XCODE_IDX_W;
  localparam int Codes = `SRG_XC_LLRS;

  // Find a negative zero among the written codes
  logic negative_zero;

  always_comb begin
    negative_zero = 1'b0;
    for (int j = 0; j < Codes; j++) begin
      if (xe_wr_data[j*CodeW+`SRG_XCODE_SIGN] && xe_wr_data[j*CodeW+:IdxW] == '0) begin
        negative_zero = 1'b1;
      end
    end
  end

  start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eq_start |-> !eq_busy)
  else `SRG_CHK_FAIL("eq_start while the equalizer is busy")

  busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) eq_start && !eq_abort |=> eq_busy)
  else `SRG_CHK_FAIL("eq_busy low after eq_start")

  busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !eq_busy ##1 eq_busy |-> $past(eq_start))
  else `SRG_CHK_FAIL("eq_busy rose without eq_start")

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) eq_done |=> !eq_done)
  else `SRG_CHK_FAIL("eq_done longer than one cycle")

  done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) eq_done |-> eq_busy)
  else `SRG_CHK_FAIL("eq_done while idle")

  idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) eq_done |=> !eq_busy)
  else `SRG_CHK_FAIL("eq_busy high after eq_done")

  abort_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) eq_abort |-> !eq_done)
  else `SRG_CHK_FAIL("eq_done in the cycle of eq_abort")

  idle_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) eq_abort |=> !eq_busy)
  else `SRG_CHK_FAIL("eq_busy high after eq_abort")

  table_for_start :
  assert property (@(posedge clk) disable iff (!rst_n) table_start |-> eq_start && !eq_busy)
  else `SRG_CHK_FAIL("energy table started without an accepted eq_start")

  slot_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) eq_sym_rd_en |-> eq_busy)
  else `SRG_CHK_FAIL("slot RAM read while idle")

  xe_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) xe_rd_en |-> eq_busy)
  else `SRG_CHK_FAIL("exchange context read while idle")

  xe_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) xe_wr_en |-> eq_busy)
  else `SRG_CHK_FAIL("exchange context write while idle")

  write_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) xe_wr_en |-> 32'(xe_wr_addr) < 32'(words))
  else `SRG_CHK_FAIL($sformatf("exchange write of word %0d beyond the frame", $sampled(xe_wr_addr)))

  no_negative_zero :
  assert property (@(posedge clk) disable iff (!rst_n) xe_wr_en |-> !negative_zero)
  else `SRG_CHK_FAIL($sformatf("extrinsic word %h written with a negative zero code", $sampled(xe_wr_data)))

  one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !psk8 |-> !(pending[0] && pending[1]))
  else `SRG_CHK_FAIL("both engines write an extrinsic word in one cycle")

  // An 8PSK word never overwrites one still waiting for the port
  pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      psk8 |-> (!pending_load[0] || !pending[0] || issue[0]) && (!pending_load[1] || !pending[1] || issue[1]))
  else `SRG_CHK_FAIL("8PSK word completed while the word before it still waits for the port")

  // The mode is the start cycle's for the whole pass
  mode_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_start && !eq_busy && !eq_abort |=> psk8 == $past(start_psk8))
  else `SRG_CHK_FAIL("pass mode differs from eq_psk8 at its start")

  mode_steady :
  assert property (@(posedge clk) disable iff (!rst_n) eq_busy && !eq_done && !eq_abort |=> $stable(psk8))
  else `SRG_CHK_FAIL("pass mode changed between the start and the end of a pass")

endmodule

// Energy table engine
//
// Every table start runs the engine through each energy class once, and the
// engine is idle otherwise.
module srg_eq_table_chk (
    input wire clk,
    input wire rst_n,
    input wire table_start,
    input wire run
);

  localparam int Classes = `SRG_EQ_CLASSES;

  // Count the classes left in the table
  int left;

  always @(posedge clk) begin
    if (!rst_n) begin
      left <= 0;
    end else if (table_start) begin
      left <= Classes;
    end else if (left != 0) begin
      left <= left - 1;
    end
  end

  table_run :
  assert property (@(posedge clk) disable iff (!rst_n) run == (left != 0))
  else `SRG_CHK_FAIL($sformatf("energy table engine run %0d with %0d classes left", run, left))

endmodule

// Alpha banks of one engine
module srg_eq_alpha_chk (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        clear,
    input wire                        store,
    input wire                        store_bank,
    input wire [`SRG_EQ_ADDR_W-1:0]   store_addr,
    input wire                        rd_en,
    input wire                        rd_bank
);

  // Track the bank of the last store of the pass
  logic seen_reg;
  logic last_bank_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      seen_reg <= 1'b0;
    end else if (store) begin
      seen_reg <= 1'b1;
    end
    if (store) begin
      last_bank_reg <= store_bank;
    end
  end

  bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(store && rd_en && store_bank == rd_bank))
  else `SRG_CHK_FAIL($sformatf("alpha bank %0d written and read in one cycle", store_bank))

  bank_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      store && seen_reg && store_addr == '0 |-> store_bank != last_bank_reg)
  else `SRG_CHK_FAIL("alpha window started in the bank of the previous window")

  bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      store && seen_reg && store_addr != '0 |-> store_bank == last_bank_reg)
  else `SRG_CHK_FAIL("alpha bank changed inside a window")

  store_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      store && seen_reg && store_addr != '0 |-> store_addr == $past(store_addr, 1) + 1'b1 || !$past(store, 1))
  else `SRG_CHK_FAIL("alpha stores out of order")

endmodule

// Spread and candidate gap of one recursion
//
// Metrics are read relative to state 0, which is exact while the spread is
// below 2^(SM_W-1). A gap below 2^(SM_W-1) is what the wrapped compare needs.
module srg_eq_spread_chk #(
    parameter bit Backward = 1'b0
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         check,
    input wire [`SRG_EQ_ALPHA_W-1:0]   metrics,
    input wire [`SRG_EQ_GAMMA_W-1:0]   gamma
);

  localparam int States = `SRG_STATES;
  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int SpreadMax = `SRG_ISI_MEM * `SRG_BM_MAX;
  localparam int GapMax = (`SRG_ISI_MEM + 1) * `SRG_BM_MAX;
  localparam int Half = 1 << (SmW - 1);

  int relative[States];
  int spread;
  int gap;

  always_comb begin
    int lowest;
    int highest;
    lowest  = 0;
    highest = 0;
    for (int s = 0; s < States; s++) begin
      logic signed [SmW-1:0] difference;
      difference  = metrics[s*SmW+:SmW] - metrics[0+:SmW];
      relative[s] = int'(difference);
      if (relative[s] < lowest) lowest = relative[s];
      if (relative[s] > highest) highest = relative[s];
    end
    spread = highest - lowest;
  end

  // Compare the candidates of every state in true arithmetic
  always_comb begin
    gap = 0;
    for (int s = 0; s < States; s++) begin
      int candidate[4];
      int lowest;
      int highest;
      for (int j = 0; j < 4; j++) begin
        int source;
        int branch;
        if (Backward) begin
          branch = 4 * s + j;
          source = branch % States;
        end else begin
          branch = s + States * j;
          source = branch >> 2;
        end
        candidate[j] = relative[source] + int'(gamma[branch*BmW+:BmW]);
      end
      lowest  = candidate[0];
      highest = candidate[0];
      for (int j = 1; j < 4; j++) begin
        if (candidate[j] < lowest) lowest = candidate[j];
        if (candidate[j] > highest) highest = candidate[j];
      end
      if (highest - lowest > gap) gap = highest - lowest;
    end
  end

  spread_bound :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> spread <= SpreadMax)
  else `SRG_CHK_FAIL($sformatf("state metric spread %0d above %0d", spread, SpreadMax))

  gap_bound :
  assert property (@(posedge clk) disable iff (!rst_n) check |-> gap <= GapMax && gap < Half)
  else `SRG_CHK_FAIL($sformatf("candidate gap %0d above %0d", gap, GapMax))

endmodule

// Cycles of a recursion step
//
// An 8PSK step is cycle 0 then cycle 1 with the valid in both, and the mode
// holds across it. A QPSK step has no cycle 1. A clear in the cycle that
// forms the partial would leave cycle 1 with a partial of the old metrics.
// The unit reset of an abort in cycle 0 drops cycle 1. That reset is read in
// cycle 0 itself, because disable iff reads it after the edge.
// The recursions register their mode selects a cycle ahead, so the mode must
// also hold from the cycle before each step cycle.
module srg_eq_fold_chk (
    input wire clk,
    input wire rst_n,
    input wire psk8,
    input wire clear,
    input wire step,
    input wire half
);

  fold_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear && psk8 && step && !half))
  else `SRG_CHK_FAIL("metrics cleared in cycle 0 of an 8PSK step")

  fold_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && psk8 && step && !half |=> psk8 && step && half)
  else `SRG_CHK_FAIL("8PSK cycle 0 not followed by its cycle 1")

  fold_order :
  assert property (@(posedge clk) disable iff (!rst_n) psk8 && step && half |-> $past(psk8 && step && !half))
  else `SRG_CHK_FAIL("8PSK cycle 1 without its cycle 0")

  fold_qpsk :
  assert property (@(posedge clk) disable iff (!rst_n) !psk8 && step |-> !half)
  else `SRG_CHK_FAIL("QPSK step marked as cycle 1")

  fold_mode :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> psk8 == $past(psk8))
  else `SRG_CHK_FAIL("mode changed in the cycle before a step cycle")

endmodule

// Extrinsic values at the coders and their codes
//
// The coder inputs of a step are registered as its codes, so the values are
// checked one cycle before the codes leave with m_valid.
module srg_eq_llr_chk (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         m_valid,
    input wire [3*`SRG_LLR_W-1:0]      code_value,
    input wire [`SRG_EQ_EXT_W-1:0]     m_ext
);

  localparam int LlrW = `SRG_LLR_W;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int IdxW = `SRG_XCODE_IDX_W;

  ext_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> $past($signed(code_value[0+:LlrW]) >= -`SRG_LLR_MAX)
                  && $past($signed(code_value[LlrW+:LlrW]) >= -`SRG_LLR_MAX)
                  && $past($signed(code_value[2*LlrW+:LlrW]) >= -`SRG_LLR_MAX))
  else `SRG_CHK_FAIL($sformatf("extrinsic LLR below -%0d at a coder", `SRG_LLR_MAX))

  ext_no_negative_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> !(m_ext[`SRG_XCODE_SIGN] && m_ext[0+:IdxW] == '0)
                  && !(m_ext[CodeW+`SRG_XCODE_SIGN] && m_ext[CodeW+:IdxW] == '0)
                  && !(m_ext[2*CodeW+`SRG_XCODE_SIGN] && m_ext[2*CodeW+:IdxW] == '0))
  else `SRG_CHK_FAIL($sformatf("extrinsic codes %h hold a negative zero", $sampled(m_ext)))

endmodule

bind srg_bcjr_ctl srg_eq_chk u_eq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .eq_start     (eq_start),
    .eq_abort     (eq_abort),
    .eq_done      (eq_done),
    .eq_busy      (eq_busy),
    .psk8         (psk8),
    .start_psk8   (start_psk8),
    .table_start  (table_start),
    .eq_sym_rd_en (eq_sym_rd_en),
    .xe_rd_en     (xe_rd_en),
    .xe_wr_en     (xe_wr_en),
    .xe_wr_addr   (xe_wr_addr),
    .xe_wr_data   (xe_wr_data),
    .words        (words_reg),
    .pending      (pending_reg),
    .issue        (issue),
    .pending_load (psk8_pending_load)
);

bind srg_bmu srg_eq_table_chk u_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .table_start (table_start),
    .run         (run_reg)
);

bind srg_acs_fwd srg_eq_alpha_chk u_alpha_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .store      (store),
    .store_bank (store_bank),
    .store_addr (store_addr),
    .rd_en      (rd_en),
    .rd_bank    (rd_bank)
);

bind srg_acs_fwd srg_eq_spread_chk #(
    .Backward (1'b0)
) u_spread_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .check   (step && !psk8),
    .metrics (alpha_reg),
    .gamma   (s_gamma)
);

bind srg_acs_bwd srg_eq_spread_chk #(
    .Backward (1'b1)
) u_spread_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .check   (step && !psk8),
    .metrics (beta_reg),
    .gamma   (s_gamma)
);

bind srg_acs_fwd srg_eq_fold_chk u_fold_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .psk8  (psk8),
    .clear (clear),
    .step  (step),
    .half  (half_reg)
);

bind srg_acs_bwd srg_eq_fold_chk u_fold_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .psk8  (psk8),
    .clear (s_tag[`SRG_EQ_TAG_FIRST]),
    .step  (step),
    .half  (half_reg)
);

bind srg_llr srg_eq_llr_chk u_llr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .m_valid    (m_valid),
    .code_value ({u_code_axis.value, u_code_q.value, u_code_i.value}),
    .m_ext      (m_ext)
);
