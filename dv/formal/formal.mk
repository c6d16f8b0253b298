# Formal proofs with SymbiYosys, one folder per proof under dv/formal
FORMAL_PROOFS ?= mapc_cas cfg_epoch

.PHONY: formal
formal:
	@status=0; for proof in $(FORMAL_PROOFS); do \
	  bash dv/formal/run_proof.sh $$proof $(BUILD)/formal || status=1; \
	done; exit $$status
