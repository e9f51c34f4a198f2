# Mutant 71: the generate loop of the per-unit views runs one session past
# the last. That pass writes elements outside each view array, which the
# language drops, and reads outside the configuration and state arrays, which
# nothing keeps, so no net of the design changes. The units below yl_toe are
# not changed by the mutant and are read as black boxes, so their outputs are
# free and equal on both sides, and the proof covers the glue logic of
# yl_toe. slang refuses an index outside an array by default, so the mutant
# side is read with that check turned off.

# The proof runs at two sessions, as the formal checks do. The extra pass
# does not depend on the number of sessions.

[gold]
read_slang --blackboxed-module yl_rst_sync --blackboxed-module yl_mac_rx --blackboxed-module yl_rx_parse --blackboxed-module yl_tcp_state --blackboxed-module yl_rtx --blackboxed-module yl_tx_sched --blackboxed-module yl_spec_tx --blackboxed-module yl_mac_tx --blackboxed-module yl_host -D SYNTHESIS -I gold/rtl gold/rtl/yl_pkg.sv gold/rtl/yl_reg_pkg.sv gold/rtl/yl_crc32_pkg.sv gold/rtl/yl_rst_sync.sv gold/rtl/yl_ram_sp.sv gold/rtl/yl_ram_1r1w.sv gold/rtl/yl_mac_tx.sv gold/rtl/yl_mac_rx.sv gold/rtl/yl_rx_match.sv gold/rtl/yl_rx_options.sv gold/rtl/yl_rx_parse.sv gold/rtl/yl_tcp_pkg.sv gold/rtl/yl_tcp_check.sv gold/rtl/yl_tcp_event.sv gold/rtl/yl_tcp_state.sv gold/rtl/yl_rtx_writer.sv gold/rtl/yl_rtx_banks.sv gold/rtl/yl_rtx_records.sv gold/rtl/yl_rtx_timers.sv gold/rtl/yl_rtx.sv gold/rtl/yl_tx_sched.sv gold/rtl/yl_spec_pkg.sv gold/rtl/yl_spec_hdr.sv gold/rtl/yl_spec_build.sv gold/rtl/yl_spec_tpl.sv gold/rtl/yl_spec_arm.sv gold/rtl/yl_spec_late.sv gold/rtl/yl_spec_tx.sv gold/rtl/yl_fifo.sv gold/rtl/yl_host_regs.sv gold/rtl/yl_host_ingress.sv gold/rtl/yl_host_egress.sv gold/rtl/yl_host_events.sv gold/rtl/yl_host.sv gold/rtl/yl_toe.sv --top yl_toe -G NumSessions=2
prep -top yl_toe
setundef -zero -init

[gate]
read_slang --blackboxed-module yl_rst_sync --blackboxed-module yl_mac_rx --blackboxed-module yl_rx_parse --blackboxed-module yl_tcp_state --blackboxed-module yl_rtx --blackboxed-module yl_tx_sched --blackboxed-module yl_spec_tx --blackboxed-module yl_mac_tx --blackboxed-module yl_host -D SYNTHESIS -Wno-index-oob -I gate/rtl gate/rtl/yl_pkg.sv gate/rtl/yl_reg_pkg.sv gate/rtl/yl_crc32_pkg.sv gate/rtl/yl_rst_sync.sv gate/rtl/yl_ram_sp.sv gate/rtl/yl_ram_1r1w.sv gate/rtl/yl_mac_tx.sv gate/rtl/yl_mac_rx.sv gate/rtl/yl_rx_match.sv gate/rtl/yl_rx_options.sv gate/rtl/yl_rx_parse.sv gate/rtl/yl_tcp_pkg.sv gate/rtl/yl_tcp_check.sv gate/rtl/yl_tcp_event.sv gate/rtl/yl_tcp_state.sv gate/rtl/yl_rtx_writer.sv gate/rtl/yl_rtx_banks.sv gate/rtl/yl_rtx_records.sv gate/rtl/yl_rtx_timers.sv gate/rtl/yl_rtx.sv gate/rtl/yl_tx_sched.sv gate/rtl/yl_spec_pkg.sv gate/rtl/yl_spec_hdr.sv gate/rtl/yl_spec_build.sv gate/rtl/yl_spec_tpl.sv gate/rtl/yl_spec_arm.sv gate/rtl/yl_spec_late.sv gate/rtl/yl_spec_tx.sv gate/rtl/yl_fifo.sv gate/rtl/yl_host_regs.sv gate/rtl/yl_host_ingress.sv gate/rtl/yl_host_egress.sv gate/rtl/yl_host_events.sv gate/rtl/yl_host.sv gate/rtl/yl_toe.sv --top yl_toe -G NumSessions=2
prep -top yl_toe
setundef -zero -init

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
