// Metric spread proof harness

`include "srg_defs.vh"

module srg_modulo_spread #(
    parameter int Memory = 1
) (
    input wire                                           clk,
    input wire [(1 << (2 * Memory + 2))*`SRG_BM_W-1:0]   gamma
);

  localparam int States = 1 << (2 * Memory);
  localparam int Quarter = States / 4;
  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int RelW = SmW + 2;
  localparam int SpreadMax = Memory * `SRG_BM_MAX;
  localparam int GapMax = (Memory + 1) * `SRG_BM_MAX;
  localparam int Half = 1 << (SmW - 1);

  // True metrics relative to state 0, equal in the first cycle
  reg                         started_reg = 1'b0;
  reg signed [RelW-1:0]       rel_reg [States];

  wire signed [RelW-1:0]      candidate [States][4];
  wire signed [RelW-1:0]      best [States];

  for (genvar s = 0; s < States; s++) begin : g_state
    for (genvar j = 0; j < 4; j++) begin : g_candidate
      wire [BmW-1:0] branch_metric;

      assign branch_metric = gamma[(s + States * j)*BmW +: BmW];
      assign candidate[s][j] = rel_reg[(s >> 2) + Quarter * j] + $signed({{(RelW-BmW){1'b0}}, branch_metric});
    end

    wire signed [RelW-1:0] low01;
    wire signed [RelW-1:0] low23;

    assign low01   = (candidate[s][1] < candidate[s][0]) ? candidate[s][1] : candidate[s][0];
    assign low23   = (candidate[s][3] < candidate[s][2]) ? candidate[s][3] : candidate[s][2];
    assign best[s] = (low23 < low01) ? low23 : low01;
  end

  // Step the recursion and renormalize to state 0
  always @(posedge clk) begin
    started_reg <= 1'b1;
    for (int s = 0; s < States; s++) begin
      if (!started_reg) rel_reg[s] <= '0;
      else rel_reg[s] <= best[s] - best[0];
    end
  end

  // Spread of the metrics
  logic signed [RelW-1:0] lowest;
  logic signed [RelW-1:0] highest;

  always_comb begin
    lowest  = rel_reg[0];
    highest = rel_reg[0];
    for (int s = 1; s < States; s++) begin
      if (rel_reg[s] < lowest) lowest = rel_reg[s];
      if (rel_reg[s] > highest) highest = rel_reg[s];
    end
  end

  // Largest gap between a candidate and the minimum of its state
  logic signed [RelW-1:0] gap;

  always_comb begin
    gap = '0;
    for (int s = 0; s < States; s++) begin
      for (int j = 0; j < 4; j++) begin
        if (candidate[s][j] - best[s] > gap) gap = candidate[s][j] - best[s];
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
