dv/model/fbk_model_pkg.sv
dv/tb/fbk_sys_if.sv
dv/tb/fbk_axis_in_if.sv
dv/tb/fbk_axis_out_if.sv
dv/tb/fbk_apb_if.sv
dv/tb/fbk_axi_w_if.sv
dv/tb/fbk_tb_pkg.sv
dv/tb/fbk_tb_feature_pkg.sv
dv/tb/fbk_tb_cover_pkg.sv
dv/tb/fbk_tb_soak_pkg.sv
dv/tb/fbk_tb_range_pkg.sv
dv/tb/tb_top.sv
