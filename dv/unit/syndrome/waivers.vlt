`verilator_config
// The shared package holds parameters for every unit
lint_off -rule UNUSEDPARAM -file "*/tk_pkg.sv"
// disable iff in the assertion macros samples the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/tk_syndrome.sv"
lint_off -rule SYNCASYNCNET -file "*/tk_ctx_store.sv"
