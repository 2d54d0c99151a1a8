// Memory 2 trellis step proof harness

`include "srg_defs.vh"

// State u + 4x of ISI memory 2 has the sources x + 4j, the states whose
// newest symbol is x, so its new metric lies in [low[x], low[x] + 511] by
// the single state proof. Two rows u and v of new metrics are enough to
// carry the bounds over every pair of states. The 8PSK trellis of memory 2
// is the same with radix 8 (state u + 8x, sources x + 8j).
module srg_modulo_row #(
    parameter int Radix = 4
) (
    input wire                            clk,
    input wire [Radix*(`SRG_SM_W+2)-1:0]  low,
    input wire [Radix*(`SRG_SM_W+2)-1:0]  row_u,
    input wire [Radix*(`SRG_SM_W+2)-1:0]  row_v
);

  localparam int SmW = `SRG_SM_W;
  localparam int RelW = SmW + 2;
  localparam int Bound = (1 << (SmW - 1)) - 1;
  localparam int SpreadMax = 2 * `SRG_BM_MAX;

  logic signed [RelW-1:0] source_low[Radix];
  logic signed [RelW-1:0] metric_u[Radix];
  logic signed [RelW-1:0] metric_v[Radix];
  logic signed [RelW-1:0] newest_u;
  logic signed [RelW-1:0] newest_v;

  always_comb begin
    for (int x = 0; x < Radix; x++) begin
      source_low[x] = low[x*RelW+:RelW];
      metric_u[x]   = row_u[x*RelW+:RelW];
      metric_v[x]   = row_v[x*RelW+:RelW];
    end
    newest_u = metric_u[0];
    newest_v = metric_v[0];
    for (int x = 1; x < Radix; x++) begin
      if (metric_u[x] < newest_u) newest_u = metric_u[x];
      if (metric_v[x] < newest_v) newest_v = metric_v[x];
    end
  end

  // The lowest metrics of the newest symbols lie within 511 of each other
  // now, and so they do after the step, and every pair of metrics lies
  // within 2 x 511
  always @(posedge clk) begin
    for (int x = 0; x < Radix; x++) begin
      assume (source_low[x] <= Bound / 2 && source_low[x] >= -Bound / 2);
      assume (metric_u[x] >= source_low[x] && metric_u[x] - source_low[x] <= `SRG_BM_MAX);
      assume (metric_v[x] >= source_low[x] && metric_v[x] - source_low[x] <= `SRG_BM_MAX);
      for (int y = 0; y < Radix; y++) begin
        assume (source_low[x] - source_low[y] <= `SRG_BM_MAX);
        assert (metric_u[x] - metric_v[y] <= SpreadMax);
      end
    end
    assert (newest_u - newest_v <= `SRG_BM_MAX);
  end

endmodule
