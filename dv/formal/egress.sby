# =============================================================================
# egress.sby : frame order and count at the egress
# =============================================================================
# The order task cuts the packer at its beat ready, and the data task cuts
# the fill count of the read-ahead buffer, so beats may leave it at any time.
# The data task runs on bitwuzla, because its induction step did not return
# on yices within five minutes.
[tasks]
prove
data
cover

[options]
prove: mode prove
prove: depth 4
data: mode prove
data: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
data: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DTK_FV_ORDER -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress.sv tk_egress_fv.sv --top tk_egress
data: read_slang -DFORMAL -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress.sv tk_egress_fv.sv --top tk_egress
cover: read_slang -DFORMAL -DTK_FV_COVER_RUN -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress.sv tk_egress_fv.sv --top tk_egress
prep -top tk_egress
flatten
prove: cutpoint w:pack_ready
data: cutpoint w:buffer_count_q
delete -output w:dec_out_* w:sts_tdata_o w:event_valid_o w:event_o
memory_map
opt_clean
splitcells
opt_clean

[files]
tk_pkg.sv ../../build/formal/pkg_egress/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_egress.sv
../../rtl/tk_egress_erasure.sv
../../rtl/tk_egress_pack.sv
tk_fv.svh
tk_egress_fv.sv
