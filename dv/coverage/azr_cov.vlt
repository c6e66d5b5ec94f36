// ============================================================================
// azr_cov.vlt : line and branch coverage of the RTL only
// ============================================================================

`verilator_config

// Testbenches, model and RAM models, whose cover points still count
coverage_off -file "*dv/*"
