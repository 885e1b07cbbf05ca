# Placement has buffered the reset nets, so recovery and removal are timed
# again from the clock tree on.
set ::sta_recovery_removal_checks_enabled 1
