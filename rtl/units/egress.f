rtl/units/fbk_egress_gain.sv
rtl/units/fbk_noise_est.sv
rtl/units/fbk_egress.sv
