# Line and branch coverage of the top-level tests, included by the top Makefile

COV_DIR   ?= $(BUILD)/coverage
COV_BIN   := $(COV_DIR)/obj/Vtb_cov
COV_JOBS  ?= $(JOBS)
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
             -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique

.PHONY: coverage coverage-build

# The coverage build is compiled without optimization: at -O1 and -Os the largest generated
# files took over half an hour, and the runs are short enough either way.
coverage-build:
	verilator $(COV_FLAGS) --top-module tb_top dv/coverage/coverage.vlt -f dv/tb/tb.f \
	  -Mdir $(COV_DIR)/obj -j $(COV_JOBS) --build-jobs $(COV_JOBS) -o Vtb_cov -CFLAGS -O0 \
	  -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'

coverage: coverage-build
	$(PYTHON) dv/coverage/run_coverage.py --binary $(COV_BIN) --list $(REGRESS) \
	  --exclude dv/coverage/exclusions.txt --out $(COV_DIR) --jobs $(COV_JOBS)
