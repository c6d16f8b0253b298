# Equivalence proofs of the mutants that no test can kill
MUTANT_EQV_IDS := 11 16

.PHONY: mutants-eqv
mutants-eqv:
	bash dv/mutants/eqv/run.sh $(MUTANT_EQV_IDS)
