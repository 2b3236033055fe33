[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 50
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang --top fv_sched fbk_pkg.sv fbk_rst_sync.sv fbk_commit_check.sv fbk_regs.sv fbk_sched.sv fv_sched.sv
prep -top fv_sched

[files]
../../rtl/fbk_pkg.sv
../../rtl/common/fbk_assert.svh
../../rtl/common/fbk_rst_sync.sv
../../rtl/units/fbk_commit_check.sv
../../rtl/units/fbk_regs.sv
../../rtl/units/fbk_sched.sv
fv_sched.sv
