# MODEL CHECKING
# Each run copies its model into MODEL_BUILD, sets its constants, builds the
# verifier and runs it. A run passes only with "No error found" in its log.
# A run of a deliberately broken variant passes only when the verifier
# reports the expected property, which is why those runs use one thread: the
# search is then breadth first and the counterexample is the shortest one.

MODEL_BUILD ?= build/model
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16

model_source_protocol := model/update_protocol.m
model_expect_protocol := pass

model_source_protocol_poll_pending := model/update_protocol.m
model_set_protocol_poll_pending := POLL_PENDING=true
model_expect_protocol_poll_pending := an in-flight key never reaches a free row

model_source_pipeline := model/pipeline.m
model_expect_pipeline := pass

model_source_pipeline_three_keys := model/pipeline.m
model_set_pipeline_three_keys := KEYS=3 CHECK_DRAIN=false
model_expect_pipeline_three_keys := pass

model_source_pipeline_pass_after_fence := model/pipeline.m
model_set_pipeline_pass_after_fence := PASS_AFTER_FENCE=true
model_expect_pipeline_pass_after_fence := pass

model_source_pipeline_fence_early := model/pipeline.m
model_set_pipeline_fence_early := FENCE_EARLY=true
model_expect_pipeline_fence_early := a key never has a released or foreign row left to read

model_source_pipeline_count_lag := model/pipeline.m
model_set_pipeline_count_lag := COUNT_LAG=true
model_expect_pipeline_count_lag := fence completes before an earlier first pass of its tenant finished

model_source_pipeline_inplace_chained := model/pipeline.m
model_set_pipeline_inplace_chained := INPLACE_CHAINED=true
model_expect_pipeline_inplace_chained := row rewritten while a chained key still has to read it

model_source_pipeline_poll_pending := model/pipeline.m
model_set_pipeline_poll_pending := POLL_PENDING=true
model_expect_pipeline_poll_pending := software and the engine agree on the active epoch when software is quiet

# $(call model_run,RUN)
define model_run
set -e; \
run=$(1); \
out=$(MODEL_BUILD)/$$run; \
cp $(model_source_$(1)) $$out.m; \
for setting in $(model_set_$(1)); do \
  name=$${setting%%=*}; value=$${setting#*=}; \
  sed -i "s/^\( *$$name:\) *[^;]*;/\1 $$value;/" $$out.m; \
  grep -q "^ *$$name: $$value;" $$out.m || { echo "model $$run: no constant $$name in $(model_source_$(1))" >&2; exit 1; }; \
done; \
$(RUMUR) --quiet $(if $(filter pass,$(model_expect_$(1))),,--threads 1) $$out.m --output $$out.c; \
$(MODEL_CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread; \
start=$$(date +%s); \
status=0; timeout $(MODEL_TIMEOUT) $$out > $$out.log 2>&1 || status=$$?; \
seconds=$$(( $$(date +%s) - start )); \
explored=$$(grep -a -o '[0-9]* states, [0-9]* rules fired' $$out.log | tail -n 1); \
if [ $$status -eq 124 ]; then \
  echo "model $$run: FAILED, time-out after $(MODEL_TIMEOUT) s" >&2; exit 1; \
fi; \
if [ "$(model_expect_$(1))" = pass ]; then \
  if [ $$status -ne 0 ] || ! grep -aq 'No error found' $$out.log; then \
    echo "model $$run: FAILED, see $$out.log" >&2; exit 1; \
  fi; \
  echo "model $$run: no error found, $$explored, $$seconds s"; \
else \
  if [ $$status -eq 0 ] || grep -aq 'No error found' $$out.log \
     || ! grep -aqF '$(model_expect_$(1))' $$out.log; then \
    echo "model $$run: FAILED, expected a counterexample to \"$(model_expect_$(1))\", see $$out.log" >&2; exit 1; \
  fi; \
  echo "model $$run: counterexample as expected ($(model_expect_$(1))), $$explored, $$seconds s"; \
fi
endef

.PHONY: model model-tool

model-tool:
	@command -v $(RUMUR) >/dev/null 2>&1 || apt-get install -y rumur || { apt-get update && apt-get install -y rumur; }
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: $(RUMUR) is missing and could not be installed" >&2; exit 1; }

# Runs go one after another because every verifier uses all cores
model: model-tool
	@mkdir -p $(MODEL_BUILD)
	@$(call model_run,protocol)
	@$(call model_run,protocol_poll_pending)
	@$(call model_run,pipeline)
	@$(call model_run,pipeline_three_keys)
	@$(call model_run,pipeline_pass_after_fence)
	@$(call model_run,pipeline_fence_early)
	@$(call model_run,pipeline_count_lag)
	@$(call model_run,pipeline_inplace_chained)
	@$(call model_run,pipeline_poll_pending)
