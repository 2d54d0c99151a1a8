// Single state step proof harness

`include "srg_defs.vh"

module srg_modulo_local #(
    parameter int Memory = 2,
    parameter int Radix = 4
) (
    input wire                            clk,
    input wire [Radix*(`SRG_SM_W+2)-1:0]  source,
    input wire [Radix*`SRG_BM_W-1:0]      gamma
);

  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int RelW = SmW + 2;
  localparam int Bound = (1 << (SmW - 1)) - 1;
  localparam int SpreadMax = Memory * `SRG_BM_MAX;
  localparam int GapMax = (Memory + 1) * `SRG_BM_MAX;
  localparam int Half = 1 << (SmW - 1);

  // Source metrics of a state, four in QPSK and eight in 8PSK
  logic signed [RelW-1:0] metric[Radix];
  logic signed [RelW-1:0] candidate[Radix];

  always_comb begin
    for (int j = 0; j < Radix; j++) begin
      metric[j]    = source[j*RelW+:RelW];
      candidate[j] = metric[j] + $signed({{(RelW - BmW) {1'b0}}, gamma[j*BmW+:BmW]});
    end
  end

  logic signed [RelW-1:0] metric_min;
  logic signed [RelW-1:0] metric_max;
  logic signed [RelW-1:0] best;
  logic signed [RelW-1:0] worst;

  always_comb begin
    metric_min = metric[0];
    metric_max = metric[0];
    best       = candidate[0];
    worst      = candidate[0];
    for (int j = 1; j < Radix; j++) begin
      if (metric[j] < metric_min) metric_min = metric[j];
      if (metric[j] > metric_max) metric_max = metric[j];
      if (candidate[j] < best) best = candidate[j];
      if (candidate[j] > worst) worst = candidate[j];
    end
  end

  // The new metric lies within 511 above the lowest source, and the
  // candidates lie within (memory + 1) x 511 of each other
  always @(posedge clk) begin
    for (int j = 0; j < Radix; j++) assume (metric[j] <= Bound && metric[j] >= -Bound);
    assume (metric_max - metric_min <= SpreadMax);
    assert (best >= metric_min && best - metric_min <= `SRG_BM_MAX);
    assert (worst - best <= GapMax && worst - best < Half);
  end

endmodule
