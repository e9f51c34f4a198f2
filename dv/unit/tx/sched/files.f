rtl/yl_pkg.sv
rtl/yl_crc32_pkg.sv
rtl/yl_spec_pkg.sv
rtl/yl_spec_build.sv
rtl/yl_tx_sched.sv
rtl/yl_mac_tx.sv
dv/unit/tx/sched/tb_sched.sv
