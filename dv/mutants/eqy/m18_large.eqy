# ============================================================================
# m18_large.eqy : mutant m18 against the unchanged hx_lta_pack, large build
# ============================================================================
[gold]
read_verilog -I rtl -D HX_BUILD_LARGE rtl/hx_lta_pack.v rtl/hx_ram_1r1w.v
prep -top hx_lta_pack

[gate]
read_verilog -I build/mutants/eqy/m18/rtl -D HX_BUILD_LARGE build/mutants/eqy/m18/rtl/hx_lta_pack.v build/mutants/eqy/m18/rtl/hx_ram_1r1w.v
prep -top hx_lta_pack

# smtbmc for every partition, because the sat strategy passed a register
# partition that differs between the versions
[strategy smtbmc]
use sby
depth 5
engine smtbmc
