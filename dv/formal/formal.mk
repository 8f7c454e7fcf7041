# SymbiYosys proofs at small sizes, run from the repository root.

.PHONY: formal-proofs

formal-proofs:
	BUILD=$(BUILD) dv/formal/run_formal.sh
