# Synthesis at the slow ASAP7 corner with gatesyn, included by the top Makefile

synth_saved_goal := $(.DEFAULT_GOAL)

PYTHON        ?= python3
SYNTH_DIR     ?= $(or $(BUILD),build)/syn
SYNTH_THREADS ?= $(shell nproc)
SYNTH_SDC     ?= syn/constraints.sdc
SYNTH_TCL     := tools/synth.tcl
SYNTH_DEFINES ?=
SYNTH_STAGES  ?=

# Slow-corner RVT cells and every RAM macro of the platform
SYNTH_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS       = $(addprefix $(SYNTH_LIB_DIR)/,\
                     asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                     asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                     asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                     asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                     asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(SYNTH_LIB_DIR)/fakeram*.lib $(SYNTH_LIB_DIR)/fakeregfile*.lib))
SYNTH_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# A unit takes the package, the common cells and the list that holds its file;
# the adaptive engine's lists bring their own package
UNIT_F ?= $(firstword $(shell grep -lE 'rtl/(units|apc)/$(UNIT)\.sv' rtl/units/*.f rtl/apc/*.f 2>/dev/null))

# Run one top: $(1) module, $(2) sources and file lists
define synth_run
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYNTH_MACRO_LIBS)" || { echo "synth: no macro Liberty files in $(SYNTH_LIB_DIR)"; exit 1; }
	@for lib in $(SYNTH_LIBS); do test -f $$lib || { echo "synth: $$lib is missing"; exit 1; }; done
	rm -rf $(SYNTH_DIR)/$(1)
	mkdir -p $(SYNTH_DIR)/$(1)
	SYNTH_TOP='$(1)' SYNTH_OUT='$(SYNTH_DIR)/$(1)' SYNTH_SOURCES='$(2)' \
	SYNTH_SDC='$(SYNTH_SDC)' SYNTH_THREADS='$(SYNTH_THREADS)' \
	SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_DEFINES='$(SYNTH_DEFINES)' \
	SYNTH_STAGES='$(SYNTH_STAGES)' \
	gatesyn $(SYNTH_TCL) > $(SYNTH_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/$(1)/synth.log; exit 1; }
	grep -h 'FLOW-04[0-2]' $(SYNTH_DIR)/$(1)/synth.log || true
	$(PYTHON) scripts/timing_report.py --dir $(SYNTH_DIR)/$(1) --top $(1) \
	  $(addprefix --macro-lib ,$(SYNTH_MACRO_LIBS)) > $(SYNTH_DIR)/$(1)/summary.txt; \
	  status=$$?; cat $(SYNTH_DIR)/$(1)/summary.txt; exit $$status
endef

.PHONY: synth synth-unit

synth:
	$(call synth_run,fbk_top,rtl/fbk.f)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	@test -n "$(UNIT_F)" || { echo "synth-unit: no list in rtl/units or rtl/apc names $(UNIT).sv"; exit 1; }
	$(call synth_run,$(UNIT),rtl/fbk_pkg.sv rtl/common/common.f $(UNIT_F))

.DEFAULT_GOAL := $(synth_saved_goal)
