# PROTOCOL MODELS

MODEL_BUILD = $(BUILD)/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
RUMUR_FLAGS = --threads $(MODEL_THREADS) --value-type int32_t --deadlock-detection stuck

# Each run is one model at one size, set by rewriting constant lines of the model into the
# build folder, so the committed model keeps its largest constants.
model_size = -e 's/^\(  $(1):\) *[0-9a-z]*;/\1 $(2);/'

MODEL_RUNS := messages_transmit messages_receive messages_lifecycle messages_drain \
  pipeline_transmit pipeline_receive pipeline_retransmit pipeline_lifecycle \
  pipeline_lifecycle_receive

messages_transmit_SOURCE := model/oe/oe_messages.m
messages_transmit_SIZE := $(call model_size,PEER_BYTES,0) $(call model_size,RST_BUDGET,0)
messages_receive_SOURCE := model/oe/oe_messages.m
messages_receive_SIZE := $(call model_size,MSGS,1)
pipeline_transmit_SOURCE := model/oe/oe_pipeline.m
pipeline_transmit_SIZE := $(call model_size,PEER_BYTES,0)
pipeline_receive_SOURCE := model/oe/oe_pipeline.m
pipeline_receive_SIZE := $(call model_size,MSGS,2) $(call model_size,PEER_BYTES,1)
messages_lifecycle_SOURCE := model/oe/oe_messages.m
messages_lifecycle_SIZE := $(call model_size,MSGS,2) $(call model_size,PEER_BYTES,0) \
  $(call model_size,DRAINS,1) $(call model_size,ABORTS,1) $(call model_size,REOPENS,1)
messages_drain_SOURCE := model/oe/oe_messages.m
messages_drain_SIZE := $(call model_size,MSGS,1) $(call model_size,PEER_BYTES,1) \
  $(call model_size,RST_BUDGET,0) $(call model_size,DRAINS,1) $(call model_size,ABORTS,1) \
  $(call model_size,REOPENS,1)
pipeline_retransmit_SOURCE := model/oe/oe_pipeline.m
pipeline_retransmit_SIZE := $(call model_size,MSGS,2) $(call model_size,PEER_BYTES,0) \
  $(call model_size,RETRANSMIT,true)
pipeline_lifecycle_SOURCE := model/oe/oe_pipeline.m
pipeline_lifecycle_SIZE := $(call model_size,MSGS,2) $(call model_size,PEER_BYTES,0) \
  $(call model_size,CLOSES,1) $(call model_size,REOPENS,1) $(call model_size,RETRANSMIT,true) \
  $(call model_size,EXPIRIES,1) $(call model_size,LOSSES,0)
pipeline_lifecycle_receive_SOURCE := model/oe/oe_pipeline.m
pipeline_lifecycle_receive_SIZE := $(call model_size,MSGS,1) $(call model_size,PEER_BYTES,1) \
  $(call model_size,CLOSES,1) $(call model_size,REOPENS,1) $(call model_size,RETRANSMIT,true) \
  $(call model_size,EXPIRIES,1)

.PHONY: model model-tools $(addprefix model-,$(MODEL_RUNS))

model: $(addprefix model-,$(MODEL_RUNS))

model-tools:
	@command -v rumur >/dev/null || apt-get install -y rumur || (apt-get update && apt-get install -y rumur)

define model_build
$(MODEL_BUILD)/$(1).m: $$($(1)_SOURCE) model/model.mk | model-tools
	mkdir -p $(MODEL_BUILD)
	sed $$($(1)_SIZE) $$< > $$@

$(MODEL_BUILD)/$(1): $(MODEL_BUILD)/$(1).m
	rumur $$(RUMUR_FLAGS) --output $$@.c $$<
	cc -O2 -mcx16 -o $$@ $$@.c -lpthread
endef

$(foreach run,$(MODEL_RUNS),$(eval $(call model_build,$(run))))

# The verifier exits non-zero on an error, and timeout gives 124 past the limit.
$(addprefix model-,$(MODEL_RUNS)): model-%: $(MODEL_BUILD)/%
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $< > $<.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	sed -n '/error trace for the error/,/^$$/p' $<.log | head -n 4; \
	counts=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $<.log | tr -s ' \t' ' '); \
	if [ $$status -eq 0 ] && grep -q 'No error found' $<.log; then \
	  echo "$*: pass,$$counts (wall $$seconds s)"; \
	else \
	  echo "$*: FAIL (exit $$status),$$counts (wall $$seconds s), log in $<.log"; exit 1; \
	fi
