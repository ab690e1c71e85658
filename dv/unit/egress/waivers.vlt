`verilator_config
// The shared package holds parameters for every unit
lint_off -rule UNUSEDPARAM -file "*/tk_pkg.sv"
// disable iff in the assertion macros samples the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/tk_egress*.sv"
// Testbench state is kept in plain integers and bit arrays
lint_off -rule WIDTHTRUNC -file "*/tb_egress.sv"
lint_off -rule WIDTHEXPAND -file "*/tb_egress.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tb_egress.sv"
lint_off -rule BLKSEQ -file "*/tb_egress.sv"
lint_off -rule INITIALDLY -file "*/tb_egress.sv"
