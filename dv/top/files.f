-f rtl/yl_toe.f
+incdir+dv/top
dv/common/yl_tb_if.sv
dv/common/yl_tb_pkg.sv
dv/top/tb_toe_model_pkg.sv
dv/top/tb_toe_env_pkg.sv
dv/top/tb_toe_test_pkg.sv
dv/top/tb_toe.sv
