# ============================================================================
# elab.tcl : Yosys structural check of one shipped build
# ============================================================================
# Run from the repository root as HX_BUILD=large yosys -c syn/elab.tcl

set build $::env(HX_BUILD)
set filelist rtl/hx_xeng_$build.f
if {[info exists ::env(HX_FILELIST)]} {
  set filelist $::env(HX_FILELIST)
}

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
yosys read_slang -f $filelist --top hx_xeng
yosys hierarchy -check -top hx_xeng
yosys proc

# ----------------------------------------------------------------------------
# Latches
# ----------------------------------------------------------------------------
# read_slang flattens the design, so the clock gate latch is told apart by the
# attribute on its enable register in hx_clock_gate.
yosys select -set latches t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys select -set intended a:hx_intended_latch %ci1:+\$dlatch\[Q\] t:\$dlatch %i
yosys log "elab: $build latches"
yosys select -list @latches
yosys log "elab: $build latches not in hx_clock_gate"
yosys select -list @latches @intended %d
yosys select -assert-none @latches @intended %d

# ----------------------------------------------------------------------------
# Loops and drivers
# ----------------------------------------------------------------------------
yosys flatten
yosys log "elab: $build logic loops"
yosys scc -select
yosys select -list
yosys select -assert-none %
yosys select -clear
yosys log "elab: $build loops, conflicting drivers and undriven nets"
yosys check -assert

# ----------------------------------------------------------------------------
# Registered outputs
# ----------------------------------------------------------------------------
# The testbench samples the outputs at the falling clock edge, which holds
# only while no input reaches an output without passing a register.
set stops {$dff,$adff,$sdff,$sdffe,$sdffce,$dffe,$adffe,$aldff,$aldffe,$dffsr,$dffsre,$dlatch,$adlatch,$dlatchsr,$mem_v2,$memrd,$memrd_v2}
yosys select -set output_cone o:* %ci*:-$stops
yosys log "elab: $build inputs with a combinational path to an output"
yosys select -list @output_cone i:* %i
yosys select -assert-none @output_cone i:* %i
yosys select -clear

yosys log "elab: $build passed"
