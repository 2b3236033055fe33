-f rtl/apc/solver.f
-f rtl/models/models.f
dv/apc/model/fbk_apc_model_pkg.sv
dv/apc/unit/fbk_apc_unit_tb_pkg.sv
dv/apc/unit/tb_solver.sv
