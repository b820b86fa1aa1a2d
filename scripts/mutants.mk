mutants:
	@echo "no mutant table yet"; false
