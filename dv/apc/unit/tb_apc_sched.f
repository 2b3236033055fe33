-f rtl/apc/sched.f
dv/apc/unit/tb_apc_sched.sv
