+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
rtl/apc/fbk_apc_solver_pkg.sv
-f rtl/common/cells.f
-f rtl/apc/fp.f
rtl/apc/fbk_apc_solver_seq.sv
rtl/apc/fbk_apc_solver_lane.sv
rtl/apc/fbk_apc_solver_recip.sv
rtl/apc/fbk_apc_solver_out.sv
rtl/apc/fbk_apc_solver.sv
