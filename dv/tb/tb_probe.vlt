// =============================================================================
// tb_probe.vlt : internal signals read by the testbench
// =============================================================================
`verilator_config

// Tracker to root search handshake
public_flat_rd -module "tk_irs_top" -var "locate_valid"
public_flat_rd -module "tk_irs_top" -var "locate_ready"
public_flat_rd -module "tk_irs_top" -var "locate"
