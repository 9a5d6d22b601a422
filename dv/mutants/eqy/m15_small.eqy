# ============================================================================
# m15_small.eqy : mutant m15 against the unchanged hx_tsched, small build
# ============================================================================
[gold]
read_verilog -I rtl -D HX_BUILD_SMALL rtl/hx_tsched.v rtl/hx_tsched_tiles.v
prep -top hx_tsched

[gate]
read_verilog -I build/mutants/eqy/m15/rtl -D HX_BUILD_SMALL build/mutants/eqy/m15/rtl/hx_tsched.v build/mutants/eqy/m15/rtl/hx_tsched_tiles.v
prep -top hx_tsched

# smtbmc for every partition, because the sat strategy passed a register
# partition that differs between the versions
[strategy smtbmc]
use sby
depth 5
engine smtbmc
