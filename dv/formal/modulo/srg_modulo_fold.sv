// 8PSK fold proof harness

`include "srg_defs.vh"

module srg_modulo_fold #(
    parameter int Memory = 2
) (
    input wire                       clk,
    input wire [`SRG_SM_W-1:0]       base,
    input wire [8*(`SRG_SM_W+2)-1:0] rel,
    input wire [8*`SRG_BM_W-1:0]     gamma
);

  localparam int SmW = `SRG_SM_W;
  localparam int BmW = `SRG_BM_W;
  localparam int RelW = SmW + 2;
  localparam int SpreadMax = Memory * `SRG_BM_MAX;

  // True candidates of one state over the eight folded symbols
  //
  // The sources are eight metrics within the 8PSK spread of their lowest,
  // and the RTL sees each candidate modulo 2^SM_W on top of a free base.
  wire signed [RelW-1:0] source [8];
  wire signed [RelW-1:0] true_candidate [8];
  wire [SmW-1:0]         wrapped [8];

  for (genvar c = 0; c < 8; c++) begin : g_candidate
    assign source[c]         = rel[c*RelW +: RelW];
    assign true_candidate[c] = source[c] + $signed({{(RelW-BmW){1'b0}}, gamma[c*BmW +: BmW]});
    assign wrapped[c]        = base + SmW'(true_candidate[c]);
  end

  // Cycle 0: the four-way pick of symbols 0 to 3 fills the partial
  wire [3:0]     first_order;
  wire [SmW-1:0] partial;

  srg_acs_pick u_first (
      .candidate ({wrapped[3], wrapped[2], wrapped[1], wrapped[0]}),
      .pick      (first_order),
      .best      (partial)
  );

  // Cycle 1: the five-way select of the partial and symbols 4 to 7
  wire [3:0]     last_order;
  wire [SmW-1:0] unused_four;
  wire [SmW-1:0] best;

  srg_acs_pick u_last (
      .candidate ({wrapped[7], wrapped[6], wrapped[5], wrapped[4]}),
      .pick      (last_order),
      .best      (unused_four)
  );

  srg_acs_fold u_fold (
      .partial   (partial),
      .candidate ({wrapped[7], wrapped[6], wrapped[5], wrapped[4]}),
      .order     (last_order),
      .best      (best)
  );

  // True minima and the tie order, the partial taking ties
  logic signed [RelW-1:0] first_low;
  logic signed [RelW-1:0] low;
  logic [4:0]             expected_pick;

  always_comb begin
    first_low = true_candidate[0];
    for (int c = 1; c < 4; c++) if (true_candidate[c] < first_low) first_low = true_candidate[c];
    low           = first_low;
    expected_pick = 5'b00001;
    for (int c = 4; c < 8; c++) begin
      if (true_candidate[c] < low) begin
        low           = true_candidate[c];
        expected_pick = 5'b00001 << (c - 3);
      end
    end
  end

  logic sources_ok;

  always_comb begin
    sources_ok = 1'b1;
    for (int c = 0; c < 8; c++) begin
      if (source[c] < 0 || source[c] > SpreadMax) sources_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    assume (sources_ok);
    assert (partial == base + SmW'(first_low));
    assert (u_fold.pick == expected_pick);
    assert (best == base + SmW'(low));
  end

endmodule
