# ============================================================================
# m07_large.eqy : mutant m07 against the unchanged hx_opnet, large build
# ============================================================================
[gold]
read_verilog -I rtl -D HX_BUILD_LARGE rtl/hx_opnet.v rtl/hx_clock_gate.v rtl/hx_fifo.v rtl/hx_ram_sp.v
prep -top hx_opnet

[gate]
read_verilog -I build/mutants/eqy/m07/rtl -D HX_BUILD_LARGE build/mutants/eqy/m07/rtl/hx_opnet.v build/mutants/eqy/m07/rtl/hx_clock_gate.v build/mutants/eqy/m07/rtl/hx_fifo.v build/mutants/eqy/m07/rtl/hx_ram_sp.v
prep -top hx_opnet

# smtbmc for every partition, because the sat strategy passed a register
# partition that differs between the versions
[strategy smtbmc]
use sby
depth 5
engine smtbmc
