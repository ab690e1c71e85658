# =============================================================================
# error_eval.sby : frame order through the error evaluator
# =============================================================================
# The proof is split at the row handshake between the locator and the value
# unit. Processes are lowered without proc_prune, as in syndrome.sby. The
# Galois registers are cut first, so splitcells runs on the control alone and
# lets opt_clean drop the unread fields of the row and frame registers. dc2
# simplifies the logic before PDR.
[tasks]
rows
verdict
cover

[options]
rows: mode prove
verdict: mode prove
cover: mode cover
cover: depth 48

[engines]
rows: abc dc2; pdr
verdict: abc dc2; pdr
cover: smtbmc yices

[script]
rows: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_ROWS --no-proc --unroll-limit=200000 -I. tk_pkg.sv tk_gf_pkg.sv tk_errata_locator.sv tk_errata_values.sv tk_error_eval.sv tk_error_eval_fv.sv --top tk_error_eval
verdict: read_slang -DFORMAL -DTK_NO_SVA -DTK_FV_VERDICT --no-proc --unroll-limit=200000 -I. tk_pkg.sv tk_gf_pkg.sv tk_errata_locator.sv tk_errata_values.sv tk_error_eval.sv tk_error_eval_fv.sv --top tk_error_eval
cover: read_slang -DFORMAL -DTK_NO_SVA --no-proc --unroll-limit=200000 -I. tk_pkg.sv tk_gf_pkg.sv tk_errata_locator.sv tk_errata_values.sv tk_error_eval.sv tk_error_eval_fv.sv --top tk_error_eval
hierarchy -top tk_error_eval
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
delete -output w:verdict_o w:ctx_req_slot_o w:ctx_req_row_o w:ctx_req_kind_o
rows: delete -output w:verdict_valid_o
rows: cutpoint w:row_ready
verdict: delete -output w:eval_ready_o w:ctx_req_valid_o
verdict: cutpoint w:row_valid w:row w:frame w:located_place w:trial_place
cutpoint w:u_locator.fifo_q w:u_locator.root_q w:u_locator.pair_sum_q w:u_locator.pair_product_q
cutpoint w:u_locator.quad_q w:u_locator.build_quad_q w:u_locator.gamma_q w:u_locator.omega_half_q
cutpoint w:u_values.located_erased_q
cutpoint w:u_locator.trial_col_q w:u_locator.trial_root_q w:u_locator.trial_located_q
cutpoint w:u_locator.pack_list_q w:u_locator.pack_taken_q w:u_locator.pack_placed_q
cutpoint w:u_locator.located_place_q w:u_locator.trial_place_q
opt_clean
splitcells
opt_clean
prep -top tk_error_eval

[files]
tk_pkg.sv ../../build/formal/pkg_two_rows/tk_pkg.sv
../../rtl/tk_gf_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_errata_locator.sv
../../rtl/tk_errata_values.sv
../../rtl/tk_error_eval.sv
tk_fv.svh
tk_error_eval_fv.sv
