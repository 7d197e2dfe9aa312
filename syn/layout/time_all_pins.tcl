# recovery and removal checks back on from the step that buffers the reset net
set ::sta_recovery_removal_checks_enabled 1
