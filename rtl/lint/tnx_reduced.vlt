// ============================================================================
// tnx_reduced.vlt
// Lint waivers of the units at their layout sizes
// ============================================================================
`verilator_config

// Context numbers keep their full width in a reduced context unit while its
// per-context arrays shrink, so an index is wider than the array it selects
lint_off -rule WIDTHTRUNC -file "*/tnx_ctx_*.v" -match "Bit extraction of *"
lint_off -rule WIDTHTRUNC -file "*/tnx_ctx_regmap.v" -match "*'CTX_LIMIT'*"

// Ports and buses keep the bits of contexts and lanes that are not built
lint_off -rule UNUSEDSIGNAL -file "*/tnx_ctx_sweep.v" -match "*'i_take'*"
lint_off -rule UNUSEDSIGNAL -file "*/tnx_ctx_counters.v" -match "*'i_defer_inc'*"
lint_off -rule UNUSEDSIGNAL -file "*/tnx_ctx_counters.v" -match "*'i_ovf_inc'*"
lint_off -rule UNUSEDSIGNAL -file "*/tnx_dds.v" -match "*'lane_phase'*"
lint_off -rule UNUSEDSIGNAL -file "*/tnx_dds.v" -match "*'dither'*"
lint_off -rule UNUSEDSIGNAL -file "*/tnx_demod.v" -match "*'lo_init_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/tnx_demod.v" -match "*'window_init_*'*"
lint_off -rule UNUSEDSIGNAL -file "*/tnx_demod.v" -match "*'lane_enable'*"
