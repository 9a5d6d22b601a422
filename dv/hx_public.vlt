// ============================================================================
// hx_public.vlt : signals that cocotb may reach through VPI
// ============================================================================
`verilator_config

// Bound checkers and monitors
public_flat_rw -module "hx_*_checker" -var "*"
public_flat_rw -module "hx_*_monitor" -var "*"

// Unit status read by the output-path reset test
public_flat_rd -module "hx_wgt" -var "update_busy"
