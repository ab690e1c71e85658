# =============================================================================
# store.sby : slot and ring ownership of the frame store
# =============================================================================
[tasks]
slots
ring
cover

[options]
slots: mode prove
ring: mode prove
ring: depth 6
cover: mode cover
cover: depth 16

[engines]
slots: abc pdr
ring: smtbmc yices
cover: smtbmc yices

[script]
slots: read_slang -DFORMAL -DTK_FV_SLOTS -DTK_NO_SVA -I. tk_pkg.sv tk_frame_store.sv tk_ram_1p.sv tk_frame_store_fv.sv --top tk_frame_store
ring: read_slang -DFORMAL -DTK_FV_RING -DTK_NO_SVA -G QUEUE_DEPTH=4 -I. tk_pkg.sv tk_frame_store.sv tk_ram_1p.sv tk_frame_store_fv.sv --top tk_frame_store
cover: read_slang -DFORMAL -DTK_FV_COVER_RUN -DTK_NO_SVA -G QUEUE_DEPTH=4 -I. tk_pkg.sv tk_frame_store.sv tk_ram_1p.sv tk_frame_store_fv.sv --top tk_frame_store
prep -top tk_frame_store
flatten
cutpoint w:rsp_data_o w:rsp_flags_o
opt_clean

[files]
slots: tk_pkg.sv ../../build/formal/pkg/tk_pkg.sv
ring: tk_pkg.sv ../../build/formal/pkg_ring/tk_pkg.sv
cover: tk_pkg.sv ../../build/formal/pkg_ring/tk_pkg.sv
../../rtl/tk_assert.svh
../../rtl/tk_frame_store.sv
../../rtl/tk_ram_1p.sv
tk_fv.svh
tk_frame_store_fv.sv
