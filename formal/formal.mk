# Proofs of make formal. Each entry is a SymbiYosys file and its tasks; every task must end in
# PASS, so a failed or undecided proof fails the target.
FORMAL_PROOFS := tx_sched/tx_sched.sby:lost,overdraw,progress,fence,reach,reach_fence
FORMAL_PROOFS += rx_buf/rx_buf.sby:safe,credit,traffic,reach
FORMAL_BUILD = $(BUILD)/formal

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; tasks=$$(echo $${proof#*:} | tr ',' ' '); \
	  name=$$(basename $$file .sby); \
	  echo "formal $$file ($$tasks)"; \
	  (cd formal/$$(dirname $$file) && sby -f --prefix $(abspath $(FORMAL_BUILD))/$$name \
	    $$(basename $$file) $$tasks) > $(FORMAL_BUILD)/$$name.log 2>&1 || \
	    { grep -h "DONE\|summary" $(FORMAL_BUILD)/$$name.log; failed=1; }; \
	  grep -h "DONE" $(FORMAL_BUILD)/$$name.log; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: $(words $(FORMAL_PROOFS)) proof files passed"
