// ============================================================================
// tnx_waivers.vlt
// Lint waivers of the shipped build, each with its reason
// ============================================================================
`verilator_config
