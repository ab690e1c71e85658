// =============================================================================
// tb_probe.vlt : internal signals and layout read by the testbench
// =============================================================================
`verilator_config

// Tracker to root search handshake
public_flat_rd -module "tk_irs_top" -var "locate_valid"
public_flat_rd -module "tk_irs_top" -var "locate_ready"
public_flat_rd -module "tk_irs_top" -var "locate"

// Positions of the locate_job_t fields
public -module "tb_layout_pkg" -var "Locate*"

// The harness reads the positions from C++, so no SystemVerilog uses them
lint_off -rule UNUSEDPARAM -file "*/dv/tb/tb_layout_pkg.sv"
