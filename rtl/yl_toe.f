rtl/yl_pkg.sv
rtl/yl_reg_pkg.sv
rtl/yl_crc32_pkg.sv
rtl/yl_rst_sync.sv
rtl/yl_ram_sp.sv
rtl/yl_ram_1r1w.sv
rtl/yl_mac_tx.sv
rtl/yl_mac_rx.sv
rtl/yl_rx_match.sv
rtl/yl_rx_options.sv
rtl/yl_rx_parse.sv
rtl/yl_tcp_pkg.sv
rtl/yl_tcp_check.sv
rtl/yl_tcp_event.sv
rtl/yl_tcp_state.sv
rtl/yl_rtx_writer.sv
rtl/yl_rtx_banks.sv
rtl/yl_rtx_records.sv
rtl/yl_rtx_timers.sv
rtl/yl_rtx.sv
rtl/yl_tx_sched.sv
rtl/yl_spec_pkg.sv
rtl/yl_spec_hdr.sv
rtl/yl_spec_build.sv
rtl/yl_spec_tpl.sv
rtl/yl_spec_arm.sv
rtl/yl_spec_late.sv
rtl/yl_spec_tx.sv
rtl/yl_fifo.sv
rtl/yl_host_regs.sv
rtl/yl_host_ingress.sv
rtl/yl_host_egress.sv
rtl/yl_host_events.sv
rtl/yl_host.sv
rtl/yl_toe.sv
