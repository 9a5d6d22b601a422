# Record rules of hx_dump by k-induction at the shipped size, with covers at a
# reduced size. The reduced proof and the bounded run of the rules alone are
# not default tasks. bugs.py runs them too, and the bounded run gives a trace
# from reset for each deliberate bug. The covers are checked from step 41 on,
# the step of the deepest one, because the others can wait for later tokens
# and checks of the earlier steps take most of the time.
# Paths are relative to the repository root, where make formal runs sby
[tasks]
shipped: prove default
cover: small default
reduced: prove small
bounded: small

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 45
cover: skip 41
bounded: mode bmc
bounded: depth 35
vcd off

[engines]
prove: smtbmc bitwuzla
~prove: smtbmc yices

[script]
shipped: read_slang -DFORMAL -I. hx_ram_macro.v hx_ram_sp.v hx_dump.v hx_dump_formal.sv --top hx_dump_formal
cover: read_slang -DFORMAL -DHX_BUILD_SMALL -I. hx_ram_macro.v hx_ram_sp.v hx_dump.v hx_dump_formal.sv --top hx_dump_formal
reduced: read_slang -DFORMAL -DHX_BUILD_SMALL -I. hx_ram_macro.v hx_ram_sp.v hx_dump.v hx_dump_formal.sv --top hx_dump_formal
bounded: read_slang -DFORMAL -DHX_BUILD_SMALL -DHX_DUMP_RULES_ONLY -I. hx_ram_macro.v hx_ram_sp.v hx_dump.v hx_dump_formal.sv --top hx_dump_formal
prep -top hx_dump_formal
memory_map
opt -fast

[files]
hx_defs_shipped.vh rtl/hx_defs.vh
rtl/hx_ram_macro.v
rtl/hx_ram_sp.v
rtl/hx_ram_tiling.vh
rtl/hx_dump.v
dv/formal/hx_dump_formal.sv

# Reduced size: 8 groups, so the count RAM sweep takes 8 cycles, 4-bit block
# masks as in the small build, and 8-bit frame times
[file hx_defs.vh]
`include "hx_defs_shipped.vh"
small:
`undef HX_MAX_GROUPS
`undef HX_GROUP_W
`undef HX_MAX_BLOCKS
`undef HX_SUB_MASKS_W
`undef HX_T_W
`define HX_MAX_GROUPS 8
`define HX_GROUP_W 3
`define HX_MAX_BLOCKS 4
`define HX_SUB_MASKS_W 16
`define HX_T_W 8
--
