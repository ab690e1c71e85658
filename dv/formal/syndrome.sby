# =============================================================================
# syndrome.sby : context writes and descriptor order of the syndrome unit
# =============================================================================
# Processes are lowered without proc_prune, which alone takes minutes on the
# syndrome datapath. In the erasure build the next row counts of the capture
# and the job length of the erasure unit are free values, so a frame may
# flag any row and a job may take any number of factor groups.
[tasks]
prove era1
cover era1
prove_era0 era0
live_era0 era0

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
era0: mode prove

[engines]
prove: smtbmc yices
cover: smtbmc yices
era0: abc pdr

[script]
prove: read_slang -DFORMAL -DTK_NO_SVA --no-proc --unroll-limit=200000 -I. tk_pkg.sv tk_gf_pkg.sv tk_erasure_capture.sv tk_erasure.sv tk_syndrome.sv tk_syndrome_fv.sv --top tk_syndrome
cover: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_COVER_RUN --no-proc --unroll-limit=200000 -I. tk_pkg.sv tk_gf_pkg.sv tk_erasure_capture.sv tk_erasure.sv tk_syndrome.sv tk_syndrome_fv.sv --top tk_syndrome
prove_era0: read_slang -DFORMAL -DTK_NO_SVA --no-proc --unroll-limit=200000 -G ERASURE_EN=0 -I. tk_pkg.sv tk_gf_pkg.sv tk_syndrome.sv tk_syndrome_fv.sv --top tk_syndrome
live_era0: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_LIVE --no-proc --unroll-limit=200000 -G ERASURE_EN=0 -I. tk_pkg.sv tk_gf_pkg.sv tk_syndrome.sv tk_syndrome_fv.sv --top tk_syndrome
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
era1: cutpoint w:g_capture.u_capture.count_d w:g_erasure.u_erasure.issue_count
delete -output w:ctx_wr_word_o w:ctx_wr_row_o w:ctx_wr_kind_o w:desc_o
opt_clean
prep -top tk_syndrome
memory_map
opt_clean
splitcells
opt_clean

[files]
tk_pkg.sv ../../build/formal/pkg_syndrome/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_gf_pkg.sv
../../rtl/tk_erasure_capture.sv
../../rtl/tk_erasure.sv
../../rtl/tk_syndrome.sv
tk_fv.svh
tk_syndrome_fv.sv
