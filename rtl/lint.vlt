`verilator_config
// Package constants are shared by units that each use a subset of them
lint_off -rule UNUSEDPARAM -file "*/yl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/yl_reg_pkg.sv"
// The synchronized reset also gates ready outputs and disables assertions, which is intended
lint_off -rule SYNCASYNCNET -file "*/yl_rst_sync.sv"
// A unit's view function takes the whole session struct and returns only the fields that unit reads
lint_off -rule UNUSEDSIGNAL -file "*/yl_pkg.sv" -match "Bits of function variable are not used: '*'*"
