-f rtl/apc/regs.f
dv/apc/model/fbk_apc_model_pkg.sv
dv/apc/unit/fbk_apc_unit_tb_pkg.sv
dv/apc/unit/tb_apc_regs.sv
