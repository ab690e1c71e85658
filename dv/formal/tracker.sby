# =============================================================================
# tracker.sby : frame order through the tracker
# =============================================================================
[tasks]
prove
cover
bmc

[options]
prove: mode prove
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang -DFORMAL -DTK_NO_SVA -I. -G NUM_ENGINES=3 tk_pkg.sv tk_fifo.sv fakeram7_256x256.sv tk_ram_1p.sv tk_trial_job.sv tk_frame_tracker.sv tk_frame_tracker_fv.sv --top tk_frame_tracker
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
prove: tk_pkg.sv ../../build/formal/pkg_two/tk_pkg.sv
cover: tk_pkg.sv ../../build/formal/pkg_two/tk_pkg.sv
bmc: tk_pkg.sv ../../build/formal/pkg/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_fifo.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/tk_ram_1p.sv
../../rtl/tk_trial_job.sv
../../rtl/tk_frame_tracker.sv
tk_fv.svh
tk_frame_tracker_fv.sv
