# =============================================================================
# pre_cts.tcl : data pins only before clock tree
# =============================================================================
# Recovery and removal checks are turned off in every step before clock tree
# synthesis. The reset nets are left unbuffered until the placement repair,
# and the checks mean little against an ideal clock. Every data pin is still
# timed. The flow sources its hooks inside a procedure, so the variable is
# named in the global namespace, where the timer reads it.
set ::sta_recovery_removal_checks_enabled 0
