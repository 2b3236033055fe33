[tasks]
flops_d3 prove_flops
flops_d4 prove_flops
ram_d4

[options]
prove_flops: mode prove
prove_flops: depth 8
ram_d4: mode bmc
ram_d4: depth 10

[engines]
~ram_d4: smtbmc yices
ram_d4: smtbmc bitwuzla

[script]
flops_d3: read_slang -G WIDTH=4 -G DEPTH=3 --top fv_fifo fbk_fifo.sv fbk_ram_pkg.sv fbk_ram_2p.sv fv_fifo.sv
flops_d4: read_slang -G WIDTH=4 -G DEPTH=4 --top fv_fifo fbk_fifo.sv fbk_ram_pkg.sv fbk_ram_2p.sv fv_fifo.sv
ram_d4: read_slang -G WIDTH=1025 -G DEPTH=4 --top fv_fifo fbk_fifo.sv fbk_ram_pkg.sv fbk_ram_2p.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fv_fifo.sv
prep -top fv_fifo

[files]
../../rtl/common/fbk_fifo.sv
../../rtl/common/fbk_ram_pkg.sv
../../rtl/common/fbk_ram_2p.sv
../../rtl/common/fbk_assert.svh
../../rtl/models/fakeregfile_32x46.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/models/fakeregfile_128x64.sv
fv_fifo.sv
