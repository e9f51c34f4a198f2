# Scheduler waiting bounds at three sessions

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc yices

[script]
read_slang -G NumSessions=3 -D SYNTHESIS -D WAIT_BOUNDS -I rtl yl_pkg.sv yl_tx_sched.sv tx_sched_formal.sv --top tx_sched_formal
prep -top tx_sched_formal

[files]
rtl/yl_assert.svh
rtl/yl_pkg.sv
rtl/yl_tx_sched.sv
dv/unit/tx/formal/tx_sched_formal.sv
