# Recovery and removal checks are left out until placement has buffered the
# reset nets, because their unbuffered fan-out would steer the early repairs.
set ::sta_recovery_removal_checks_enabled 0
