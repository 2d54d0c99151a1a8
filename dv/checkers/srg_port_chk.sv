// Srirangam-FTN port protocol checker

`include "srg_defs.vh"
`include "srg_chk.svh"

module srg_port_chk (
    input wire                       clk,
    input wire                       rst_n,

    input wire                       s_axis_sym_tvalid,
    input wire                       s_axis_sym_tready,
    input wire [15:0]                s_axis_sym_tdata,
    input wire                       s_axis_sym_tlast,

    input wire                       s_axis_desc_tvalid,
    input wire                       s_axis_desc_tready,
    input wire [`SRG_DESC_W-1:0]     s_axis_desc_tdata,

    input wire                       m_axis_bits_tvalid,
    input wire                       m_axis_bits_tready,
    input wire [31:0]                m_axis_bits_tdata,
    input wire                       m_axis_bits_tlast,

    input wire                       m_axis_stat_tvalid,
    input wire                       m_axis_stat_tready,
    input wire [`SRG_STAT_W-1:0]     m_axis_stat_tdata,

    input wire                       s_apb_psel,
    input wire                       s_apb_penable,
    input wire                       s_apb_pwrite,
    input wire [`SRG_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [31:0]                s_apb_pwdata,
    input wire [31:0]                s_apb_prdata,
    input wire                       s_apb_pready,
    input wire                       s_apb_pslverr,

    input wire                       irq
);

  wire apb_done;
  wire quiet;
  reg reset_seen = 1'b0;

  // Start checking at the first reset edge, before which the flops are unknown
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
  assign quiet = !s_axis_sym_tready && !s_axis_desc_tready && !m_axis_bits_tvalid && !m_axis_stat_tvalid
      && !s_apb_pready && !irq;

  // Check that outputs hold until taken
  bits_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_bits_tvalid && !m_axis_bits_tready |=> m_axis_bits_tvalid)
  else `SRG_CHK_FAIL("m_axis_bits tvalid dropped before tready")

  bits_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_bits_tvalid && !m_axis_bits_tready |=> $stable(m_axis_bits_tdata) && $stable(m_axis_bits_tlast))
  else `SRG_CHK_FAIL("m_axis_bits tdata or tlast changed before tready")

  stat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_stat_tvalid && !m_axis_stat_tready |=> m_axis_stat_tvalid)
  else `SRG_CHK_FAIL("m_axis_stat tvalid dropped before tready")

  stat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_stat_tvalid && !m_axis_stat_tready |=> $stable(m_axis_stat_tdata))
  else `SRG_CHK_FAIL("m_axis_stat tdata changed before tready")

  // Check quiet ports in reset and in the cycle after it
  reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> quiet)
  else `SRG_CHK_FAIL($sformatf("ready, tvalid or irq high while rst_n is low: sym_tready %0d desc_tready %0d bits_tvalid %0d stat_tvalid %0d pready %0d irq %0d",
                               $sampled(s_axis_sym_tready), $sampled(s_axis_desc_tready), $sampled(m_axis_bits_tvalid),
                               $sampled(m_axis_stat_tvalid), $sampled(s_apb_pready), $sampled(irq)))

  reset_exit_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |=> quiet)
  else `SRG_CHK_FAIL($sformatf("ready, tvalid or irq high in the first cycle after reset: sym_tready %0d desc_tready %0d bits_tvalid %0d stat_tvalid %0d pready %0d irq %0d",
                               $sampled(s_axis_sym_tready), $sampled(s_axis_desc_tready), $sampled(m_axis_bits_tvalid),
                               $sampled(m_axis_stat_tvalid), $sampled(s_apb_pready), $sampled(irq)))

  // Check that outputs are known
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({s_axis_sym_tready, s_axis_desc_tready, m_axis_bits_tvalid, m_axis_stat_tvalid, s_apb_pready, irq}))
  else `SRG_CHK_FAIL("handshake output unknown")

  bits_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_bits_tvalid |-> !$isunknown({m_axis_bits_tdata, m_axis_bits_tlast}))
  else `SRG_CHK_FAIL("m_axis_bits word unknown while tvalid")

  stat_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_stat_tvalid |-> !$isunknown(m_axis_stat_tdata))
  else `SRG_CHK_FAIL("m_axis_stat word unknown while tvalid")

  // Check the APB response at PREADY
  apb_response_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done |-> !$isunknown(s_apb_pslverr) && (s_apb_pwrite || !$isunknown(s_apb_prdata)))
  else `SRG_CHK_FAIL("APB read data or PSLVERR unknown at PREADY")

  // Check the testbench side of the inputs
  sym_src_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_sym_tvalid && !s_axis_sym_tready |=> s_axis_sym_tvalid && $stable(s_axis_sym_tdata)
      && $stable(s_axis_sym_tlast))
  else `SRG_CHK_FAIL("s_axis_sym changed before tready")

  desc_src_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_desc_tvalid && !s_axis_desc_tready |=> s_axis_desc_tvalid && $stable(s_axis_desc_tdata))
  else `SRG_CHK_FAIL("s_axis_desc changed before tready")

  apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !apb_done |=> s_apb_psel && $stable(s_apb_paddr) && $stable(s_apb_pwrite)
      && $stable(s_apb_pwdata))
  else `SRG_CHK_FAIL("APB request changed before PREADY")

endmodule
