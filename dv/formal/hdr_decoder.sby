# =============================================================================
# hdr_decoder.sby : start_ready of the header decoder
# =============================================================================
# start_ready rests on the gap counter alone, so the locator units, the
# correction and the profile stage are read as black boxes and cut to free
# values. Beats are free inputs, without the decoder's own assumptions of
# its beats.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DTK_NO_SVA --unroll-limit=200000 -I. --blackboxed-module tk_hdr_bm --blackboxed-module tk_hdr_correct --blackboxed-module tk_hdr_profile tk_pkg.sv tk_gf_pkg.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_hdr_decoder_fv.sv --top tk_hdr_decoder
hierarchy -top tk_hdr_decoder
cutpoint -blackbox
flatten
delete -output w:result_valid_o w:result_cause_o w:result_prof_o w:result_fixed_o
opt_clean
prep -top tk_hdr_decoder

[files]
../../rtl/tk_pkg.sv
../../rtl/tk_gf_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_profile_check.sv
../../rtl/tk_hdr_bm.sv
../../rtl/tk_hdr_correct.sv
../../rtl/tk_hdr_profile.sv
../../rtl/tk_hdr_decoder.sv
tk_fv.svh
tk_hdr_decoder_fv.sv
