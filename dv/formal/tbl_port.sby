[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top fv_tbl_port fbk_pkg.sv fbk_fifo.sv fbk_ram_pkg.sv fbk_ram_2p.sv fbk_tbl_port.sv fv_tbl_port.sv
prep -top fv_tbl_port

[files]
../../rtl/fbk_pkg.sv
../../rtl/common/fbk_fifo.sv
../../rtl/common/fbk_ram_pkg.sv
../../rtl/common/fbk_ram_2p.sv
../../rtl/common/fbk_assert.svh
../../rtl/units/fbk_tbl_port.sv
fv_tbl_port.sv
