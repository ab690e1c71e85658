# =============================================================================
# trial_select.sby : list order of the selection unit
# =============================================================================
# The list contents are left without a load, which removes the score ring,
# the counts and the thresholds. The list bound runs bounded at two slots,
# because PDR did not close it within 15 minutes at two or four slots.
[tasks]
prove four
cover four
bound two

[options]
prove: mode prove
cover: mode cover
cover: depth 24
bound: mode bmc
bound: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices
bound: abc bmc3

[script]
read_slang -DFORMAL -DTK_NO_SVA -I. tk_pkg.sv tk_trial_select.sv tk_trial_select_fv.sv --top tk_trial_select
prep -top tk_trial_select
flatten
delete -output w:list_o
prove: chformal -assert -remove c:*ListInBudget_A
bound: chformal -assert -remove c:*_A c:*ListInBudget_A %d
memory_map
opt_clean
splitcells
opt_clean

[files]
four: tk_pkg.sv ../../build/formal/pkg/tk_pkg.sv
two: tk_pkg.sv ../../build/formal/pkg_two/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_trial_select.sv
tk_fv.svh
tk_trial_select_fv.sv
