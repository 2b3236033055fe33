+incdir+rtl/common
-f rtl/apc/apc.f
-f rtl/models/models.f
dv/apc/model/fbk_apc_model_pkg.sv
dv/tb/fbk_sys_if.sv
dv/tb/fbk_axis_in_if.sv
dv/tb/fbk_axis_out_if.sv
dv/tb/fbk_apb_if.sv
dv/apc/tb/fbk_apc_tb_pkg.sv
dv/apc/tb/fbk_apc_tests_pkg.sv
dv/apc/tb/tb_apc.sv
