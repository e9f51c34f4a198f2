rtl/yl_pkg.sv
rtl/yl_fifo.sv
rtl/yl_ram_1r1w.sv
rtl/yl_rx_match.sv
rtl/yl_rx_options.sv
rtl/yl_rx_parse.sv
rtl/yl_host_egress.sv
dv/unit/rx_parse/tb_rx_parse_if.sv
dv/unit/rx_parse/tb_rx_parse_pkg.sv
dv/unit/rx_parse/egress/tb_rx_egress.sv
