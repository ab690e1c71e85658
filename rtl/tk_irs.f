// =============================================================================
// tk_irs.f : decoder source list, default build
// =============================================================================
+incdir+rtl

// Packages
rtl/tk_pkg.sv
rtl/tk_gf_pkg.sv
rtl/tk_enc_pkg.sv

// Macros and wrappers
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram_256x128.sv
rtl/tk_ram_1p.sv
rtl/tk_fifo.sv
rtl/tk_reset_sync.sv

// Units
rtl/tk_gen_expand.sv
rtl/tk_profile_check.sv
rtl/tk_regs.sv
rtl/tk_stats.sv
rtl/tk_hdr_bm.sv
rtl/tk_hdr_correct.sv
rtl/tk_hdr_profile.sv
rtl/tk_hdr_decoder.sv
rtl/tk_ingress_delay.sv
rtl/tk_ingress.sv
rtl/tk_frame_store.sv
rtl/tk_erasure_capture.sv
rtl/tk_erasure.sv
rtl/tk_syndrome.sv
rtl/tk_trial_select.sv
rtl/tk_ctx_store.sv
rtl/tk_trial_job.sv
rtl/tk_frame_tracker.sv
rtl/tk_synth_engine.sv
rtl/tk_root_search.sv
rtl/tk_errata_locator.sv
rtl/tk_errata_values.sv
rtl/tk_error_eval.sv
rtl/tk_egress_erasure.sv
rtl/tk_egress_pack.sv
rtl/tk_egress.sv
rtl/tk_gen_table.sv
rtl/tk_enc_intake.sv
rtl/tk_enc_lookahead.sv
rtl/tk_enc_plan.sv
rtl/tk_enc_lfsr.sv
rtl/tk_encoder.sv

// Top
rtl/tk_irs_top.sv
