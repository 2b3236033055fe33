# Units laid out one at a time, smallest first by their synthesis cell count
LAYOUT_UNITS = fbk_sched fbk_ingress fbk_egress fbk_wave fbk_specmul fbk_inv fbk_fwd

# Units past 40,000 cells, laid out with the transforms shortened
LAYOUT_REDUCED        = fbk_fwd fbk_inv
LAYOUT_REDUCED_DEFINE = FBK_REDUCED_SIZE
