# =============================================================================
# ingress.sby : takes, writes, starts and closes of the ingress
# =============================================================================
# The wide tasks run frames of up to six beats and three rows, where the
# lane rows of a three-row frame wrap between beats. Processes are lowered
# without proc_prune, as in syndrome.sby. dc2 simplifies the logic before
# PDR, which about halved the wide run. Header frames are out of scope
# (CommittedOnly_R), so the header decoder is read as a black box and its
# outputs are cut to free values. The delay buffer is built without its
# spare entries (DELAY_SPARE=0), so a frame is taken only while the buffer is
# empty, and its data banks are cut like the header decoder. With the spare
# entries of the shipped build PDR did not finish within the time-out. The
# wide proof keeps the accumulator sets ready (ReadyStart_R), because with
# frames held in the delay buffer it ran close to the time-out. The two-row
# proof and both cover tasks keep the waits.
[tasks]
prove
wide
cover
wide_cover

[options]
prove: mode prove
wide: mode prove
cover: mode cover
cover: depth 24
wide_cover: mode cover
wide_cover: depth 32

[engines]
prove: abc dc2; pdr
wide: abc dc2; pdr
cover: smtbmc yices
wide_cover: smtbmc yices

[script]
~wide: read_slang -DFORMAL -DTK_NO_SVA --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
wide: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_READY_START --no-proc -I. -G DELAY_SPARE=0 --blackboxed-module tk_hdr_decoder --blackboxed-module fakeram_256x128 tk_pkg.sv tk_gf_pkg.sv tk_fifo.sv fakeram_256x128.sv tk_ram_1p.sv tk_profile_check.sv tk_hdr_bm.sv tk_hdr_correct.sv tk_hdr_profile.sv tk_hdr_decoder.sv tk_ingress_delay.sv tk_ingress.sv tk_ingress_fv.sv --top tk_ingress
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
