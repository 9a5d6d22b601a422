# ============================================================================
# m109_small.eqy : mutant m109 against the unchanged hx_csr, small build
# ============================================================================
# unused_bits is a lint sink that nothing reads.
[gold]
read_verilog -I rtl -D HX_BUILD_SMALL rtl/hx_csr.v rtl/hx_csr_rules.v rtl/hx_csr_window.v
hierarchy -top hx_csr
proc -norom
prep -top hx_csr

[gate]
read_verilog -I build/mutants/eqy/m109/rtl -D HX_BUILD_SMALL build/mutants/eqy/m109/rtl/hx_csr.v build/mutants/eqy/m109/rtl/hx_csr_rules.v build/mutants/eqy/m109/rtl/hx_csr_window.v
hierarchy -top hx_csr
proc -norom
prep -top hx_csr

# smtbmc for every partition, because the sat strategy passed a register
# partition that differs between the versions
[strategy smtbmc]
use sby
depth 5
engine smtbmc
