// ============================================================================
// azr_lint.vlt : Verilator lint waivers with their reasons
// ============================================================================

`verilator_config

// Assertions are disabled while rst_n is low, and the same rst_n clears the
// flops asynchronously, so every module sees rst_n in both roles.
lint_off -rule SYNCASYNCNET

// The packages define the whole sector geometry and every width once, and
// each unit uses its own subset of them.
lint_off -rule UNUSEDPARAM -file "*/azr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/azr_gf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/azr_ldpc_code_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/azr_det_pkg.sv"
