rtl/apc/fbk_apc_pkg.sv
dv/apc/model/fbk_apc_model_pkg.sv
dv/apc/unit/tb_model.sv
