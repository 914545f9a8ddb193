source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
puts "wiring faults [check_wiring]"
