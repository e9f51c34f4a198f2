# Setup timing after global placement

source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_3_place_gp.odb 2_floorplan.sdc

# Time the placed netlist with wire estimates from placement
estimate_parasitics -placement
puts "unit $::env(DESIGN_NAME), global placement"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
