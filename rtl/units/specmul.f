rtl/units/fbk_scale_plan.sv
rtl/units/fbk_cmul.sv
rtl/units/fbk_specmul.sv
