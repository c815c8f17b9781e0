// =============================================================================
// lint/reset_style.vlt : waiver of the reset-style pass
// =============================================================================
`verilator_config

// Reset synchronizer input
// The first stage of sn_rst_sync samples rst_ni as data, so that both reset
// copies release on the same edge, and the release flop of the asynchronous
// copy takes rst_ni as its reset. sn_top passes the port to nothing else.
lint_off -rule SYNCASYNCNET -file "*rtl/top/sn_top.sv" -match "*'rst_ni'*"
