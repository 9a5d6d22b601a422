// ============================================================================
// hx_public.vlt : signals that cocotb may reach through VPI
// ============================================================================
`verilator_config

// Bound checkers and monitors
public_flat_rw -module "hx_*_checker" -var "*"
public_flat_rw -module "hx_*_monitor" -var "*"
