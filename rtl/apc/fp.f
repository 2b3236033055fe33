+incdir+rtl/common
rtl/apc/fp/fbk_fp_lzc.sv
rtl/apc/fp/fbk_fp_round.sv
rtl/apc/fp/fbk_fp_add.sv
rtl/apc/fp/fbk_fp_mul.sv
rtl/apc/fp/fbk_fp_cmac.sv
rtl/apc/fp/fbk_fp_prefix_add.sv
rtl/apc/fp/fbk_fp_product_array.sv
rtl/apc/fp/fbk_fp_product.sv
rtl/apc/fp/fbk_fp_recip.sv
rtl/apc/fp/fbk_fp_sqrt.sv
rtl/apc/fp/fbk_fp_cvt.sv
rtl/apc/fp/fbk_fp_to_fixed.sv
