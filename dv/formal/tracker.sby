# =============================================================================
# tracker.sby : frame order and passes through the tracker
# =============================================================================
# PDR leaves most properties open at two slots (prove) and with one frame at
# a time (passes), so the bounded runs carry them. bounded_one reaches the
# rows of a first trial, which the free run of 17 clocks does not.
[tasks]
prove
passes one
bounded
bounded_one one
bmc
cover

[options]
prove: mode prove
passes: mode prove
bounded: mode bmc
bounded: depth 17
bounded_one: mode bmc
bounded_one: depth 28
cover: mode cover
cover: depth 30
bmc: mode bmc
bmc: depth 10

[engines]
prove: abc pdr
passes: abc pdr
bounded: abc bmc3
bounded_one: abc bmc3
cover: smtbmc yices
bmc: abc bmc3

[script]
~one: read_slang -DFORMAL -DTK_NO_SVA -I. -G NUM_ENGINES=3 tk_pkg.sv tk_fifo.sv fakeram7_256x256.sv tk_ram_1p.sv tk_trial_job.sv tk_frame_tracker.sv tk_frame_tracker_fv.sv --top tk_frame_tracker
one: read_slang -DFORMAL -DTK_FV_ONE_FRAME -DTK_NO_SVA -I. -G NUM_ENGINES=3 tk_pkg.sv tk_fifo.sv fakeram7_256x256.sv tk_ram_1p.sv tk_trial_job.sv tk_frame_tracker.sv tk_frame_tracker_fv.sv --top tk_frame_tracker
hierarchy -top tk_frame_tracker
# The located columns only reach eval_o.cols, so the macro's read data is free
cutpoint fakeram7_256x256
prep -top tk_frame_tracker
flatten
delete -output w:syn_word_o w:locate_o w:order_o w:load_job_o w:eval_o w:trial_row_o
memory_map
opt_clean
splitcells
opt_clean

[files]
prove: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
passes: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
bounded: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
bounded_one: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
cover: tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
bmc: tk_pkg.sv ../../build/formal/pkg/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_fifo.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/tk_ram_1p.sv
../../rtl/tk_trial_job.sv
../../rtl/tk_frame_tracker.sv
tk_fv.svh
tk_frame_tracker_fv.sv
