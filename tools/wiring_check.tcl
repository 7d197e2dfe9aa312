# opens and broken wires of the signal nets, found by laypnr's check_wiring after detailed routing
set wiring_faults [check_wiring]
set handle [open $::env(REPORTS_DIR)/5_wiring.rpt w]
puts $handle "wiring faults $wiring_faults"
close $handle
