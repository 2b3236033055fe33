# Line, branch and cover-point coverage of the whole regression list, included by the top Makefile

COV_DIR   ?= $(BUILD)/coverage
COV_JOBS  ?= $(shell nproc)
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
             -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
             --output-groups 0 --output-split 4000 --output-split-cfuncs 1000

# Evaluation code is compiled at -O1 in small files; the large constructor and initial files run
# once and stay at -O0, because optimizing them took most of the build time.
COV_MAKE  := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: coverage coverage-report coverage-cases

coverage:
	$(PYTHON) dv/coverage/run_coverage.py --list $(REGRESS) --known $(KNOWN) \
	  --exclude dv/coverage/exclusions.txt --overrides dv/coverage/overrides.txt \
	  --unreachable dv/coverage/unreachable.txt \
	  --vflags "$(COV_FLAGS)" --make-flags "$(COV_MAKE)" \
	  --out $(COV_DIR) --jobs $(COV_JOBS) $(if $(ONLY),--only '$(ONLY)') $(if $(COV_REUSE),--reuse)

# Report again from the data of the last run
coverage-report:
	$(PYTHON) dv/coverage/run_coverage.py --list $(REGRESS) --known $(KNOWN) \
	  --exclude dv/coverage/exclusions.txt --overrides dv/coverage/overrides.txt \
	  --unreachable dv/coverage/unreachable.txt \
	  --out $(COV_DIR) --report-only $(if $(ONLY),--only '$(ONLY)')

# Stand-alone cases behind two Verilator-only fixes
coverage-cases:
	$(MAKE) -f dv/coverage/cases/cases.mk CASE_DIR=$(COV_DIR)/cases
