rtl/yl_pkg.sv
rtl/yl_tcp_pkg.sv
rtl/yl_tcp_check.sv
rtl/yl_tcp_event.sv
rtl/yl_tcp_state.sv
dv/unit/tcp_state/tb_tcp_state.sv
