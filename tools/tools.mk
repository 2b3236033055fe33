# Team tool commands, included by the top Makefile

# Simulator
SIM_CMD       := poppy sim
SIM_SEED_OPT  := --seed
SIM_TOP_OPT   := --top
SIM_CACHE_OPT := --cache

# Synthesis front end as the elaboration check: hand-written rules, no latches
ELAB_CMD      := gatesyn lint --rules chip --no-latches
ELAB_TOP_OPT  := --top
ELAB_TRUST    := --ours

# Random initial state of the engine's flops and memories for top-level runs
SIM_RANDOM_START := --two-state=random:{seed} --two-state-module {design}

# Word-level reference of one unit, used to show that a mutant elaborates to
# the same design as the original; {top} and {out} are filled in per proof
MUTANT_REF_CMD := gatesyn ref --boxes-by-parameters --blackbox fbk_ram_1p --blackbox fbk_ram_2p --top {top} -o {out} +incdir+rtl/common
