// Five-way select proof harness

`include "srg_defs.vh"

module srg_modulo_select (
    input wire                       clk,
    input wire [`SRG_SM_W-1:0]       base,
    input wire [5*(`SRG_SM_W+2)-1:0] rel
);

  localparam int SmW = `SRG_SM_W;
  localparam int RelW = SmW + 2;
  localparam int GapMax = 3 * `SRG_BM_MAX;

  // The partial (index 0) and four candidates within the 8PSK gap
  wire signed [RelW-1:0] value [5];
  wire [SmW-1:0]         wrapped [5];

  for (genvar i = 0; i < 5; i++) begin : g_value
    assign value[i]   = rel[i*RelW +: RelW];
    assign wrapped[i] = base + SmW'(value[i]);
  end

  wire [3:0]     order;
  wire [SmW-1:0] four;
  wire [SmW-1:0] best;

  srg_acs_pick u_pick (
      .candidate ({wrapped[4], wrapped[3], wrapped[2], wrapped[1]}),
      .pick      (order),
      .best      (four)
  );

  srg_acs_fold u_fold (
      .partial   (wrapped[0]),
      .candidate ({wrapped[4], wrapped[3], wrapped[2], wrapped[1]}),
      .order     (order),
      .best      (best)
  );

  // Lowest index among the true minima
  logic signed [RelW-1:0] low;
  logic [4:0]             expected_pick;
  logic                   values_ok;

  always_comb begin
    low           = value[0];
    expected_pick = 5'b00001;
    values_ok     = 1'b1;
    for (int i = 1; i < 5; i++) begin
      if (value[i] < low) begin
        low           = value[i];
        expected_pick = 5'b00001 << i;
      end
    end
    for (int i = 0; i < 5; i++) begin
      if (value[i] < 0 || value[i] > GapMax) values_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    assume (values_ok);
    assert (u_fold.pick == expected_pick);
    assert (best == base + SmW'(low));
  end

endmodule
