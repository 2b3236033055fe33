+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
-f rtl/common/cells.f
rtl/apc/fbk_apc_ingress.sv
