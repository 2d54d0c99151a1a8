// 8PSK metric spread proof harness

`include "srg_defs.vh"

module srg_modulo_spread8 #(
    parameter int Memory = 1
) (
    input wire                                     clk,
    input wire [(1 << (3 * Memory + 3))*`SRG_BM_W-1:0] gamma
);

  localparam int States = 1 << (3 * Memory);
  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int RelW = SmW + 2;
  localparam int SpreadMax = Memory * `SRG_BM_MAX;
  localparam int GapMax = (Memory + 1) * `SRG_BM_MAX;
  localparam int Half = 1 << (SmW - 1);

  // True metrics relative to state 0, equal in the first cycle
  reg                    started_reg = 1'b0;
  reg signed [RelW-1:0]  rel_reg [States];

  wire signed [RelW-1:0] candidate [States][8];
  logic signed [RelW-1:0] best [States];

  // Branch s + STATES*c comes from state (s + STATES*c) / 8, oldest symbol c
  for (genvar s = 0; s < States; s++) begin : g_state
    for (genvar c = 0; c < 8; c++) begin : g_candidate
      wire [BmW-1:0] branch_metric;

      assign branch_metric = gamma[(s + States * c)*BmW +: BmW];
      assign candidate[s][c] = rel_reg[(s + States * c) / 8] + $signed({{(RelW-BmW){1'b0}}, branch_metric});
    end

    always_comb begin
      best[s] = candidate[s][0];
      for (int c = 1; c < 8; c++) if (candidate[s][c] < best[s]) best[s] = candidate[s][c];
    end
  end

  // Step the recursion and renormalize to state 0
  always @(posedge clk) begin
    started_reg <= 1'b1;
    for (int s = 0; s < States; s++) begin
      if (!started_reg) rel_reg[s] <= '0;
      else rel_reg[s] <= best[s] - best[0];
    end
  end

  // Spread of the metrics and the largest candidate gap of a state
  logic signed [RelW-1:0] lowest;
  logic signed [RelW-1:0] highest;
  logic signed [RelW-1:0] gap;

  always_comb begin
    lowest  = rel_reg[0];
    highest = rel_reg[0];
    gap     = '0;
    for (int s = 1; s < States; s++) begin
      if (rel_reg[s] < lowest) lowest = rel_reg[s];
      if (rel_reg[s] > highest) highest = rel_reg[s];
    end
    for (int s = 0; s < States; s++) begin
      for (int c = 0; c < 8; c++) begin
        if (candidate[s][c] - best[s] > gap) gap = candidate[s][c] - best[s];
      end
    end
  end

  always @(posedge clk) begin
    if (started_reg) begin
      assert (rel_reg[0] == '0);
      assert (highest - lowest <= SpreadMax);
      assert (gap <= GapMax && gap < Half);
    end
  end

endmodule
