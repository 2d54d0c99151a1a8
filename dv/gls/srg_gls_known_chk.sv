// Known control outputs after reset

module srg_gls_known_chk (
    input wire clk,
    input wire rst_n,
    input wire s_axis_sym_tready,
    input wire s_axis_desc_tready,
    input wire m_axis_bits_tvalid,
    input wire m_axis_bits_tlast,
    input wire m_axis_stat_tvalid,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire irq
);

  localparam int OUTPUTS = 8;

  longint cycles_checked = 0;
  longint failures = 0;
  longint unknown_cycles[OUTPUTS];
  logic [OUTPUTS-1:0] outputs;
  string names[OUTPUTS] = '{
      "s_axis_sym_tready",
      "s_axis_desc_tready",
      "m_axis_bits_tvalid",
      "m_axis_bits_tlast",
      "m_axis_stat_tvalid",
      "s_apb_pready",
      "s_apb_pslverr",
      "irq"
  };

  assign outputs = {
    s_axis_sym_tready,
    s_axis_desc_tready,
    m_axis_bits_tvalid,
    m_axis_bits_tlast,
    m_axis_stat_tvalid,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  // Check every control output in every cycle out of reset
  //
  // The first cycle with rst_n high counts, so an output that the reset
  // leaves unknown is caught at once.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycles_checked++;
      for (int index = 0; index < OUTPUTS; index++) begin
        if ($isunknown(outputs[OUTPUTS-1-index])) begin
          failures++;
          unknown_cycles[index]++;
          if (failures <= 20) $error("gls: %s unknown at %0t", names[index], $time);
        end
      end
    end
  end

  // Report the counts, and fail a run that never left reset
  final begin
    $display("gls: control outputs checked in %0d cycles after reset, %0d unknown", cycles_checked,
             failures);
    for (int index = 0; index < OUTPUTS; index++) begin
      if (unknown_cycles[index] != 0)
        $display("gls: %s unknown in %0d cycles", names[index], unknown_cycles[index]);
    end
    if (cycles_checked == 0) $error("gls: reset never ended, nothing was checked");
  end

endmodule
