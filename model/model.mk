# Murphi models, run outside CI: rumur generates C that is built with -O2 -mcx16
MODELS := link flit_tx
MODEL_TIMEOUT ?= 300

.PHONY: model
model: $(addprefix model-,$(MODELS))

model-%:
	@mkdir -p $(BUILD)/model
	rumur model/$*.m --output $(BUILD)/model/$*.c
	$(CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* > $(BUILD)/model/$*.out 2>&1; \
	  status=$$?; tail -4 $(BUILD)/model/$*.out; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/model/$*.out; then \
	    echo "model $* FAILED (exit $$status, log $(BUILD)/model/$*.out)"; exit 1; fi
