// 8PSK select checker

`include "srg_defs.vh"
`include "srg_eq_tags.vh"
`include "srg_chk.svh"

// Five-way select of one recursion
//
// The checker forms every candidate of an 8PSK step itself, from the metrics
// held in cycle 0 and the branch metrics of each cycle, and folds them with
// the wrapped compare. A partial kept wrongly therefore shows in the result
// of cycle 1, and the metrics must not move after cycle 0. Candidates are
// placed as in the branch position table of the architecture guide.
module srg_psk8_select_chk #(
    parameter bit Backward = 1'b0
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       psk8,
    input wire                       clear,
    input wire                       step,
    input wire                       half,
    input wire [`SRG_EQ_ALPHA_W-1:0] metrics,
    input wire [`SRG_EQ_GAMMA_W-1:0] gamma
);

  localparam int States = `SRG_STATES;
  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int Memory = `SRG_ISI_MEM - 1;
  localparam int Psk8States = 1 << (3 * Memory);
  localparam int Row = Psk8States / 8;
  localparam int SpreadMax = Memory * `SRG_BM_MAX;
  localparam int GapMax = (Memory + 1) * `SRG_BM_MAX;

  // Turn every symbol of a state by four
  function automatic int half_turn();
    int turn;
    turn = 0;
    for (int i = 0; i < Memory; i++) turn |= 4 << (3 * i);
    return turn;
  endfunction

  localparam int HalfTurn = half_turn();

  // Find the source state and branch position of candidate j of state s
  function automatic int source_of(input int state, input int index, input int cycle);
    int symbol;
    symbol = index + 4 * cycle;
    if (Backward) return (8 * state + symbol) % Psk8States;
    return (state >> 3) + Row * symbol;
  endfunction

  function automatic int position_of(input int state, input int index, input int cycle);
    int turned;
    turned = cycle != 0 ? (state ^ HalfTurn) : state;
    if (Backward) return 4 * turned + index;
    return turned + States * index;
  endfunction

  wire first = step && psk8 && !half;
  wire last = step && psk8 && half;

  logic [ SmW-1:0] base_reg    [    States];
  logic [ SmW-1:0] partial_reg [Psk8States];
  logic            open_reg;
  logic [ SmW-1:0] best_first  [Psk8States];
  logic [ SmW-1:0] expected    [    States];
  int              gap;

  // Fold the four candidates of cycle 0
  always_comb begin
    for (int s = 0; s < Psk8States; s++) begin
      logic [SmW-1:0] candidate;
      logic signed [SmW-1:0] below;
      best_first[s] = '0;
      for (int j = 0; j < 4; j++) begin
        candidate = metrics[source_of(s, j, 0)*SmW+:SmW] + SmW'(gamma[position_of(s, j, 0)*BmW+:BmW]);
        below = candidate - best_first[s];
        if (j == 0 || below < 0) best_first[s] = candidate;
      end
    end
  end

  // Measure the spread of the 8PSK states against state 0
  int spread;

  always_comb begin
    int lowest;
    int highest;
    lowest  = 0;
    highest = 0;
    for (int s = 1; s < Psk8States; s++) begin
      logic signed [SmW-1:0] offset;
      offset = metrics[s*SmW+:SmW] - metrics[0+:SmW];
      if (int'(offset) < lowest) lowest = int'(offset);
      if (int'(offset) > highest) highest = int'(offset);
    end
    spread = highest - lowest;
  end

  // Fold the partial with the four half-turned candidates of cycle 1
  always_comb begin
    gap = 0;
    for (int s = 0; s < States; s++) expected[s] = base_reg[s];
    for (int s = 0; s < Psk8States; s++) begin
      logic [SmW-1:0] candidate;
      logic signed [SmW-1:0] offset;
      int lowest;
      int highest;
      expected[s] = partial_reg[s];
      lowest = 0;
      highest = 0;
      for (int j = 0; j < 4; j++) begin
        candidate = base_reg[source_of(s, j, 1)] + SmW'(gamma[position_of(s, j, 1)*BmW+:BmW]);
        offset = candidate - partial_reg[s];
        if (int'(offset) < lowest) begin
          lowest = int'(offset);
          expected[s] = candidate;
        end
        if (int'(offset) > highest) highest = int'(offset);
      end
      if (highest - lowest > gap) gap = highest - lowest;
    end
  end

  // Keep cycle 0's metrics and partials
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else begin
      open_reg <= first;
    end
    if (first) begin
      for (int s = 0; s < States; s++) base_reg[s] <= metrics[s*SmW+:SmW];
      for (int s = 0; s < Psk8States; s++) partial_reg[s] <= best_first[s];
    end
  end

  // Register the result of cycle 1 for the compare with the new metrics
  logic [`SRG_EQ_ALPHA_W-1:0] expected_reg;
  logic                       check_reg;
  int                         wrong;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= 1'b0;
    end else begin
      check_reg <= last && open_reg && !clear;
    end
    for (int s = 0; s < States; s++) expected_reg[s*SmW+:SmW] <= expected[s];
  end

  always_comb begin
    wrong = -1;
    for (int s = States - 1; s >= 0; s--) begin
      if (metrics[s*SmW+:SmW] !== expected_reg[s*SmW+:SmW]) wrong = s;
    end
  end

  a_select_five :
  assert property (@(posedge clk) disable iff (!rst_n) check_reg |-> wrong < 0)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_select_chk: state %0d metric %0d after cycle 1, best of five is %0d",
                               $sampled(wrong), $sampled(metrics[wrong*SmW+:SmW]),
                               $sampled(expected_reg[wrong*SmW+:SmW])))

  a_select_hold :
  assert property (@(posedge clk) disable iff (!rst_n) first && !clear |=> metrics === $past(metrics))
  else `SRG_CHK_FAIL("srg_psk8_select_chk: state metrics changed after cycle 0 of an 8PSK step")

  a_select_spread :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> spread <= SpreadMax)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_select_chk: 8PSK state metrics %0d apart, above %0d", $sampled(spread), SpreadMax))

  a_select_gap :
  assert property (@(posedge clk) disable iff (!rst_n) last && open_reg |-> gap <= GapMax)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_select_chk: five candidates %0d apart, above %0d", $sampled(gap), GapMax))

endmodule
