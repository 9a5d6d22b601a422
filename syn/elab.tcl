# ============================================================================
# elab.tcl : Yosys structural check of one shipped build
# ============================================================================
# Run from the repository root by make elab, which sets HX_BUILD and passes
# the MACROS list of syn/config.mk in HX_MACROS. HX_ELAB_DIR sets the folder
# of the memory list and the read log (default build/elab).

set build $::env(HX_BUILD)
set filelist rtl/hx_xeng_$build.f
if {[info exists ::env(HX_FILELIST)]} {
  set filelist $::env(HX_FILELIST)
}

set elab_dir build/elab
if {[info exists ::env(HX_ELAB_DIR)]} {
  set elab_dir $::env(HX_ELAB_DIR)
}
file mkdir $elab_dir

# ----------------------------------------------------------------------------
# Macros of the flow
# ----------------------------------------------------------------------------
# Only the macros that synthesis is given a liberty file for are read, so a
# macro that the RTL instantiates and MACROS lacks stops this check as it
# stops synthesis.
if {![info exists ::env(HX_MACROS)] || [llength $::env(HX_MACROS)] == 0} {
  error "elab: $build: HX_MACROS is empty, so the macros of syn/config.mk are unknown"
}
set macro_types [lsort -unique $::env(HX_MACROS)]
set macro_files {}
set macro_args {}
foreach name $macro_types {
  set path syn/macros/$name.v
  if {![file isfile $path]} {
    error "elab: $build: MACROS of syn/config.mk names $name, which has no model $path"
  }
  lappend macro_files $path
  lappend macro_args --blackboxed-module $name
}
yosys log "elab: $build macros [join $macro_types {, }]"

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
# The build is read as synthesis reads it: HX_USE_MACROS puts every RAM above
# 4,096 bits behind the wrappers on macros, and the macro models are black
# boxes. slang names every module it cannot find, and the names are taken
# from its output, which is kept in <build>.read beside the log.
set read_log $elab_dir/$build.read
if {[catch {yosys tee -o $read_log read_slang -f $filelist --top hx_xeng -D HX_USE_MACROS \
    {*}$macro_args {*}$macro_files}]} {
  set handle [open $read_log]
  set read_text [read $handle]
  close $handle
  set unknown {}
  foreach {entry name} [regexp -all -inline {unknown module '([^']*)'} $read_text] {
    lappend unknown $name
  }
  set unknown [lsort -unique $unknown]
  set missing {}
  set absent {}
  foreach name $unknown {
    if {[file isfile syn/macros/$name.v]} {
      lappend missing $name
    } else {
      lappend absent $name
    }
  }
  if {[llength $missing] > 0} {
    yosys log "elab: $build instantiates [join $missing {, }], missing from MACROS of syn/config.mk"
  }
  if {[llength $absent] > 0} {
    yosys log "elab: $build instantiates [join $absent {, }], with no module or macro model"
  }
  error "elab: $build: read_slang failed, see $read_log"
}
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
# only while no input reaches an output without passing a register. The
# macros read synchronously, so they end a path as a register does.
set stops [join [concat {$dff $adff $sdff $sdffe $sdffce $dffe $adffe $aldff $aldffe $dffsr $dffsre
  $dlatch $adlatch $dlatchsr $mem_v2 $memrd $memrd_v2} $macro_types] ,]
#
# rst_n is excluded by name and no other input is. It gates every port valid
# and ready without a register, so that the ports are quiet while rst_n is low
# from time 0, before the synchronizer has seen an edge.
yosys select -set output_cone o:* %ci*:-$stops
yosys log "elab: $build rst_n reaches the outputs through the port gates"
yosys select -list @output_cone i:rst_n %i
yosys log "elab: $build inputs other than rst_n with a combinational path to an output"
yosys select -list @output_cone i:* %i i:rst_n %d
yosys select -assert-none @output_cone i:* %i i:rst_n %d
yosys select -clear

# ----------------------------------------------------------------------------
# Flop arrays
# ----------------------------------------------------------------------------
# With the macros as black boxes every memory left is a flop array, and none
# may hold more than 4,096 bits. Arrays that read_slang splits into single
# registers (those with a reset) are not memories and are not seen here.
yosys memory_collect
set mem_list $elab_dir/$build.mems
yosys tee -q -o $mem_list select -list t:\$mem_v2
set handle [open $mem_list]
set lines [split [read $handle] "\n"]
close $handle
set arrays 0
set too_large 0
set largest 0
foreach line $lines {
  if {$line eq ""} continue
  set slash [string first / $line]
  set module [string range $line 0 [expr {$slash - 1}]]
  set cell [string range $line [expr {$slash + 1}] end]
  set bits [expr {[rtlil::get_param -int $module $cell SIZE] * [rtlil::get_param -int $module $cell WIDTH]}]
  incr arrays
  if {$bits > $largest} {
    set largest $bits
  }
  if {$bits > 4096} {
    yosys log "elab: $build flop array $cell holds $bits bits, above 4,096"
    incr too_large
  }
}
yosys log "elab: $build flop arrays $arrays, largest $largest bits, above 4,096 bits $too_large"
if {$too_large != 0} {
  error "elab: $build has flop arrays above 4,096 bits"
}

yosys log "elab: $build passed"
