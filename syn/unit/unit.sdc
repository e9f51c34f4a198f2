# Unit constraints

# Apply the clock and port budget of the top to the unit's own ports.
# The top file names its design, so that line is swapped for the unit's name.
set top_sdc [open $::env(TOP_SDC_FILE)]
set constraints [read $top_sdc]
close $top_sdc
regsub -line {^current_design\s+\S+} $constraints "current_design $::env(DESIGN_NAME)" constraints

# Keep the unit reset timed
# Below the top, rst_ni is the synchronizer output and is released on a clock edge, so
# the false path of the top pin is dropped and its recovery and removal are checked
# against the port budget like any input.
regsub -line -all {^set_false_path\s+-from\s+\[get_ports rst_ni\].*$} $constraints "" constraints
eval $constraints
