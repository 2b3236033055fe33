rtl/units/fbk_rsqrt.sv
rtl/units/fbk_tbl_port.sv
rtl/units/fbk_wave_slot.sv
rtl/units/fbk_wave_prepass.sv
rtl/units/fbk_wave_postpass.sv
rtl/units/fbk_wave.sv
