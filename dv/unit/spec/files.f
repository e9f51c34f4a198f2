rtl/yl_pkg.sv
rtl/yl_ram_sp.sv
rtl/yl_spec_pkg.sv
rtl/yl_spec_hdr.sv
rtl/yl_spec_build.sv
rtl/yl_spec_tpl.sv
rtl/yl_spec_arm.sv
rtl/yl_spec_late.sv
rtl/yl_spec_tx.sv
+incdir+dv/unit/spec
dv/unit/spec/tb_spec.sv
