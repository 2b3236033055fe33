# Units laid out one at a time, smallest first by their synthesis cell count
LAYOUT_UNITS = fbk_sched fbk_ingress fbk_egress fbk_wave fbk_specmul fbk_fwd fbk_inv
