# =============================================================================
# root_search.sby : job order through the root search
# =============================================================================
# Processes are lowered without proc_prune, which alone takes a minute on the
# Chien search.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 32

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DTK_NO_SVA --no-proc --unroll-limit=200000 -I. tk_pkg.sv tk_gf_pkg.sv tk_root_search.sv tk_root_search_fv.sv --top tk_root_search
hierarchy -top tk_root_search
proc_clean
proc_rmdead
proc_init
proc_arst
proc_rom
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean
flatten
# The column flags are free, so the Chien registers leave the cone. The order
# and the offer bound hold for any flags.
cutpoint w:zero_q
delete -output w:outcome_o
opt_clean
prep -top tk_root_search

[files]
tk_pkg.sv ../../build/formal/pkg_two/tk_pkg.sv
../../rtl/tk_gf_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_root_search.sv
tk_fv.svh
tk_root_search_fv.sv
