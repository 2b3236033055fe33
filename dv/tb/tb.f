-f rtl/fbk.f
-f rtl/models/models.f
-f dv/tb/bench.f
