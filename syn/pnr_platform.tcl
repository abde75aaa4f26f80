source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Reset recovery and removal are timed at every asynchronous reset pin
set ::sta_recovery_removal_checks_enabled 1
