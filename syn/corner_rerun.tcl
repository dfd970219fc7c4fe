# Corner figures of a finished run

# Load the final database and write its corner report again
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
source [file join [file dirname [info script]] corner_report.tcl]
