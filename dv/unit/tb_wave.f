rtl/fbk_pkg.sv
-f rtl/common/common.f
-f rtl/models/models.f
-f rtl/units/wave.f
dv/unit/tb_wave.sv
