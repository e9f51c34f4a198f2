# Sequence space at two sessions

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D SEQ_SPACE -I rtl yl_pkg.sv yl_tcp_pkg.sv yl_tcp_check.sv yl_tcp_event.sv yl_tcp_state.sv tcp_state_formal.sv --top tcp_state_formal
prep -top tcp_state_formal

[files]
rtl/yl_assert.svh
rtl/yl_pkg.sv
rtl/yl_tcp_pkg.sv
rtl/yl_tcp_check.sv
rtl/yl_tcp_event.sv
rtl/yl_tcp_state.sv
dv/formal/tcp_state_formal.sv
