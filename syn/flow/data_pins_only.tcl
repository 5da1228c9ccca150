# No recovery or removal checks while the reset net is unbuffered
set ::sta_recovery_removal_checks_enabled 0
