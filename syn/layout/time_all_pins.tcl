# recovery and removal checks back on for the constraints and database that later steps read
set ::sta_recovery_removal_checks_enabled 1
