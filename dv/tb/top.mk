top:
	@echo "no top-level tests yet"; false
