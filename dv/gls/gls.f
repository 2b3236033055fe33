+incdir+rtl/common
rtl/fbk_pkg.sv
-f rtl/models/models.f
-f dv/tb/bench.f
dv/gls/fbk_gls_known_check.sv
dv/gls/fbk_gls_bind.sv
