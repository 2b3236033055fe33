-f dv/tb/tb.f
dv/gls/fbk_gls_known_check.sv
dv/gls/fbk_gls_bind.sv
