# PROTOCOL MODELS
PROTOCOL_MODELS := $(sort $(wildcard dv/protocol/*.m))

model:
	@status=0; \
	for m in $(PROTOCOL_MODELS); do \
	  dv/protocol/run_model $$m $(BUILD)/model || status=1; \
	done; \
	exit $$status
