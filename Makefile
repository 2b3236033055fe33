# Flameback-DPC build: lint, test, elab

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gls.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk

BUILD   ?= build
JOBS    ?= $(shell nproc)
PYTHON  ?= python3
TOP     := fbk_top
RTL_F   := rtl/fbk.f
MODELS  := rtl/models/models.f
REGRESS := dv/tests/regress.txt
KNOWN   := dv/tests/known_failures.txt

# Adaptive engine
APC_TOP     := fbk_apc_top
APC_F       := rtl/apc/apc.f
APC_REGRESS := dv/apc/tests/regress.txt

.PHONY: all lint lint-apc test test-sim test-py rsqrt-sweep apc-format-study elab elab-apc mutants clean

.DEFAULT_GOAL := all

all: lint test elab

# Verilator -Wall and slang on the shipped build. With assertions in, the
# assertions' disable iff samples a reset net, as do a_release_in_order,
# a_tready_high and a_ready_in_reset_low in their properties, and Verilator
# reports each such net as SYNCASYNCNET. The -Wall run waives that warning,
# and a second run per top checks it alone with the assertions compiled out,
# so a register that samples a reset net fails lint.
RESET_LINT := --lint-only -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET +define+FBK_NO_ASSERT

lint: lint-apc
	verilator --lint-only -Wall -Wno-SYNCASYNCNET --top-module $(TOP) -f $(RTL_F) -f $(MODELS)
	verilator $(RESET_LINT) --top-module $(TOP) -f $(RTL_F) -f $(MODELS)
	slang --top $(TOP) -f $(RTL_F) -f $(MODELS) --error-limit 50

lint-apc:
	verilator --lint-only -Wall -Wno-SYNCASYNCNET --top-module $(APC_TOP) -f $(APC_F) -f $(MODELS)
	verilator $(RESET_LINT) --top-module $(APC_TOP) -f $(APC_F) -f $(MODELS)
	slang --top $(APC_TOP) -f $(APC_F) -f $(MODELS) --error-limit 50

# Unit and top-level tests under the simulator, then the float-model self-tests and the
# adaptive engine's overrun drops under Verilator
test: test-py test-sim test-apc-vlt

test-sim:
	$(PYTHON) dv/run_tests.py --list $(REGRESS) --list $(APC_REGRESS) --known $(KNOWN) \
	  --sim "$(SIM_CMD)" --seed-opt=$(SIM_SEED_OPT) --top-opt=$(SIM_TOP_OPT) \
	  --cache-opt=$(SIM_CACHE_OPT) --random-start="$(SIM_RANDOM_START)" --out $(BUILD)/test --jobs $(JOBS) --timeout 2400 $(if $(ONLY),--only '$(ONLY)')

# Overrun drops of the adaptive engine under Verilator with assertions on, with the coverage
# flow's optimisation and split options. The build took 17 to 21 minutes on two jobs. Below
# its error limit a Verilator run exits 0 after a failed assertion, so a run also fails on any
# %Error line of its log.
APC_VLT_DIR   := $(BUILD)/apc_vlt
APC_VLT_TESTS := overrun_drop overrun_drop_pending
APC_VLT_FLAGS := $(filter-out --coverage-line --coverage-user,$(COV_FLAGS))

.PHONY: test-apc-vlt

test-apc-vlt:
	verilator $(APC_VLT_FLAGS) --top-module tb_apc -f dv/apc/tb/tb_apc.f -Mdir $(APC_VLT_DIR) -o Vtb_apc \
	  -j $(JOBS) --build-jobs $(JOBS) -MAKEFLAGS "$(COV_MAKE)"
	@fail=0; for test in $(APC_VLT_TESTS); do \
	  log=$(APC_VLT_DIR)/$$test.log; \
	  timeout 1800 $(APC_VLT_DIR)/Vtb_apc +TEST=$$test +verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+100 \
	    > $$log 2>&1; code=$$?; \
	  if [ $$code -eq 0 ] && ! grep -q '%Error' $$log && \
	     grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 | grep -q ' 0 failed$$'; then \
	    echo "pass  $$test"; \
	  else \
	    echo "FAIL  $$test, exit $$code ($$log)"; grep -E '%Error|%Fatal|FAIL' $$log | head -n 20; fail=1; \
	  fi; \
	done; exit $$fail

# Every scaled energy of the reciprocal square root, a long run outside the regression
rsqrt-sweep:
	$(PYTHON) dv/run_tests.py --list dv/tests/sweep.txt \
	  --sim "$(SIM_CMD)" --seed-opt=$(SIM_SEED_OPT) --top-opt=$(SIM_TOP_OPT) \
	  --cache-opt=$(SIM_CACHE_OPT) --out $(BUILD)/sweep --jobs $(JOBS) --timeout 3600

test-py:
	$(PYTHON) -m pytest -q dv/pymodel dv/apc/pymodel

# Number format of the adaptive engine: exact rendering at F = 24, 28, 32 against float64 (outside CI)
apc-format-study:
	$(PYTHON) dv/apc/pymodel/format_study.py

# Synthesis front end: no latch, loop, undriven or multiply driven net
elab: elab-apc
	$(ELAB_CMD) $(ELAB_TOP_OPT) $(TOP) $(foreach m,$(wildcard rtl/models/*.sv),$(ELAB_TRUST) $(m)) -f $(RTL_F)

elab-apc:
	$(ELAB_CMD) $(ELAB_TOP_OPT) $(APC_TOP) $(foreach m,$(wildcard rtl/models/*.sv),$(ELAB_TRUST) $(m)) -f $(APC_F)

# Deliberate test bugs, each applied to a copy of the tree and run against its test
mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants/mutants.tsv --out $(BUILD)/mutants --jobs $(JOBS) \
	  --ref-cmd '$(MUTANT_REF_CMD)' --list $(REGRESS) --list $(APC_REGRESS)
	$(PYTHON) scripts/mutants.py run --table dv/mutants/apc_mutants.tsv --out $(BUILD)/mutants_apc --jobs $(JOBS) \
	  --ref-cmd '$(MUTANT_REF_CMD)' --list $(REGRESS) --list $(APC_REGRESS)

clean:
	rm -rf $(BUILD)
