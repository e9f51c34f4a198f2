# Unit constraints taken from the top

# Apply the clock, port budget and reset exception of the top to this unit.
# The top file names its design, so that line is swapped for the unit's name.
set top_sdc [open $::env(TOP_SDC_FILE)]
set constraints [read $top_sdc]
close $top_sdc
regsub -line {^current_design\s+\S+} $constraints "current_design $::env(DESIGN_NAME)" constraints
eval $constraints
