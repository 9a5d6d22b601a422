// ============================================================================
// coverage.vlt : coverage points kept to the shipped RTL
// ============================================================================
`verilator_config

// Checkers, harnesses and macro models keep their cover properties only
coverage_off -file "*/dv/*"
coverage_off -file "*/syn/*"
