# Layout of one unit at a time with laypnr under OpenROAD-flow-scripts, and
# the equivalence check of each routed netlist with eqcheck. Included by the
# top Makefile after synth.mk.

pnr_saved_goal := $(.DEFAULT_GOAL)

include syn/units.mk

PNR_EXE     ?= /usr/local/bin/laypnr
PNR_CORES   ?= 3
PNR_ROOT    ?= $(or $(BUILD),build)/pnr
PNR_DIR      = $(PNR_ROOT)/$(UNIT)
PNR_SYN      = $(PNR_DIR)/syn/$(UNIT)
PNR_FLOW     = $(PNR_DIR)/flow
PNR_RESULTS  = $(PNR_FLOW)/results/asap7/fbk/base
PNR_EQ       = $(PNR_DIR)/eq
PNR_UNITS   ?= $(LAYOUT_UNITS)
PNR_TIMES    = $(PNR_DIR)/run_time.rpt

# The whole engine runs through the same steps from the full source list
PNR_TOP       = fbk_top
PNR_TOP_CORES ?= 6
PNR_SYNTH_GOAL = $(if $(filter $(PNR_TOP),$(UNIT)),synth,synth-unit UNIT=$(UNIT))
PNR_SOURCES    = $(if $(filter $(PNR_TOP),$(UNIT)),-f rtl/fbk.f,rtl/fbk_pkg.sv -f rtl/common/common.f -f $(UNIT_F))

# Synthesis and the reference both take the reset stages as library flops,
# because eqcheck pairs a flop that drives clears only with a library flop of
# the reference (control-hazard "has no partner of its own in the golden").
PNR_DEFINES    = FBK_SYNC_CELLS

# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real folder of the job with its inputs one level down.
EQ_WALL_S   ?= 3000

# Cycles of rst_ni low before the designs are compared
EQ_RESET_CYCLES ?= 2
EQ_LIBS      = $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)

# The flow's own make must not see this make's command line
PNR_FLOW_MAKE = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(UNIT) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_SYN)/$(UNIT).v) \
  WORK_HOME=$(abspath $(PNR_FLOW)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-top pnr-table pnr-unit pnr-synth pnr-layout pnr-report pnr-eq

# Every unit in turn; a failed unit does not stop the next one
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	$(PYTHON) scripts/layout_report.py --table $(addprefix $(PNR_ROOT)/,$(PNR_UNITS)) \
	  > $(PNR_ROOT)/table.md || status=1; \
	echo; cat $(PNR_ROOT)/table.md; exit $$status

# Whole engine
# Not part of make pnr. It holds about twice the cells of the two transforms
# together and 332 macros, and its routed netlist is proved in one piece.
pnr-top:
	$(MAKE) --no-print-directory pnr-unit UNIT=$(PNR_TOP) PNR_CORES=$(PNR_TOP_CORES)

# The table alone, from the units' last runs
pnr-table:
	$(PYTHON) scripts/layout_report.py --table $(addprefix $(PNR_ROOT)/,$(PNR_UNITS))

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=<module>"; exit 1; }
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	$(MAKE) --no-print-directory pnr-synth UNIT=$(UNIT)
	$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	layout=0; $(MAKE) --no-print-directory pnr-report UNIT=$(UNIT) || layout=1; \
	  $(MAKE) --no-print-directory pnr-eq UNIT=$(UNIT) || exit 1; exit $$layout

pnr-synth:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=<module>"; exit 1; }
	mkdir -p $(PNR_DIR)
	start=$$(date +%s); \
	$(MAKE) --no-print-directory $(PNR_SYNTH_GOAL) SYNTH_DIR=$(PNR_DIR)/syn SYNTH_THREADS=$(PNR_CORES) \
	  SYNTH_STAGES=$(PNR_SYN)/stages SYNTH_DEFINES='$(strip $(SYNTH_DEFINES) $(PNR_DEFINES))' || exit 1; \
	echo "synthesis $$(( $$(date +%s) - start )) s" > $(PNR_TIMES)

pnr-layout:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=<module>"; exit 1; }
	@test -f $(PNR_SYN)/$(UNIT).v || { echo "pnr: no netlist, run make pnr-synth UNIT=$(UNIT)"; exit 1; }
	rm -rf $(PNR_FLOW)
	mkdir -p $(PNR_FLOW)
	sed -i '/^layout /d' $(PNR_TIMES)
	start=$$(date +%s); \
	( cd $(PNR_FLOW) && $(PNR_FLOW_MAKE) finish ) > $(PNR_DIR)/layout.log 2>&1; \
	status=$$?; echo "layout $$(( $$(date +%s) - start )) s" >> $(PNR_TIMES); \
	if [ $$status -ne 0 ]; then tail -n 30 $(PNR_DIR)/layout.log; exit $$status; fi

pnr-report:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=<module>"; exit 1; }
	$(PYTHON) scripts/layout_report.py --run $(PNR_DIR) --top $(UNIT) \
	  > $(PNR_DIR)/summary.txt; status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# Reference from the same sources as synthesis, with the RAM
# macros as boxes, against the routed netlist without fill and tap cells
pnr-eq:
	@test -n "$(UNIT)" || { echo "pnr: give UNIT=<module>"; exit 1; }
	@test -f $(PNR_RESULTS)/6_final.v || { echo "pnr-eq: no routed netlist for $(UNIT)"; exit 1; }
	rm -rf $(PNR_EQ)
	mkdir -p $(PNR_EQ)/in
	gatesyn ref --top $(UNIT) $(addprefix --lib ,$(EQ_LIBS)) $(addprefix -D ,$(SYNTH_DEFINES) $(PNR_DEFINES)) \
	  --findings $(PNR_EQ)/in/findings.txt \
	  -o $(PNR_EQ)/in/ref.v $(PNR_SOURCES) \
	  > $(PNR_EQ)/ref.log 2>&1 || { tail -n 20 $(PNR_EQ)/ref.log; exit 1; }
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/routed.v
	cp -r $(PNR_SYN)/stages $(PNR_EQ)/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(foreach lib,$(EQ_LIBS),'$(lib)')))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "reset: {rst_ni: 0}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $(PNR_EQ)/job.yaml
	sed -i '/^equivalence /d' $(PNR_TIMES)
	start=$$(date +%s); \
	cd $$(realpath $(PNR_EQ)) && eqcheck --config job.yaml > run.log 2>&1; \
	status=$$?; echo "equivalence $$(( $$(date +%s) - start )) s, exit $$status" >> $(abspath $(PNR_TIMES)); \
	tail -n 5 run.log; \
	if [ $$status -ne 0 ]; then echo "pnr-eq: $(UNIT) not proved (exit $$status)"; exit 1; fi
	@echo "pnr-eq: $(UNIT) routed netlist equivalent to the RTL"

empty :=
space := $(empty) $(empty)
comma := ,

.DEFAULT_GOAL := $(pnr_saved_goal)
