formal:
	@echo "no proofs yet"; false
