// =============================================================================
// lint/verilator.vlt : Verilator lint waivers
// =============================================================================
`verilator_config

// Package constants
// The shared packages define every width and limit of both builds, and each
// build or unit uses only part of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Reset sampled by assertions
// The disable iff clause of a concurrent assertion that uses $past or |=> is
// counted as a synchronous use of the reset. Only the three reset nets that the
// assertion macros sample are waived here. The reset-style pass of make lint
// compiles the assertions out and reports this rule on every net, so a real
// mix of reset styles in logic is still found.
lint_off -rule SYNCASYNCNET -file "*rtl/top/sn_top.sv" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/sn_rst_sync.sv" -match "*release_q*"
lint_off -rule SYNCASYNCNET -file "*rtl/top/sn_top.sv" -match "*rst_clocked_n*"
