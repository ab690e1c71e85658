# =============================================================================
# syndrome.sby : context writes of the syndrome unit
# =============================================================================
# Not part of make formal, because the PDR task does not close inside the
# run's time. Processes are lowered without proc_prune, which alone takes
# minutes on the syndrome datapath.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DTK_NO_SVA --no-proc --unroll-limit=200000 -I. tk_pkg.sv tk_gf_pkg.sv tk_erasure_capture.sv tk_erasure.sv tk_syndrome.sv tk_syndrome_fv.sv --top tk_syndrome
hierarchy -top tk_syndrome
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
delete -output w:ctx_wr_word_o w:ctx_wr_row_o w:ctx_wr_kind_o w:desc_o
opt_clean
prep -top tk_syndrome
memory_map
opt_clean
splitcells
opt_clean

[files]
tk_pkg.sv ../../build/formal/pkg_two/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_gf_pkg.sv
../../rtl/tk_erasure_capture.sv
../../rtl/tk_erasure.sv
../../rtl/tk_syndrome.sv
tk_fv.svh
tk_syndrome_fv.sv
