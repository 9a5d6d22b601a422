# ============================================================================
# m80_large.eqy : mutant m80 against the unchanged hx_readout, large build
# ============================================================================
# K is an 11-bit register. The low 11 bits of a difference depend only on
# the low 11 bits of its operands, so the two extra bits never reach K.
# proc -norom keeps the case table of pairs_of as logic, because smtbmc
# cannot take the ROM that proc makes of it
[gold]
read_verilog -I rtl -D HX_BUILD_LARGE rtl/hx_readout.v rtl/hx_fifo.v rtl/hx_ram_sp.v rtl/hx_ram_macro.v rtl/hx_reg_slice.v
hierarchy -top hx_readout
proc -norom
prep -top hx_readout

[gate]
read_verilog -I build/mutants/eqy/m80/rtl -D HX_BUILD_LARGE build/mutants/eqy/m80/rtl/hx_readout.v build/mutants/eqy/m80/rtl/hx_fifo.v build/mutants/eqy/m80/rtl/hx_ram_sp.v build/mutants/eqy/m80/rtl/hx_ram_macro.v build/mutants/eqy/m80/rtl/hx_reg_slice.v
hierarchy -top hx_readout
proc -norom
prep -top hx_readout

# smtbmc for every partition, because the sat strategy passed a register
# partition that differs between the versions
[strategy smtbmc]
use sby
depth 5
engine smtbmc
