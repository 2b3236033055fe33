+incdir+rtl/common
rtl/common/fbk_rst_sync.sv
rtl/common/fbk_pri_framer.sv
rtl/common/fbk_ram_pkg.sv
rtl/common/fbk_ram_1p.sv
rtl/common/fbk_ram_2p.sv
rtl/common/fbk_fifo.sv
rtl/common/fbk_mul.sv
