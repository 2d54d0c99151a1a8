// Gate-level shell of srg_top

`include "srg_defs.vh"

module srg_top (
    input  wire                        clk,
    input  wire                        rst_n,

    input  wire                        s_axis_sym_tvalid,
    output wire                        s_axis_sym_tready,
    input  wire [15:0]                 s_axis_sym_tdata,
    input  wire                        s_axis_sym_tlast,

    input  wire                        s_axis_desc_tvalid,
    output wire                        s_axis_desc_tready,
    input  wire [`SRG_DESC_W-1:0]      s_axis_desc_tdata,

    output wire                        m_axis_bits_tvalid,
    input  wire                        m_axis_bits_tready,
    output wire [31:0]                 m_axis_bits_tdata,
    output wire                        m_axis_bits_tlast,

    output wire                        m_axis_stat_tvalid,
    input  wire                        m_axis_stat_tready,
    output wire [`SRG_STAT_W-1:0]      m_axis_stat_tdata,

    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [`SRG_APB_ADDR_W-1:0]  s_apb_paddr,
    input  wire [31:0]                 s_apb_pwdata,
    output wire [31:0]                 s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,

    output wire                        irq
);

  // Netlist, renamed from srg_top when it is staged
  srg_top_gates u_gates (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_sym_tvalid (s_axis_sym_tvalid),
      .s_axis_sym_tready (s_axis_sym_tready),
      .s_axis_sym_tdata  (s_axis_sym_tdata),
      .s_axis_sym_tlast  (s_axis_sym_tlast),
      .s_axis_desc_tvalid(s_axis_desc_tvalid),
      .s_axis_desc_tready(s_axis_desc_tready),
      .s_axis_desc_tdata (s_axis_desc_tdata),
      .m_axis_bits_tvalid(m_axis_bits_tvalid),
      .m_axis_bits_tready(m_axis_bits_tready),
      .m_axis_bits_tdata (m_axis_bits_tdata),
      .m_axis_bits_tlast (m_axis_bits_tlast),
      .m_axis_stat_tvalid(m_axis_stat_tvalid),
      .m_axis_stat_tready(m_axis_stat_tready),
      .m_axis_stat_tdata (m_axis_stat_tdata),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq)
  );

  // Pass hand-offs that the testbench times
  //
  // A netlist that keeps srg_loop as a module has them at its ports. In a
  // flat netlist they have no name, so they are held low and the pass
  // timers of the testbench count nothing. xcode_abort waits for equalizer
  // passes before it aborts, so on a flat netlist it would stop at its
  // watchdog.
`ifdef SRG_GLS_UNITS
  wire eq_start = u_gates.u_loop.eq_start;
  wire eq_done = u_gates.u_loop.eq_done;
  wire dec_start = u_gates.u_loop.dec_start;
  wire dec_done = u_gates.u_loop.dec_done;
  wire dec_stop = u_gates.u_loop.dec_stop;
`else
  wire eq_start = 1'b0;
  wire eq_done = 1'b0;
  wire dec_start = 1'b0;
  wire dec_done = 1'b0;
  wire dec_stop = 1'b0;
`endif

endmodule
