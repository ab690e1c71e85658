# =============================================================================
# ingress.sby : takes, writes, starts and closes of the ingress
# =============================================================================
# Every task takes header frames with the rest. The proofs are k-inductions
# of depth 3, which close through the invariants of the checker (the _I
# properties). They tie the delay buffer's entries, frame queue, result FIFO
# and output frame, the ingress stage and the store view to the checker's
# queue of takes. PDR runs of these properties with header frames in did not
# finish within the 1,200 s time-out.
#
# The wide tasks run frames of up to six beats and three rows, where the
# lane rows of a three-row frame wrap between beats. Processes are lowered
# without proc_prune, as in syndrome.sby. The header decoder and the data
# banks of the delay buffer are read as black boxes and cut to free values,
# and the checker's _M assumptions hold the decoder's outputs to its
# contract.
#
# The prove, wide and cover tasks build the delay buffer without spare
# entries (DELAY_SPARE=0, 42 as shipped), so a frame is taken only while the
# buffer is empty. The spare tasks set DELAY_SPARE=1, the smallest value
# that lets a frame be taken behind another (a room limit of two entries).
[tasks]
prove
wide
spare
cover
wide_cover
spare_cover

[options]
prove: mode prove
prove: depth 3
wide: mode prove
wide: depth 3
spare: mode prove
spare: depth 3
cover: mode cover
cover: depth 24
wide_cover: mode cover
wide_cover: depth 32
spare_cover: mode cover
spare_cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
wide: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
cover: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
wide_cover: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
spare: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=1 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
spare_cover: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=1 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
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
delete -output w:wr_data_o w:wr_flags_o w:beat_data_o w:beat_rel_o w:beat_flags_o w:beat_lane_o w:frame_event_o w:beat_desc_o w:close_desc_o
opt_clean
prep -top tk_ingress

[files]
prove: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
spare: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
cover: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
spare_cover: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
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
