// 8PSK schedule checkers

`include "srg_defs.vh"
`include "srg_eq_tags.vh"
`include "srg_chk.svh"

module srg_bcjr_psk8_chk (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     busy,
    input wire                                     eq_abort,
    input wire [  `SRG_EQ_NB_W+`SRG_EQ_ZDIV_W-1:0] words,
    input wire [  `SRG_EQ_NB_W+`SRG_EQ_ZDIV_W-1:0] last_group,
    input wire                                     eq_sym_rd_en,
    input wire [            `SRG_SLOT_ADDR_W-1:0]  eq_sym_rd_addr,
    input wire                                     xe_rd_en,
    input wire [              `SRG_XC_ADDR_W-1:0]  xe_rd_addr,
    input wire [ `SRG_EQ_STREAMS*`SRG_EQ_TAG_W-1:0] m_tag,
    input wire [                              1:0] llr_valid,
    input wire [        2*`SRG_EQ_TAG_WORD_W-1:0]  llr_word,
    input wire [                          2*4-1:0] llr_offset
);

  localparam int Streams = `SRG_EQ_STREAMS;
  localparam int TagW = `SRG_EQ_TAG_W;
  localparam int WordW = `SRG_EQ_TAG_WORD_W;

  // Reads and writes stay inside the frame
  a_slot_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) busy && eq_sym_rd_en |-> 32'(eq_sym_rd_addr) <= 32'(last_group))
  else `SRG_CHK_FAIL($sformatf("srg_bcjr_psk8_chk: slot read of word %0d beyond the frame", eq_sym_rd_addr))

  a_read_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) busy && xe_rd_en |-> 32'(xe_rd_addr) < 32'(words))
  else `SRG_CHK_FAIL($sformatf("srg_bcjr_psk8_chk: exchange read of word %0d beyond the frame", xe_rd_addr))

  genvar k;
  generate
    for (k = 0; k < Streams; k++) begin : g_stream
      // Two cycles a step, the half bit 0 then 1
      //
      // An abort or reset in cycle 0 clears the group information at the
      // next edge, so that step has no cycle 1. The drop is taken from the
      // antecedent cycle, because disable iff reads its condition after the
      // edge and so misses an abort pulse that ends with cycle 0.
      a_second_cycle :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && !eq_abort && m_tag[k*TagW+`SRG_EQ_TAG_VALID] && !m_tag[k*TagW+`SRG_EQ_TAG_HALF]
          |=> m_tag[k*TagW+`SRG_EQ_TAG_VALID] && m_tag[k*TagW+`SRG_EQ_TAG_HALF])
      else `SRG_CHK_FAIL($sformatf("srg_bcjr_psk8_chk: stream %0d step without its second cycle", k))

      a_first_cycle :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_tag[k*TagW+`SRG_EQ_TAG_VALID] && m_tag[k*TagW+`SRG_EQ_TAG_HALF]
          |-> $past(m_tag[k*TagW+`SRG_EQ_TAG_VALID] && !m_tag[k*TagW+`SRG_EQ_TAG_HALF]))
      else `SRG_CHK_FAIL($sformatf("srg_bcjr_psk8_chk: stream %0d second cycle without a first", k))
    end

    for (k = 0; k < 2; k++) begin : g_engine
      wire [WordW+3:0] symbol = {llr_word[k*WordW+:WordW], llr_offset[k*4+:4]};
      logic [WordW+3:0] last_symbol_reg;
      logic last_valid_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || !busy) begin
          last_valid_reg <= 1'b0;
        end else if (llr_valid[k]) begin
          last_valid_reg  <= 1'b1;
          last_symbol_reg <= symbol;
        end
      end

      // Codes come back one symbol down at a time within a window
      a_descending :
      assert property (@(posedge clk) disable iff (!rst_n)
          llr_valid[k] && last_valid_reg && (last_symbol_reg[6:0] != 7'd0) |-> symbol == last_symbol_reg - 1'b1)
      else `SRG_CHK_FAIL($sformatf("srg_bcjr_psk8_chk: engine %0d codes of symbol %0d after %0d", k, symbol, last_symbol_reg))
    end
  endgenerate

endmodule

bind srg_bcjr_psk8 srg_bcjr_psk8_chk u_psk8_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (busy),
    .eq_abort      (eq_abort),
    .words         (words),
    .last_group    (last_group_reg),
    .eq_sym_rd_en  (sym_request[0]),
    .eq_sym_rd_addr(sym_request[1+:`SRG_SLOT_ADDR_W]),
    .xe_rd_en      (xe_request[0]),
    .xe_rd_addr    (xe_request[1+:`SRG_XC_ADDR_W]),
    .m_tag         (m_tag),
    .llr_valid     (llr_valid),
    .llr_word      (llr_word),
    .llr_offset    (llr_offset)
);
