# Structural checks of the whole design

yosys read_slang -D SYNTHESIS -I rtl -f rtl/yl_toe.f --top yl_toe
yosys hierarchy -check -top yl_toe
yosys proc
yosys flatten

# Remove dead mux branches, whose placeholder nets have no driver
yosys opt_muxtree
yosys opt_clean

# Fail on any latch
yosys log "latch check"
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on loops and multiply driven nets
yosys log "loop and driver check"
yosys check -assert

# Fail on nets left without a driver
# The x fill of an indexed read out of range is set to zero first, so that only nets with
# no driver at all get a driver cell here.
yosys log "undriven net check"
yosys setundef -zero
yosys setundef -undriven -anyseq
yosys select -assert-none t:\$anyseq

# Fail on variables that synthesis leaves undriven
# The front end reads such a variable as an x constant, which the netlist cannot tell from
# the fill above, so slang and Verilator look for it with SYNTHESIS defined. slang reports
# a variable or net never driven, and Verilator also the undriven bits of one.
proc run_check {name command} {
  yosys log "$name check"
  if {[catch {exec {*}$command 2>@1} output]} {
    error "$name check failed:\n$output"
  }
  yosys log $output
}
run_check "slang undriven variable" {slang -D SYNTHESIS -I rtl -f rtl/yl_toe.f --top yl_toe
  -Werror=unassigned-variable -Werror=undriven-net}
run_check "Verilator undriven signal" {verilator --lint-only -DSYNTHESIS -Irtl rtl/lint.vlt
  -f rtl/yl_toe.f --top-module yl_toe -Wno-lint -Wno-style -Wwarn-UNDRIVEN}
yosys log "elab checks passed"
