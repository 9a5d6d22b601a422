# Slot and pair ownership of hx_ftbuf and its two readers, with one-bit words,
# proved by k-induction. Depth 7 lets the base case reach the release of an
# owed slot from reset.
# Paths are relative to the repository root, where make formal runs sby
[options]
mode prove
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DHX_BUILD_SMALL -I. hx_ram_macro.v hx_ram_sp.v hx_ftbuf.v hx_ftbuf_checker.sv hx_ftbuf_formal.sv --top hx_ftbuf_formal
prep -top hx_ftbuf_formal

[files]
rtl/hx_defs.vh
rtl/hx_ram_macro.v
rtl/hx_ram_sp.v
rtl/hx_ram_tiling.vh
rtl/hx_ftbuf.v
dv/checkers/hx_ftbuf_checker.sv
dv/formal/hx_ftbuf_formal.sv
