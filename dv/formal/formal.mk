# Formal proofs with SymbiYosys, one folder per proof under dv/formal
FORMAL_PROOFS ?= mapc_cas cfg_epoch cmd_order id_owner victim_bound

# The proofs are independent and each runs on one core, so they run side by side on $(JOBS) cores,
# the longest first; each prints its own result line when it ends.
.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_PROOFS) | \
	  xargs -P $(JOBS) -I{} sh -c 'bash dv/formal/run_proof.sh {} $(BUILD)/formal > $(BUILD)/formal/{}.out 2>&1; \
	    rc=$$?; cat $(BUILD)/formal/{}.out; exit $$rc'
