+incdir+rtl/common
rtl/fbk_pkg.sv
-f rtl/common/common.f
-f rtl/units/fft.f
-f rtl/units/wave.f
-f rtl/units/ingress.f
-f rtl/units/specmul.f
-f rtl/units/egress.f
-f rtl/units/sched.f
rtl/fbk_top.sv
