// 8PSK frame and exchange checkers

`include "srg_defs.vh"
`include "srg_eq_tags.vh"
`include "srg_chk.svh"

// Frame bounds and pass-start codes of an 8PSK pass
//
// The frame is sized from the header at the pass start: N = 32 NB ZDIV bits,
// S = ceil(N/3) symbols and ceil(S/16) slot words. N is a multiple of 32, so
// the pad positions N and N+1 lie in word N/32, the first word beyond the
// frame.
//
// Every a-priori code that a stream uses must be the code held at the pass
// start. Code i of symbol m sits at position 3m+i, in word (3m+i)/32, so the
// codes of one symbol can come from two words. A word's pass-start value is
// the data of its first read in the pass, taken only when the pass had not
// yet written the word. A code of a word with no such read fails. Pad
// positions read as index 15 with sign 0 and the codes of a first pass as 0.
//
// Each exchange write must also carry exactly the codes that srg_llr returned
// in the pass for the 32 positions of its word.
module srg_psk8_frame_chk (
    input wire                                          clk,
    input wire                                          rst_n,
    input wire                                          eq_start,
    input wire                                          eq_busy,
    input wire                                          eq_first_pass,
    input wire                                          start_psk8,
    input wire [                     `SRG_EQ_NB_W-1:0] hdr_nb,
    input wire [                   `SRG_EQ_ZDIV_W-1:0] hdr_zdiv,
    input wire                                          eq_sym_rd_en,
    input wire [                 `SRG_SLOT_ADDR_W-1:0] eq_sym_rd_addr,
    input wire                                          xe_rd_en,
    input wire [                   `SRG_XC_ADDR_W-1:0] xe_rd_addr,
    input wire [                   `SRG_XC_DATA_W-1:0] xe_rd_data,
    input wire                                          xe_wr_en,
    input wire [                   `SRG_XC_ADDR_W-1:0] xe_wr_addr,
    input wire [                   `SRG_XC_DATA_W-1:0] xe_wr_data,
    input wire [     `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0] m_tag,
    input wire [   `SRG_EQ_STREAMS*`SRG_EQ_PRIOR_W-1:0] m_prior,
    input wire [`SRG_EQ_STREAMS*`SRG_EQ_CONTEXT8_W-1:0] m_context8,
    input wire [                                  1:0] llr_valid,
    input wire [           2*`SRG_EQ_TAG_WORD_W-1:0]  llr_word,
    input wire [                              2*4-1:0] llr_offset,
    input wire [                2*`SRG_EQ_EXT_W-1:0]  llr_ext
);

  localparam int Words = `SRG_XC_WORDS;
  localparam int AddrW = `SRG_XC_ADDR_W;
  localparam int DataW = `SRG_XC_DATA_W;
  localparam int ReadLat = `SRG_XC_RD_LAT;
  localparam int Codes = `SRG_XC_LLRS;
  localparam int CodeW = `SRG_XCODE_W;
  localparam int Streams = `SRG_EQ_STREAMS;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int WordW = `SRG_EQ_TAG_WORD_W;
  localparam int PriorW = `SRG_EQ_PRIOR_W;
  localparam int ExtW = `SRG_EQ_EXT_W;
  localparam int Context8W = `SRG_EQ_CONTEXT8_W;
  localparam int ContextSymbols = `SRG_PSK8_CANCEL_TAPS;
  localparam int IsiMem = `SRG_ISI_MEM;
  localparam int Positions = `SRG_NMAX;
  localparam logic [CodeW-1:0] PadCode = {1'b0, {(CodeW - 1) {1'b1}}};

  wire pass_start = eq_start && !eq_busy;

  // Size the frame and keep the mode and kind of the pass
  logic pass8_reg;
  logic first_pass_reg;
  int   frame_bits;
  int   frame_words;
  int   frame_symbols;
  int   slot_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass8_reg      <= 1'b0;
      first_pass_reg <= 1'b1;
      frame_bits     <= 0;
    end else if (pass_start) begin
      pass8_reg      <= start_psk8;
      first_pass_reg <= eq_first_pass;
      frame_bits     <= 32 * int'(hdr_nb) * int'(hdr_zdiv);
    end
  end

  assign frame_words   = frame_bits / Codes;
  assign frame_symbols = (frame_bits + 2) / 3;
  assign slot_words    = (frame_symbols + `SRG_SYMS_PER_WORD - 1) / `SRG_SYMS_PER_WORD;

  wire active = pass8_reg && eq_busy;

  a_slot_words :
  assert property (@(posedge clk) disable iff (!rst_n) active && eq_sym_rd_en |-> int'(eq_sym_rd_addr) < slot_words)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: slot read of word %0d, the frame has %0d",
                               $sampled(eq_sym_rd_addr), $sampled(slot_words)))

  a_read_words :
  assert property (@(posedge clk) disable iff (!rst_n) active && xe_rd_en |-> int'(xe_rd_addr) < frame_words)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: exchange read of word %0d, the frame has %0d",
                               $sampled(xe_rd_addr), $sampled(frame_words)))

  a_write_no_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      active && xe_wr_en |-> Codes * (int'(xe_wr_addr) + 1) <= frame_bits)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: exchange write of word %0d reaches position %0d, N = %0d",
                               $sampled(xe_wr_addr), Codes * (int'($sampled(xe_wr_addr)) + 1) - 1,
                               $sampled(frame_bits)))

  // Track the words the pass wrote and follow each read to its data
  logic             written_reg     [  Words];
  logic             read_valid_reg  [ReadLat];
  logic             read_stale_reg  [ReadLat];
  logic [AddrW-1:0] read_addr_reg   [ReadLat];

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      for (int w = 0; w < Words; w++) written_reg[w] <= 1'b0;
      for (int i = 0; i < ReadLat; i++) read_valid_reg[i] <= 1'b0;
    end else begin
      if (xe_wr_en) written_reg[xe_wr_addr] <= 1'b1;
      read_valid_reg[0] <= xe_rd_en;
      for (int i = 1; i < ReadLat; i++) read_valid_reg[i] <= read_valid_reg[i-1];
    end
    read_addr_reg[0]  <= xe_rd_addr;
    read_stale_reg[0] <= written_reg[xe_rd_addr];
    for (int i = 1; i < ReadLat; i++) begin
      read_addr_reg[i]  <= read_addr_reg[i-1];
      read_stale_reg[i] <= read_stale_reg[i-1];
    end
  end

  wire             arrive = read_valid_reg[ReadLat-1] && !read_stale_reg[ReadLat-1];
  wire [AddrW-1:0] arrive_addr = read_addr_reg[ReadLat-1];

  // Keep the first pass-start read of each word
  logic [DataW-1:0] shadow_reg      [Words];
  logic             shadow_valid_reg[Words];

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      for (int w = 0; w < Words; w++) shadow_valid_reg[w] <= 1'b0;
    end else if (arrive && !shadow_valid_reg[arrive_addr]) begin
      shadow_valid_reg[arrive_addr] <= 1'b1;
    end
    if (arrive && !shadow_valid_reg[arrive_addr]) begin
      shadow_reg[arrive_addr] <= xe_rd_data;
    end
  end

  // Look up the pass-start code of a position, with a known bit on top
  function automatic logic [CodeW:0] start_code(input int position);
    int word;
    int index;
    if (position < 0) return {1'b1, {CodeW{1'b0}}};
    if (position >= frame_bits) return {1'b1, PadCode};
    if (first_pass_reg) return {1'b1, {CodeW{1'b0}}};
    word  = position / Codes;
    index = position % Codes;
    if (shadow_valid_reg[word]) return {1'b1, shadow_reg[word][index*CodeW+:CodeW]};
    if (arrive && int'(arrive_addr) == word) return {1'b1, xe_rd_data[index*CodeW+:CodeW]};
    return {1'b0, {CodeW{1'b0}}};
  endfunction

  // Check the codes of every stream's step
  for (genvar k = 0; k < Streams; k++) begin : g_stream
    wire [     TagW-1:0] tag = m_tag[k*TagW+:TagW];
    wire                 valid = active && tag[`SRG_EQ_TAG_VALID];
    wire                 half = tag[`SRG_EQ_TAG_HALF];
    wire [     ExtW-1:0] used_prior = {tag[`SRG_EQ_TAG_PRIOR2_LSB+:CodeW], tag[`SRG_EQ_TAG_PRIOR_LSB+:PriorW]};
    wire [   PriorW-1:0] used_pair = m_prior[k*PriorW+:PriorW];
    wire [Context8W-1:0] used_context = m_context8[k*Context8W+:Context8W];

    int                  n;
    int                  missing;
    logic [     ExtW-1:0] expected_prior;
    logic [Context8W-1:0] expected_context;
    logic                 prior_known;
    logic                 context_known;

    // Gather the codes of symbol n and of its context, symbols n-L to n-L-4
    always_comb begin
      logic [CodeW:0] code;
      n = 16 * int'(tag[`SRG_EQ_TAG_WORD_LSB+:WordW]) + int'(tag[`SRG_EQ_TAG_OFFSET]);
      missing = -1;
      prior_known = 1'b1;
      context_known = 1'b1;
      for (int i = 0; i < 3; i++) begin
        code = start_code(3 * n + i);
        expected_prior[i*CodeW+:CodeW] = code[CodeW-1:0];
        if (!code[CodeW]) begin
          prior_known = 1'b0;
          if (missing < 0) missing = 3 * n + i;
        end
      end
      for (int j = 0; j < ContextSymbols; j++) begin
        for (int i = 0; i < 3; i++) begin
          int symbol;
          symbol = n - IsiMem - j;
          code = symbol < 0 ? {1'b1, {CodeW{1'b0}}} : start_code(3 * symbol + i);
          expected_context[(3*j+i)*CodeW+:CodeW] = code[CodeW-1:0];
          if (!code[CodeW]) begin
            context_known = 1'b0;
            if (missing < 0) missing = 3 * symbol + i;
          end
        end
      end
    end

    a_prior_known :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> prior_known && (half || context_known))
    else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: stream %0d, n = %0d uses position %0d before the pass read it",
                                 k, $sampled(n), $sampled(missing)))

    a_prior_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && prior_known |-> used_prior == expected_prior && used_pair == expected_prior[0+:PriorW])
    else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: stream %0d, n = %0d: codes %h and pair %h, pass start %h",
                                 k, $sampled(n), $sampled(used_prior), $sampled(used_pair),
                                 $sampled(expected_prior)))

    a_context_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid && !half && context_known |-> used_context == expected_context)
    else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: stream %0d, n = %0d: context %h, pass start %h",
                                 k, $sampled(n), $sampled(used_context), $sampled(expected_context)))
  end

  // Keep the extrinsic codes returned in the pass, by position
  logic [CodeW-1:0] returned_reg      [Positions];
  logic             returned_valid_reg[Positions];

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      for (int p = 0; p < Positions; p++) returned_valid_reg[p] <= 1'b0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (llr_valid[e]) begin
          int symbol;
          symbol = 16 * int'(llr_word[e*WordW+:WordW]) + int'(llr_offset[e*4+:4]);
          for (int i = 0; i < 3; i++) begin
            if (3 * symbol + i < Positions) returned_valid_reg[3*symbol+i] <= 1'b1;
          end
        end
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (llr_valid[e]) begin
        int symbol;
        symbol = 16 * int'(llr_word[e*WordW+:WordW]) + int'(llr_offset[e*4+:4]);
        for (int i = 0; i < 3; i++) begin
          if (3 * symbol + i < Positions) returned_reg[3*symbol+i] <= llr_ext[e*ExtW+i*CodeW+:CodeW];
        end
      end
    end
  end

  // Compare a written word with the codes returned for its positions
  int   unreturned;
  logic write_same;

  always_comb begin
    unreturned = -1;
    write_same = 1'b1;
    for (int r = Codes - 1; r >= 0; r--) begin
      int position;
      position = Codes * int'(xe_wr_addr) + r;
      if (position >= Positions || !returned_valid_reg[position]) begin
        unreturned = position;
      end else if (returned_reg[position] !== xe_wr_data[r*CodeW+:CodeW]) begin
        write_same = 1'b0;
      end
    end
  end

  a_write_returned :
  assert property (@(posedge clk) disable iff (!rst_n) active && xe_wr_en |-> unreturned < 0)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: exchange word %0d written before position %0d came back",
                               $sampled(xe_wr_addr), $sampled(unreturned)))

  a_write_codes :
  assert property (@(posedge clk) disable iff (!rst_n) active && xe_wr_en && unreturned < 0 |-> write_same)
  else `SRG_CHK_FAIL($sformatf("srg_psk8_frame_chk: exchange word %0d unlike the codes returned for it",
                               $sampled(xe_wr_addr)))

endmodule
