synth:
	@echo "no synthesis set-up yet"; false
