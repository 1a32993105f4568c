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

# Connection tracker op pipeline
ct_small := KEYS=2 SLOTS=1 LIMIT=1
ct_shared_row := KEYS=2 SLOTS=2 LIMIT=2 IN_FLIGHT=3 QUEUE=4 CHECK_DRAIN=false
ct_stash := KEYS=3 SLOTS=1 LIMIT=3 IN_FLIGHT=2 QUEUE=3 STATES=1 LOOKUPS=false MAX_WALK=1 CHECK_DRAIN=false
ct_two_rows := ROWS=2 LAYOUT=1 START=1 KEYS=3 SLOTS=1 LIMIT=3 IN_FLIGHT=2 QUEUE=3 STATES=1 LOOKUPS=false DELETES=false CHECK_DRAIN=false
ct_stashed_walk := ROWS=2 LAYOUT=2 START=1 KEYS=4 SLOTS=1 LIMIT=4 IN_FLIGHT=2 QUEUE=3 STATES=1 LOOKUPS=false

model_source_conntrack := model/conntrack_pipeline.m
model_set_conntrack := $(ct_small)
model_expect_conntrack := pass

model_source_conntrack_shared_row := model/conntrack_pipeline.m
model_set_conntrack_shared_row := $(ct_shared_row)
model_expect_conntrack_shared_row := pass

model_source_conntrack_stash := model/conntrack_pipeline.m
model_set_conntrack_stash := $(ct_stash)
model_expect_conntrack_stash := pass

model_source_conntrack_two_rows := model/conntrack_pipeline.m
model_set_conntrack_two_rows := $(ct_two_rows)
model_expect_conntrack_two_rows := pass

model_source_conntrack_queue_at_merge := model/conntrack_pipeline.m
model_set_conntrack_queue_at_merge := $(ct_small) QUEUE_AT_MERGE=true
model_expect_conntrack_queue_at_merge := no lost or reordered state update

model_source_conntrack_decide_unforwarded := model/conntrack_pipeline.m
model_set_conntrack_decide_unforwarded := $(ct_small) DECIDE_UNFORWARDED=true
model_expect_conntrack_decide_unforwarded := no lost or reordered state update

model_source_conntrack_stash_unforwarded := model/conntrack_pipeline.m
model_set_conntrack_stash_unforwarded := $(ct_stash) STASH_UNFORWARDED=true
model_expect_conntrack_stash_unforwarded := no lost or reordered state update

model_source_conntrack_move_unchecked := model/conntrack_pipeline.m
model_set_conntrack_move_unchecked := $(ct_stashed_walk) MOVE_UNCHECKED=true
model_expect_conntrack_move_unchecked := no lost connection

model_source_conntrack_move_carries_dead := model/conntrack_pipeline.m
model_set_conntrack_move_carries_dead := $(ct_two_rows) MOVE_CARRIES_DEAD=true
model_expect_conntrack_move_carries_dead := a dead entry is removed within one scan pass

model_source_conntrack_create_beside_dead := model/conntrack_pipeline.m
model_set_conntrack_create_beside_dead := KEYS=2 SLOTS=1 LIMIT=2 CREATE_BESIDE_DEAD=true
model_expect_conntrack_create_beside_dead := at most one entry per key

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
	@$(call model_run,conntrack)
	@$(call model_run,conntrack_shared_row)
	@$(call model_run,conntrack_stash)
	@$(call model_run,conntrack_two_rows)
	@$(call model_run,conntrack_queue_at_merge)
	@$(call model_run,conntrack_decide_unforwarded)
	@$(call model_run,conntrack_stash_unforwarded)
	@$(call model_run,conntrack_move_unchecked)
	@$(call model_run,conntrack_move_carries_dead)
	@$(call model_run,conntrack_create_beside_dead)
