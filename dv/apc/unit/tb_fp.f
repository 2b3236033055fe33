+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
-f rtl/common/cells.f
-f rtl/apc/fp.f
dv/apc/model/fbk_apc_model_pkg.sv
dv/apc/unit/tb_fp.sv
