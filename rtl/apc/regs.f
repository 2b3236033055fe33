+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
rtl/apc/fbk_apc_regs_pkg.sv
-f rtl/common/cells.f
-f rtl/apc/fp.f
rtl/apc/fbk_apc_wave_derive.sv
rtl/apc/fbk_apc_wave.sv
rtl/apc/fbk_apc_regs.sv
