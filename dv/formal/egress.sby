# =============================================================================
# egress.sby : frame order and count at the egress
# =============================================================================
# The order task cuts the packer at its beat ready, and the data task cuts
# the fill count of the read-ahead buffer, so beats may leave it at any
# time. The data task runs on bitwuzla, because its induction step did not
# return on yices within five minutes, and so does the header task, whose
# induction step took about a minute there and was still open on yices after
# two and a half minutes. The header tasks prove the packer alone, with the
# egress's side of its inputs as assumptions, and the header task cuts the
# fixes, erasure values and ranks of the window stage, so data beats may
# take any fix. The prep steps are listed without the check pass, which took
# most of the front end's time. The solver model's own prep still runs it.
# The cover tasks write witness files and test benches but no VCD, whose
# writing took half of a cover run.
[tasks]
prove
data
cover
header
header_cover

[options]
prove: mode prove
prove: depth 4
data: mode prove
data: depth 2
cover: mode cover
cover: depth 24
cover: vcd off
header: mode prove
header: depth 2
header_cover: mode cover
header_cover: depth 24
header_cover: vcd off

[engines]
prove: smtbmc yices
data: smtbmc bitwuzla
cover: smtbmc yices
header: smtbmc bitwuzla
header_cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DTK_FV_ORDER -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress.sv tk_egress_fv.sv --top tk_egress
data: read_slang -DFORMAL -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress.sv tk_egress_fv.sv --top tk_egress
cover: read_slang -DFORMAL -DTK_FV_COVER_RUN -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress.sv tk_egress_fv.sv --top tk_egress
header: read_slang -DFORMAL -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress_pack_fv.sv --top tk_egress_pack
header_cover: read_slang -DFORMAL -DTK_FV_COVER_RUN -DTK_NO_SVA -I. tk_pkg.sv tk_egress_erasure.sv tk_egress_pack.sv tk_egress_pack_fv.sv --top tk_egress_pack
prove: hierarchy -check -top tk_egress
data: hierarchy -check -top tk_egress
cover: hierarchy -check -top tk_egress
header: hierarchy -check -top tk_egress_pack
header_cover: hierarchy -check -top tk_egress_pack
proc
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast
flatten
prove: cutpoint w:pack_ready
data: cutpoint w:buffer_count_q
header: cutpoint w:win_fix_q w:u_erasure.win_values_q w:u_erasure.*win_rank_q
prove: delete -output w:dec_out_* w:sts_tdata_o w:event_valid_o w:event_o
data: delete -output w:dec_out_* w:sts_tdata_o w:event_valid_o w:event_o
cover: delete -output w:dec_out_* w:sts_tdata_o w:event_valid_o w:event_o
header: delete -output w:dec_out_*
header_cover: delete -output w:dec_out_*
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
tk_egress_pack_fv.sv
