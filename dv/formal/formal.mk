# Proofs under SymbiYosys, included by the top Makefile

FORMAL_DIR   ?= $(BUILD)/formal
FORMAL_LIMIT ?= 900
FORMAL_JOBS  := fifo:flops_d3 fifo:flops_d4 fifo:ram_tiles fifo:ram_prove fifo:ram_d67 fifo:ram_d128 \
                tbl_port: sched:prove spec_buf:prove

.PHONY: formal

# Every job runs at once under a wall-clock limit, and only a PASS counts
formal:
	@mkdir -p $(FORMAL_DIR)
	@for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job#*:}; dir=$(abspath $(FORMAL_DIR))/$$file$${task:+_$$task}; \
	  (cd dv/formal && timeout $(FORMAL_LIMIT) sby -f -d $$dir $$file.sby $$task > $$dir.log 2>&1; \
	   echo $$? > $$dir.rc) & \
	done; wait; \
	status=0; passed=0; failed=0; for job in $(FORMAL_JOBS); do \
	  file=$${job%%:*}; task=$${job#*:}; dir=$(abspath $(FORMAL_DIR))/$$file$${task:+_$$task}; \
	  if [ "$$(cat $$dir.rc)" = 0 ] && grep -q "DONE (PASS" $$dir.log; then \
	    echo "pass  $$job"; passed=$$((passed + 1)); \
	  else echo "FAIL  $$job ($$dir.log)"; failed=$$((failed + 1)); status=1; fi; \
	done; echo "$$passed passed, $$failed failed"; exit $$status
