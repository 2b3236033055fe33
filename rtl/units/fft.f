rtl/units/fbk_delay_line.sv
rtl/units/fbk_sdf_stage.sv
rtl/units/fbk_sdf_twiddle.sv
rtl/units/fbk_sdf_pipe.sv
rtl/units/fbk_fwd_stats.sv
rtl/units/fbk_spec_buf.sv
rtl/units/fbk_fwd_split.sv
rtl/units/fbk_fwd.sv
rtl/units/fbk_inv.sv
