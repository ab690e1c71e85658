# =============================================================================
# engine.sby : completion bound of the synthesis engine
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 40
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DTK_NO_SVA -I. tk_pkg.sv tk_gf_pkg.sv tk_synth_engine.sv tk_synth_engine_fv.sv --top tk_synth_engine
prep -top tk_synth_engine
flatten
cutpoint w:disc_q
opt_clean

[files]
../../rtl/tk_pkg.sv
../../rtl/tk_gf_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_synth_engine.sv
tk_fv.svh
tk_synth_engine_fv.sv
