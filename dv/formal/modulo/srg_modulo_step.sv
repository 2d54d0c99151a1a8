// Modulo recursion step proof harness

`include "srg_defs.vh"

module srg_modulo_step #(
    parameter int Memory = 1
) (
    input wire                                           clk,
    input wire [(1 << (2 * Memory + 2))*`SRG_BM_W-1:0]   gamma,
    input wire [(1 << (2 * Memory))*(`SRG_SM_W+2)-1:0]   rel
);

  localparam int States = 1 << (2 * Memory);
  localparam int Quarter = States / 4;
  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int RelW = SmW + 2;
  localparam int SpreadMax = Memory * `SRG_BM_MAX;

  // True metrics relative to state 0
  wire signed [RelW-1:0]      true_metric [States];

  for (genvar s = 0; s < States; s++) begin : g_metric
    assign true_metric[s] = rel[s*RelW +: RelW];
  end

  // Spread of the true metrics
  logic signed [RelW-1:0] lowest;
  logic signed [RelW-1:0] highest;

  always_comb begin
    lowest  = true_metric[0];
    highest = true_metric[0];
    for (int s = 1; s < States; s++) begin
      if (true_metric[s] < lowest) lowest = true_metric[s];
      if (true_metric[s] > highest) highest = true_metric[s];
    end
  end

  // One step of both recursions, the wrapped one through the RTL pick
  //
  // The wrapped candidates are the true ones modulo 2^SM_W. The RTL adds
  // its wrapped metrics to the branch metrics modulo 2^SM_W, which gives
  // the same values plus a constant that every compare cancels.
  wire signed [RelW-1:0]      true_candidate [States][4];
  wire        [4*SmW-1:0]     wrapped_candidate [States];
  wire        [SmW-1:0]       best [States];
  wire signed [RelW-1:0]      true_best [States];

  for (genvar s = 0; s < States; s++) begin : g_state
    for (genvar j = 0; j < 4; j++) begin : g_candidate
      wire [BmW-1:0] branch_metric;

      assign branch_metric = gamma[(s + States * j)*BmW +: BmW];
      assign true_candidate[s][j] = true_metric[(s >> 2) + Quarter * j] + $signed({{(RelW-BmW){1'b0}}, branch_metric});
      assign wrapped_candidate[s][j*SmW +: SmW] = SmW'(true_candidate[s][j]);
    end

    srg_acs_pick u_pick (
        .candidate (wrapped_candidate[s]),
        .best      (best[s])
    );

    wire signed [RelW-1:0] low01;
    wire signed [RelW-1:0] low23;

    assign low01        = (true_candidate[s][1] < true_candidate[s][0]) ? true_candidate[s][1] : true_candidate[s][0];
    assign low23        = (true_candidate[s][3] < true_candidate[s][2]) ? true_candidate[s][3] : true_candidate[s][2];
    assign true_best[s] = (low23 < low01) ? low23 : low01;
  end

  // The pick is the true minimum, so the new wrapped metrics stay exact
  logic step_ok;

  always_comb begin
    step_ok = 1'b1;
    for (int s = 0; s < States; s++) begin
      if (best[s] != SmW'(true_best[s])) step_ok = 1'b0;
    end
  end

  // Assume the spread invariant of the other proof
  always @(posedge clk) begin
    assume (true_metric[0] == '0);
    assume (highest - lowest <= SpreadMax);
    assert (step_ok);
  end

endmodule
