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
// counted as a synchronous use of the asynchronous reset. The assertion
// macros are the only such use, and elab checks the logic itself.
lint_off -rule SYNCASYNCNET
