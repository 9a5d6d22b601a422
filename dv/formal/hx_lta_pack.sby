# Drain acceptance of hx_lta_pack at the large build's sizes, by k-induction.
# Paths are relative to the repository root, where make formal runs sby
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. hx_ram_macro.v hx_ram_1r1w.v hx_lta_pack.v hx_lta_internal_checker.sv hx_lta_pack_formal.sv --top hx_lta_pack_formal
prep -top hx_lta_pack_formal

[files]
rtl/hx_defs.vh
rtl/hx_ram_macro.v
rtl/hx_ram_1r1w.v
rtl/hx_ram_tiling.vh
rtl/hx_lta_pack.v
dv/checkers/hx_lta_internal_checker.sv
dv/formal/hx_lta_pack_formal.sv
