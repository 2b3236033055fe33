+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
-f rtl/common/cells.f
-f rtl/apc/fp.f
rtl/apc/fbk_apc_egress.sv
