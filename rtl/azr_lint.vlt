// ============================================================================
// azr_lint.vlt : Verilator lint waivers with their reasons
// ============================================================================

`verilator_config

// Assertions are disabled while rst_n is low, and the same rst_n clears the
// flops asynchronously, so every module sees rst_n in both roles.
lint_off -rule SYNCASYNCNET
