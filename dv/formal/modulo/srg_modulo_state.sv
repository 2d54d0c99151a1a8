// 8PSK recursion state proof harness

`include "srg_defs.vh"

module srg_modulo_state #(
    parameter int Memory = 2
) (
    input wire                       clk,
    input wire [`SRG_SM_W-1:0]       base,
    input wire [4*(`SRG_SM_W+2)-1:0] rel,
    input wire [4*`SRG_BM_W-1:0]     gamma,
    input wire [4*`SRG_BM_W-1:0]     other_gamma,
    input wire [8*`SRG_SM_W-1:0]     other_source,
    input wire [`SRG_SM_W-1:0]       metric
);

  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int RelW = SmW + 2;
  localparam int SpreadMax = Memory * `SRG_BM_MAX;

  // Alternate the two cycles of back-to-back 8PSK steps
  logic           half_reg = 1'b0;
  logic [SmW-1:0] base_reg;

  always @(posedge clk) begin
    half_reg <= !half_reg;
    if (!half_reg) base_reg <= base;
  end

  // Sources of this cycle on the base of the step
  //
  // Cycle 0 feeds the first-cycle port and cycle 1 the last-cycle port, and
  // the ports that the cycle does not select carry free values.
  wire [SmW-1:0]         step_base;
  wire signed [RelW-1:0] true_candidate [4];
  wire [4*SmW-1:0]       wrapped;

  assign step_base = half_reg ? base_reg : base;

  for (genvar j = 0; j < 4; j++) begin : g_candidate
    wire signed [RelW-1:0] source;

    assign source            = rel[j*RelW +: RelW];
    assign true_candidate[j] = source + $signed({{(RelW-BmW){1'b0}}, gamma[j*BmW +: BmW]});
    assign wrapped[j*SmW +: SmW] = step_base + SmW'(source);
  end

  wire [SmW-1:0] metric_step;

  srg_acs_psk8_state u_state (
      .clk          (clk),
      .select_qpsk  (1'b0),
      .select_first (!half_reg),
      .select_last  (half_reg),
      .fold_first   (!half_reg),
      .source_qpsk  (other_source[0 +: 4*SmW]),
      .source_first (half_reg ? other_source[4*SmW +: 4*SmW] : wrapped),
      .source_last  (half_reg ? wrapped : other_source[4*SmW +: 4*SmW]),
      .gamma_first  (half_reg ? other_gamma : gamma),
      .gamma_last   (half_reg ? gamma : other_gamma),
      .metric       (metric),
      .metric_step  (metric_step)
  );

  // True minima of each cycle
  logic signed [RelW-1:0] low;
  logic signed [RelW-1:0] first_low_reg;
  logic signed [RelW-1:0] step_low;

  always_comb begin
    low = true_candidate[0];
    for (int j = 1; j < 4; j++) if (true_candidate[j] < low) low = true_candidate[j];
    step_low = (low < first_low_reg) ? low : first_low_reg;
  end

  always @(posedge clk) begin
    if (!half_reg) first_low_reg <= low;
  end

  logic sources_ok;

  always_comb begin
    sources_ok = 1'b1;
    for (int j = 0; j < 4; j++) begin
      if ($signed(rel[j*RelW +: RelW]) < 0 || $signed(rel[j*RelW +: RelW]) > SpreadMax) sources_ok = 1'b0;
    end
  end

  // The first cycle holds the metric, the second gives the minimum of both
  always @(posedge clk) begin
    assume (sources_ok);
    if (!half_reg) begin
      assert (metric_step == metric);
    end else begin
      assert (u_state.partial_reg == base_reg + SmW'(first_low_reg));
      assert (metric_step == base_reg + SmW'(step_low));
    end
  end

endmodule
