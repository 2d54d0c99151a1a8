// Coverage runtime build

// Holds a delay, a DPI import and a cover point, so that Verilator lists
// every part of its runtime library that the coverage builds link.
module srg_cov_runtime;
  import "DPI-C" function int srg_cov_runtime_probe(input int value);

  logic clk = 1'b0;

  always #1 clk = ~clk;

  cover property (@(posedge clk) clk);

  initial begin
    #4;
    $finish;
  end
endmodule
