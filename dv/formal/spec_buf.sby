[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top fv_spec_buf fbk_pkg.sv fv_ram_1p_stub.sv fbk_spec_buf.sv fv_spec_buf.sv
prep -top fv_spec_buf

[files]
../../rtl/fbk_pkg.sv
../../rtl/common/fbk_assert.svh
../../rtl/units/fbk_spec_buf.sv
fv_ram_1p_stub.sv
fv_spec_buf.sv
