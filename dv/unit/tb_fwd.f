rtl/fbk_pkg.sv
-f rtl/common/common.f
-f rtl/models/models.f
-f rtl/units/fft.f
dv/model/fbk_model_pkg.sv
dv/unit/tb_fwd.sv
