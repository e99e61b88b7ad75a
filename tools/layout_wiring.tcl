# Opens, dead ends and rings of the routed wiring, by laypnr's own check
set channel [open $::env(REPORTS_DIR)/signoff.rpt a]
puts $channel "wiring_faults [check_wiring]"
close $channel
