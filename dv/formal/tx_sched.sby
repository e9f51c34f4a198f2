# Scheduler at two sessions: no second grant before the send note, and every
# data and control request granted within a bounded number of decisions

[options]
mode bmc
depth 45
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl yl_pkg.sv yl_tx_sched.sv tx_sched_formal.sv --top tx_sched_formal
prep -top tx_sched_formal

[files]
rtl/yl_assert.svh
rtl/yl_pkg.sv
rtl/yl_tx_sched.sv
dv/unit/tx/formal/tx_sched_formal.sv
