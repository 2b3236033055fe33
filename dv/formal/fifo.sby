[tasks]
flops_d3 prove_flops
flops_d4 prove_flops
ram_tiles ram_bitwuzla
ram_prove ram_bitwuzla
ram_d67 ram_bitwuzla
ram_d128 ram_bitwuzla

[options]
prove_flops: mode prove
prove_flops: depth 8
ram_tiles: mode bmc
ram_tiles: depth 14
ram_prove: mode prove
ram_prove: depth 4
ram_d67: mode prove
ram_d67: depth 4
ram_d128: mode prove
ram_d128: depth 4

[engines]
~ram_bitwuzla: smtbmc yices
ram_bitwuzla: smtbmc bitwuzla

[script]
flops_d3: read_slang -G WIDTH=4 -G DEPTH=3 --top fv_fifo fbk_fifo.sv fbk_ram_pkg.sv fbk_ram_2p.sv fv_fifo.sv
flops_d4: read_slang -G WIDTH=4 -G DEPTH=4 --top fv_fifo fbk_fifo.sv fbk_ram_pkg.sv fbk_ram_2p.sv fv_fifo.sv
ram_tiles: read_slang -G WIDTH=65 -G DEPTH=64 --top fv_fifo fbk_fifo.sv fbk_ram_pkg.sv fbk_ram_2p.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fv_fifo.sv
ram_prove: read_slang -D FV_RAM_STUB -G WIDTH=1025 -G DEPTH=4 --top fv_fifo fbk_fifo.sv fv_ram_2p_stub.sv fv_fifo.sv
ram_d67: read_slang -D FV_RAM_STUB -G WIDTH=64 -G DEPTH=67 --top fv_fifo fbk_fifo.sv fv_ram_2p_stub.sv fv_fifo.sv
ram_d128: read_slang -D FV_RAM_STUB -G WIDTH=64 -G DEPTH=128 --top fv_fifo fbk_fifo.sv fv_ram_2p_stub.sv fv_fifo.sv
prep -top fv_fifo

[files]
../../rtl/common/fbk_fifo.sv
../../rtl/common/fbk_ram_pkg.sv
../../rtl/common/fbk_ram_2p.sv
../../rtl/common/fbk_assert.svh
../../rtl/models/fakeregfile_32x46.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/models/fakeregfile_128x64.sv
fv_ram_2p_stub.sv
fv_fifo.sv
