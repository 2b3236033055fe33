rtl/units/fbk_rec_reader.sv
rtl/units/fbk_ingress.sv
