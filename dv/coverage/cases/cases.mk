# Stand-alone Verilator cases behind the assertion and random-start fixes

CASE_DIR ?= build/coverage/cases
CASE_SRC := dv/coverage/cases
CASE_VLT := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique

.PHONY: cases

# Verilator makes only the last folder of -Mdir
cases:
	mkdir -p $(CASE_DIR)
	$(CASE_VLT) --top-module tb_past_in_generate $(CASE_SRC)/past_in_generate.sv \
	  -Mdir $(CASE_DIR)/past -o Vcase
	-$(CASE_DIR)/past/Vcase +verilator+error+limit+100
	$(CASE_VLT) --top-module tb_reset_at_time_zero $(CASE_SRC)/reset_at_time_zero.sv \
	  -Mdir $(CASE_DIR)/reset -o Vcase
	for seed in 1 2 3 4 5 6 7 8; do \
	  $(CASE_DIR)/reset/Vcase +verilator+rand+reset+2 +verilator+seed+$$seed | grep first; done
	$(CASE_VLT) --top-module tb_reset_at_time_zero $(CASE_SRC)/reset_at_time_zero.sv +define+LATER \
	  -Mdir $(CASE_DIR)/reset_later -o Vcase
	for seed in 1 2 3 4 5 6 7 8; do \
	  $(CASE_DIR)/reset_later/Vcase +verilator+rand+reset+2 +verilator+seed+$$seed | grep first; done
