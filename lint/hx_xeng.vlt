// ============================================================================
// hx_xeng.vlt : Verilator lint waivers for the shipped builds
// ============================================================================
`verilator_config

lint_off -rule LATCH -file "*hx_clock_gate.v" -match "*enable_latch*"  // enable latch of the clock gate is intended
