rtl/yl_pkg.sv
rtl/yl_crc32_pkg.sv
rtl/yl_ram_sp.sv
rtl/yl_spec_pkg.sv
rtl/yl_spec_hdr.sv
rtl/yl_spec_build.sv
rtl/yl_spec_tpl.sv
rtl/yl_spec_arm.sv
rtl/yl_spec_late.sv
rtl/yl_spec_tx.sv
rtl/yl_tx_sched.sv
rtl/yl_mac_tx.sv
dv/unit/tx/tb_tx_if.sv
dv/unit/tx/tb_tx_pkg.sv
dv/unit/tx/tb_tx.sv
