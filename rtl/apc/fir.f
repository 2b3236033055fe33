+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
rtl/apc/fbk_apc_fir_pkg.sv
-f rtl/common/cells.f
-f rtl/apc/fp.f
rtl/apc/fbk_apc_fir_delay.sv
rtl/apc/fbk_apc_fir_mul.sv
rtl/apc/fbk_apc_fir_dwin.sv
rtl/apc/fbk_apc_fir_lane.sv
rtl/apc/fbk_apc_fir_lag.sv
rtl/apc/fbk_apc_fir_mf.sv
rtl/apc/fbk_apc_fir.sv
