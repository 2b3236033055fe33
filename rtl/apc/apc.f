+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
rtl/apc/fbk_apc_fir_pkg.sv
rtl/apc/fbk_apc_solver_pkg.sv
rtl/apc/fbk_apc_regs_pkg.sv
rtl/apc/fbk_apc_sched_pkg.sv
-f rtl/common/cells.f
-f rtl/apc/fp.f
rtl/apc/fbk_apc_ingress.sv
rtl/apc/fbk_apc_wave_derive.sv
rtl/apc/fbk_apc_wave.sv
rtl/apc/fbk_apc_regs.sv
rtl/apc/fbk_apc_sched_budget.sv
rtl/apc/fbk_apc_sched.sv
rtl/apc/fbk_apc_fir_delay.sv
rtl/apc/fbk_apc_fir_mul.sv
rtl/apc/fbk_apc_fir_dwin.sv
rtl/apc/fbk_apc_fir_lane.sv
rtl/apc/fbk_apc_fir_lag.sv
rtl/apc/fbk_apc_fir_mf.sv
rtl/apc/fbk_apc_fir.sv
rtl/apc/fbk_apc_solver_seq.sv
rtl/apc/fbk_apc_solver_lane.sv
rtl/apc/fbk_apc_solver_recip.sv
rtl/apc/fbk_apc_solver_out.sv
rtl/apc/fbk_apc_solver.sv
rtl/apc/fbk_apc_update_delay.sv
rtl/apc/fbk_apc_update.sv
rtl/apc/fbk_apc_egress.sv
rtl/apc/fbk_apc_top.sv
