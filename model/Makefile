BUILD ?= ../build/model
MODELS := protocol pipeline
RUMUR_FLAGS := --threads 2 --deadlock-detection stuck
MODEL_CFLAGS := -std=c11 -O2 -mcx16
MODEL_TIMEOUT ?= 600

.PHONY: model rumur $(MODELS)
.SECONDARY:

model: $(MODELS)

rumur:
	@command -v rumur >/dev/null || apt-get install -y rumur || \
		{ apt-get update && apt-get install -y rumur; }

$(BUILD)/iocb_%.c: iocb_%.m | rumur
	@mkdir -p $(BUILD)
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/iocb_%: $(BUILD)/iocb_%.c
	cc $(MODEL_CFLAGS) -o $@ $< -lpthread

# A verifier exits non-zero on a violated property, a deadlock or a cover
# that was never hit. The timeout turns a run that hangs into a failure.
$(MODELS): %: $(BUILD)/iocb_%
	@start=$$(date +%s); \
	if timeout $(MODEL_TIMEOUT) $< > $(BUILD)/$@.log 2>&1; then \
		echo "$@: $$(grep -o '[0-9]* states' $(BUILD)/$@.log | tail -n 1)," \
			"$$(( $$(date +%s) - start )) s, no error"; \
	else \
		sed -n '/error trace for/,+3p;/Status:/,$$p' $(BUILD)/$@.log; \
		echo "$@: FAILED, see $(BUILD)/$@.log"; \
		exit 1; \
	fi
