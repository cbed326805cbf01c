SBY ?= sby
FORMAL_DIR = $(BUILD)/formal
FORMAL_PROOFS ?= bank_bound bank snoop mshr wait_pool mem port_link quota

.PHONY: formal

# One line per proof. A proof that fails or ends undecided fails the target, and a bounded
# proof gives the depth set in its .sby file.
formal:
	@mkdir -p $(FORMAL_DIR)
	@printf '%s\n' $(FORMAL_PROOFS) | \
	  SBY=$(SBY) xargs -P $(JOBS) -I{} sh formal/run_proof.sh {} $(FORMAL_DIR)
	@status=0; \
	for p in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_DIR)/$$p.result ]; then cat $(FORMAL_DIR)/$$p.result; \
	  else echo "formal $$p: ERROR (see $(FORMAL_DIR)/$$p.log)"; fi; \
	  grep -q ': PASS ' $(FORMAL_DIR)/$$p.result 2>/dev/null || status=1; \
	done; \
	exit $$status
