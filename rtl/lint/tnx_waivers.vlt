// ============================================================================
// tnx_waivers.vlt
// Lint waivers of the shipped build, each with its reason
// ============================================================================
`verilator_config

// The ring mask is built at the 32-bit register width, and only the bits of
// the head width are compared with a tail write
lint_off -rule UNUSEDSIGNAL -file "*rtl/tnx_ctx_regs.v" -match "*wring_mask*"
