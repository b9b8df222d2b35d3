# Termination protocol model, run by make model outside CI

MODEL_SOURCE      := dv/protocol/chw_termination.m
MODEL_DIR         := build/model
MODEL_NAME        := chw_termination
MODEL_RUMUR       ?= rumur
MODEL_RUMUR_FLAGS ?= --deadlock-detection stuck --pack-state off --set-capacity 1000000000
MODEL_CC          ?= gcc
MODEL_CFLAGS      ?= -O2 -mcx16
MODEL_LDLIBS      ?= -lpthread
MODEL_TIME_LIMIT  ?= 300

# The verifier exits non-zero on any error, deadlock or cover not reached. We
# also require its closing summary, so a run cut short never reads as a pass.
.PHONY: model
model:
	@mkdir -p $(MODEL_DIR)
	$(MODEL_RUMUR) $(MODEL_RUMUR_FLAGS) --output $(MODEL_DIR)/$(MODEL_NAME).c $(MODEL_SOURCE)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$(MODEL_NAME) $(MODEL_DIR)/$(MODEL_NAME).c $(MODEL_LDLIBS)
	@start=$$(date +%s); \
	timeout $(MODEL_TIME_LIMIT) $(MODEL_DIR)/$(MODEL_NAME) > $(MODEL_DIR)/$(MODEL_NAME).log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -v '^[[:space:]]*thread [0-9]*:' $(MODEL_DIR)/$(MODEL_NAME).log | tail -n 30; \
	if [ $$status -eq 124 ]; then \
	  echo "FAIL model: no result within $(MODEL_TIME_LIMIT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ]; then \
	  echo "FAIL model: verifier exit status $$status, see $(MODEL_DIR)/$(MODEL_NAME).log"; exit 1; \
	fi; \
	if ! grep -q 'No error found' $(MODEL_DIR)/$(MODEL_NAME).log \
	   || grep -q 'not hit' $(MODEL_DIR)/$(MODEL_NAME).log \
	   || ! grep -Eq '[0-9]+ states, [0-9]+ rules fired' $(MODEL_DIR)/$(MODEL_NAME).log; then \
	  echo "FAIL model: incomplete or unclean exploration, see $(MODEL_DIR)/$(MODEL_NAME).log"; exit 1; \
	fi; \
	echo "PASS model: $$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' $(MODEL_DIR)/$(MODEL_NAME).log) in $$seconds s"
