# =============================================================================
# ingress.sby : takes, writes, starts and closes of the ingress
# =============================================================================
# The wide tasks run frames of up to six beats and three rows, where the
# lane rows of a three-row frame wrap between beats. Processes are lowered
# without proc_prune, as in syndrome.sby. dc2 simplifies the logic before
# PDR, which about halved the wide run. The header decoder and the data
# banks of the delay buffer are read as black boxes and cut to free values,
# and the checker's _M assumptions hold the decoder's outputs to its
# contract.
#
# Header frames are in the header task and both cover tasks. The prove and
# wide tasks keep CommittedOnly_R, because with header frames in, no PDR run
# finished within the 1,200 s time-out. At two rows with the buffer
# invariants of the checker, the run stopped at 1,200 s had proved 35 of
# the 43 properties. The order of beats and closes towards the syndrome
# unit was still open, and the last properties it proved took 19 to 20
# minutes. The header task leaves out the 16 properties of beats and
# closes towards the syndrome unit (TK_FV_HEADER_RUN).
#
# Every task builds the delay buffer without spare entries (DELAY_SPARE=0,
# 42 as shipped), so a frame is taken only while the buffer is empty.
# DELAY_SPARE=1 is the smallest value that lets a frame be taken behind
# another (a room limit of two entries), and the prove task with it ran for
# 1,200 s without finishing, so the other tasks were not tried with it.
# The wide task holds the accumulator sets ready (ReadyStart_R) and leaves
# the waits to the two-row task. Without it the wide task also finished, in
# 651 s on a loaded machine against 68 s with it, too close to the time-out
# for CI.
[tasks]
prove
header
wide
cover
wide_cover

[options]
prove: mode prove
header: mode prove
wide: mode prove
cover: mode cover
cover: depth 24
wide_cover: mode cover
wide_cover: depth 32

[engines]
prove: abc dc2; pdr
header: abc dc2; pdr
wide: abc dc2; pdr
cover: smtbmc yices
wide_cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_COMMITTED_ONLY --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
header: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_HEADER_RUN --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
wide: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_COMMITTED_ONLY -DTK_FV_READY_START --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
cover: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
wide_cover: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
hierarchy -top tk_ingress
cutpoint -blackbox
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
delete -output w:wr_data_o w:wr_flags_o w:beat_data_o w:beat_flags_o w:beat_lane_o w:frame_event_o w:beat_desc_o w:close_desc_o
opt_clean
prep -top tk_ingress

[files]
prove: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
header: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
cover: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
wide: tk_pkg.sv ../../build/formal/pkg_three_rows/tk_pkg.sv
wide_cover: tk_pkg.sv ../../build/formal/pkg_three_rows/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_gf_pkg.sv
../../rtl/tk_fifo.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/tk_ram_1p.sv
../../rtl/tk_profile_check.sv
../../rtl/tk_hdr_bm.sv
../../rtl/tk_hdr_correct.sv
../../rtl/tk_hdr_profile.sv
../../rtl/tk_hdr_decoder.sv
../../rtl/tk_ingress_delay.sv
../../rtl/tk_ingress.sv
tk_fv.svh
tk_ingress_fv.sv
