# recovery and removal checks off until repair_design has buffered the reset net, because its
# unbuffered fanout would otherwise steer the early repairs and the timing-driven placement
set ::sta_recovery_removal_checks_enabled 0
