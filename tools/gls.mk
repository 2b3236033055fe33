# Gate-level simulation of the synthesized top with Poppy, included by the top Makefile

gls_saved_goal := $(.DEFAULT_GOAL)

GLS_DIR      ?= $(or $(BUILD),build)/gls
GLS_NETLIST  ?= $(SYNTH_DIR)/fbk_top/fbk_top.v
GLS_LIST     ?= dv/gls/regress.txt
GLS_THREADS  ?= 2
GLS_TIMEOUT  ?= 7200

# Functional cell models, RVT only, as the synthesis libraries. empty.v
# holds the tap, filler and decap cells.
GLS_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v

# Four-state from X: no random start, and the cells' timing blocks are off
# because the netlist runs without delays.
GLS_SIM_OPTS := -nospecify --threads $(GLS_THREADS)

# The netlist is remade only when the design, the constraints or the script
# is newer than it.
GLS_SYNTH_INPUTS := $(shell find rtl -path rtl/models -prune -o -type f -print) $(SYNTH_SDC) $(SYNTH_TCL)

.PHONY: gls gls-rtl

# Each run's test tally and known-output summary; a log without the summary
# fails the target. Takes the status of the runs in $$status.
define gls_summary
	for log in $(1)/*.log; do \
	  grep -H '^[0-9]* passed, [0-9]* failed$$' $$log; \
	  grep -H '^known outputs: [^f]' $$log || { echo "$$log: no known-output summary"; status=1; }; \
	done; \
	exit $$status
endef

$(GLS_NETLIST): $(GLS_SYNTH_INPUTS)
	$(call synth_run,fbk_top,rtl/fbk.f)

gls: $(GLS_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@for file in $(GLS_CELLS); do test -f $$file || { echo "gls: $$file is missing"; exit 1; }; done
	rm -f $(GLS_DIR)/*.log
	$(PYTHON) dv/run_tests.py --list $(GLS_LIST) --sim "$(SIM_CMD)" --seed-opt=$(SIM_SEED_OPT) \
	  --top-opt=$(SIM_TOP_OPT) --cache-opt=$(SIM_CACHE_OPT) --out $(GLS_DIR) --jobs 1 \
	  --timeout $(GLS_TIMEOUT) $(if $(ONLY),--only '$(ONLY)') \
	  -- $(GLS_NETLIST) $(GLS_CELLS) $(GLS_SIM_OPTS); \
	status=$$?; $(call gls_summary,$(GLS_DIR))

# The same runs and check on the RTL from X, which tells a fault of the
# design from one of synthesis
gls-rtl:
	rm -rf $(GLS_DIR)/rtl
	mkdir -p $(GLS_DIR)/rtl
	sed 's|dv/gls/gls\.f|dv/gls/rtl.f|' $(GLS_LIST) > $(GLS_DIR)/rtl/regress.txt
	$(PYTHON) dv/run_tests.py --list $(GLS_DIR)/rtl/regress.txt --sim "$(SIM_CMD)" --seed-opt=$(SIM_SEED_OPT) \
	  --top-opt=$(SIM_TOP_OPT) --cache-opt=$(SIM_CACHE_OPT) --out $(GLS_DIR)/rtl --jobs 1 \
	  $(if $(ONLY),--only '$(ONLY)') -- --threads $(GLS_THREADS); \
	status=$$?; $(call gls_summary,$(GLS_DIR)/rtl)

.DEFAULT_GOAL := $(gls_saved_goal)
