// =============================================================================
// tk_hdr_decoder.f : header decoder source list
// =============================================================================
+incdir+rtl

// Packages
rtl/tk_pkg.sv
rtl/tk_gf_pkg.sv

// Units
rtl/tk_profile_check.sv
rtl/tk_hdr_bm.sv
rtl/tk_hdr_correct.sv
rtl/tk_hdr_profile.sv
rtl/tk_hdr_decoder.sv
