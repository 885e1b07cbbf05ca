# Placement has buffered the reset nets, so recovery and removal are timed
# again. The constraints written by the earlier steps can carry the switch
# that turned them off, so it is set back after they are read.
set ::sta_recovery_removal_checks_enabled 1
