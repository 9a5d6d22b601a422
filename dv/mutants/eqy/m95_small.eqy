# ============================================================================
# m95_small.eqy : mutant m95 against the unchanged hx_beam_reader, small build
# ============================================================================
# The faulted statement is the next state of phase1_reg, and the two copies
# are otherwise the same text. Both designs are therefore cut to the fan-in
# cone of phase1_reg, which is made the only output, to avoid the several
# thousand partitions of the whole module. The select stops the run if the
# register is renamed.
[gold]
read_verilog -I rtl -D HX_BUILD_SMALL rtl/hx_beam_reader.v
hierarchy -top hx_beam_reader
proc -norom
prep -top hx_beam_reader
select -assert-count 1 w:phase1_reg
expose w:phase1_reg
delete -port o:* w:phase1_reg %d
opt_clean

[gate]
read_verilog -I build/mutants/eqy/m95/rtl -D HX_BUILD_SMALL build/mutants/eqy/m95/rtl/hx_beam_reader.v
hierarchy -top hx_beam_reader
proc -norom
prep -top hx_beam_reader
select -assert-count 1 w:phase1_reg
expose w:phase1_reg
delete -port o:* w:phase1_reg %d
opt_clean

# smtbmc for every partition, because the sat strategy passed a register
# partition that differs between the versions
[strategy smtbmc]
use sby
depth 5
engine smtbmc
