SBY ?= sby
FORMAL_DIR = $(BUILD)/formal
FORMAL_REACH = writeback_completion writeback_snoop_race dataless_grant clean_unique_lost \
  dirty_victim_writeback fill_error_with_waiter retry_then_credit
FORMAL_PROOFS ?= bank_bound bank_prove bank_bound_prove.closed bank_bound_prove.bound \
  $(addprefix bank_reach.,$(FORMAL_REACH)) snoop mshr wait_pool mem port_link quota

.PHONY: formal

# One line per proof. A proof that fails or ends undecided fails the target, a bounded proof
# gives the depth set in its .sby file, and a reach run gives the step of its trace.
formal:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	printf '%s\n' $(FORMAL_PROOFS) | \
	  SBY=$(SBY) xargs -P $(JOBS) -I{} sh formal/run_proof.sh {} $(FORMAL_DIR); \
	status=0; \
	for p in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_DIR)/$$p.result ]; then cat $(FORMAL_DIR)/$$p.result; \
	  else echo "formal $$p: ERROR (see $(FORMAL_DIR)/$$p.log)"; fi; \
	  grep -q ': PASS ' $(FORMAL_DIR)/$$p.result 2>/dev/null || status=1; \
	done; \
	echo "formal: $(words $(FORMAL_PROOFS)) proofs in $$(( $$(date +%s) - start )) s at JOBS=$(JOBS)"; \
	exit $$status
