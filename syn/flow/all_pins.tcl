# Recovery and removal checks back on before the stage writes its constraints, which carry the
# setting into every later stage
set ::sta_recovery_removal_checks_enabled 1
