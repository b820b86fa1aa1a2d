model:
	@echo "no models yet"; false
