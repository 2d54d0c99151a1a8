// Cancellation context checkers

`include "srg_defs.vh"
`include "srg_chk.svh"
`include "srg_eq_tags.vh"

// Pass-start a-priori codes of the equalizer
//
// Every exchange read of a pass must find its word unwritten by the pass, so
// the read data is the pass-start value. The shadow keeps that data word by
// word, and every context pair that a stream uses must equal the shadow value
// of its symbol. A symbol whose word the pass never read has no pass-start
// value to compare with, and its use fails. The pair context is QPSK only,
// and the read and write rules hold in both modes.
module srg_cancel_chk (
    input wire                                         clk,
    input wire                                         rst_n,
    input wire                                         eq_start,
    input wire                                         eq_first_pass,
    input wire                                         eq_busy,
    input wire                                         psk8,
    input wire                                         xe_rd_en,
    input wire [                   `SRG_XC_ADDR_W-1:0] xe_rd_addr,
    input wire [                   `SRG_XC_DATA_W-1:0] xe_rd_data,
    input wire                                         xe_wr_en,
    input wire [                   `SRG_XC_ADDR_W-1:0] xe_wr_addr,
    input wire [    `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0] m_tag,
    input wire [`SRG_EQ_STREAMS*`SRG_EQ_CONTEXT_W-1:0] m_context
);

  localparam int Words = `SRG_XC_WORDS;
  localparam int AddrW = `SRG_XC_ADDR_W;
  localparam int DataW = `SRG_XC_DATA_W;
  localparam int ReadLat = `SRG_XC_RD_LAT;
  localparam int Streams = `SRG_EQ_STREAMS;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int ContextW = `SRG_EQ_CONTEXT_W;
  localparam int Pairs = `SRG_EXTRA_TAPS;
  localparam int PairW = `SRG_EQ_PRIOR_W;
  localparam int SymbolsPerWord = `SRG_SYMS_PER_WORD;
  localparam int IsiMem = `SRG_ISI_MEM;

  wire pass_start = eq_start && !eq_busy;

  // Track the pass and the words it wrote
  logic first_pass_reg;
  logic written_reg[Words];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pass_reg <= 1'b1;
    end else if (pass_start) begin
      first_pass_reg <= eq_first_pass;
    end
    if (!rst_n || pass_start) begin
      for (int w = 0; w < Words; w++) written_reg[w] <= 1'b0;
    end else if (xe_wr_en) begin
      written_reg[xe_wr_addr] <= 1'b1;
    end
  end

  // Follow each read to its data
  logic             read_valid_reg[ReadLat];
  logic [AddrW-1:0] read_addr_reg [ReadLat];

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      for (int i = 0; i < ReadLat; i++) read_valid_reg[i] <= 1'b0;
    end else begin
      read_valid_reg[0] <= xe_rd_en;
      for (int i = 1; i < ReadLat; i++) read_valid_reg[i] <= read_valid_reg[i-1];
    end
    read_addr_reg[0] <= xe_rd_addr;
    for (int i = 1; i < ReadLat; i++) read_addr_reg[i] <= read_addr_reg[i-1];
  end

  wire              arrive = read_valid_reg[ReadLat-1];
  wire  [AddrW-1:0] arrive_addr = read_addr_reg[ReadLat-1];

  // Keep the pass-start words
  logic [DataW-1:0] shadow_reg                             [Words];
  logic             shadow_valid_reg                       [Words];

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      for (int w = 0; w < Words; w++) shadow_valid_reg[w] <= 1'b0;
    end else if (arrive) begin
      shadow_valid_reg[arrive_addr] <= 1'b1;
    end
    if (arrive) begin
      shadow_reg[arrive_addr] <= xe_rd_data;
    end
  end

  a_read_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n) xe_rd_en |-> !written_reg[xe_rd_addr])
  else `SRG_CHK_FAIL($sformatf("exchange word %0d read after the pass wrote it", $sampled(xe_rd_addr)))

  a_read_not_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      xe_rd_en && xe_wr_en |-> xe_rd_addr != xe_wr_addr)
  else `SRG_CHK_FAIL($sformatf("exchange word %0d read and written in one cycle", $sampled(xe_rd_addr)))

  a_reread_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive && shadow_valid_reg[arrive_addr] |-> xe_rd_data == shadow_reg[arrive_addr])
  else `SRG_CHK_FAIL($sformatf("exchange word %0d read twice in the pass with different data", $sampled(arrive_addr)))

  // Check the context of every stream
  for (genvar k = 0; k < Streams; k++) begin : g_stream
    wire  [    TagW-1:0] tag = m_tag[k*TagW+:TagW];
    wire  [ContextW-1:0] used = m_context[k*ContextW+:ContextW];
    wire                 valid = tag[`SRG_EQ_TAG_VALID] && !psk8;

    int                  n;
    int                  missing;
    logic [ContextW-1:0] expected;
    logic                known;

    // Look up the pass-start pair of each context symbol
    always_comb begin
      int word;
      int offset;
      word = int'(tag[`SRG_EQ_TAG_WORD_LSB+:`SRG_EQ_TAG_WORD_W]);
      offset = int'(tag[`SRG_EQ_TAG_OFFSET]);
      n = SymbolsPerWord * word + offset;
      expected = '0;
      known = 1'b1;
      missing = -1;
      for (int j = 0; j < Pairs; j++) begin
        int source;
        int source_word;
        int position;
        source = n - IsiMem - 1 - j;
        source_word = source / SymbolsPerWord;
        position = source % SymbolsPerWord;
        if (!first_pass_reg && source >= 0) begin
          if (arrive && int'(arrive_addr) == source_word) begin
            expected[j*PairW+:PairW] = xe_rd_data[position*PairW+:PairW];
          end else if (shadow_valid_reg[source_word]) begin
            expected[j*PairW+:PairW] = shadow_reg[source_word][position*PairW+:PairW];
          end else begin
            known = 1'b0;
            if (missing < 0) missing = source;
          end
        end
      end
    end

    a_context_read :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> known)
    else `SRG_CHK_FAIL($sformatf("stream %0d: symbol %0d of the context was never read", k, $sampled(missing)))

    a_context_value :
    assert property (@(posedge clk) disable iff (!rst_n) valid && known |-> used == expected)
    else `SRG_CHK_FAIL($sformatf("stream %0d, n = %0d: %h, not %h", k, $sampled(n), $sampled(used), $sampled(expected)))
  end

endmodule

bind srg_bcjr_ctl srg_cancel_chk u_cancel_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .eq_start     (eq_start),
    .eq_first_pass(eq_first_pass),
    .eq_busy      (eq_busy),
    .psk8         (psk8),
    .xe_rd_en     (xe_rd_en),
    .xe_rd_addr   (xe_rd_addr),
    .xe_rd_data   (xe_rd_data),
    .xe_wr_en     (xe_wr_en),
    .xe_wr_addr   (xe_wr_addr),
    .m_tag        (m_tag),
    .m_context    (m_context)
);
