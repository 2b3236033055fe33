rtl/units/fbk_commit_check.sv
rtl/units/fbk_regs.sv
rtl/units/fbk_sched.sv
