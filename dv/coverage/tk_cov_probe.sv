// =============================================================================
// tk_cov_probe.sv : coverage file writer bound into the top module
// =============================================================================
module tk_cov_probe;

  import "DPI-C" context function void tk_cov_open();
  import "DPI-C" context function void tk_cov_close();

  initial tk_cov_open();

  final tk_cov_close();

endmodule
