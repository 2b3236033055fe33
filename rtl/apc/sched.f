+incdir+rtl/common
rtl/apc/fbk_apc_pkg.sv
rtl/apc/fbk_apc_sched_pkg.sv
-f rtl/common/cells.f
rtl/apc/fbk_apc_sched_budget.sv
rtl/apc/fbk_apc_sched.sv
