# Scheduler grants at two sessions

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I rtl yl_pkg.sv yl_tx_sched.sv tx_sched_formal.sv --top tx_sched_formal
prep -top tx_sched_formal

[files]
rtl/yl_assert.svh
rtl/yl_pkg.sv
rtl/yl_tx_sched.sv
dv/unit/tx/formal/tx_sched_formal.sv
