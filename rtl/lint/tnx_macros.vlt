// ============================================================================
// tnx_macros.vlt
// Lint waivers for the PDK macro models of the synthesis build
// ============================================================================
`verilator_config

// The macro models belong to the PDK and are read only to resolve the macro
// ports; their specify blocks and style are not ours to change
lint_off -file "*/platforms/asap7/verilog/*"
