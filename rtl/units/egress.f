rtl/units/fbk_egress.sv
