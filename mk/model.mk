MODEL_SAVED_GOAL := $(.DEFAULT_GOAL)

MODEL_DIR := dv/model
MODEL_BUILD := $(if $(BUILD),$(BUILD),build)/model
MODEL_TIMEOUT := 300
MODEL_RUMUR_FLAGS := --pack-state off --deadlock-detection stuck --colour off

# runs of the design, each a source model and the constants it overrides
MODEL_RUNS := messages_reclaim messages_families messages_transactions messages_direct pipeline \
  nodes_paths nodes_fence nodes_waiting_full nodes_reservations nodes_stage_full nodes_failures

MODEL_SOURCE_messages_reclaim := messages
MODEL_SET_messages_reclaim :=
MODEL_SOURCE_messages_families := messages
MODEL_SET_messages_families := LINE_COUNT=3 OUTSTANDING_LIMIT=1 HOST_ROUTES_V4=true \
  HOST_NEXT_HOPS=false LOOKUP_V4=true STOPPING_TRAFFIC=false
MODEL_SOURCE_messages_transactions := messages
MODEL_SET_messages_transactions := LINE_COUNT=3 COMMAND_LIMIT=8 HOST_TRANSACTIONS=true \
  STOPPING_TRAFFIC=false
MODEL_SOURCE_messages_direct := messages
MODEL_SET_messages_direct := VRF_COUNT=2 LINE_COUNT=1 HOST_ROUTES_V4=true HOST_ROUTES_V6=false \
  HOST_NEXT_HOPS=false HOST_CONFIGURE=true LOOKUP_V4=true LOOKUP_V6=false STOPPING_TRAFFIC=false
MODEL_SOURCE_pipeline := pipeline
MODEL_SET_pipeline :=
MODEL_SOURCE_nodes_paths := nodes
MODEL_SET_nodes_paths :=
MODEL_SOURCE_nodes_fence := nodes
MODEL_SET_nodes_fence := HOST_SHORT=false HOST_HEADER=false HOST_TRANSACTIONS=true
MODEL_SOURCE_nodes_waiting_full := nodes
MODEL_SET_nodes_waiting_full := WAIT_ENTRIES=1
MODEL_SOURCE_nodes_reservations := nodes
MODEL_SET_nodes_reservations := HOST_CHILD_1=false RESERVATIONS=true OUTSTANDING_LIMIT=2
MODEL_SOURCE_nodes_stage_full := nodes
MODEL_SET_nodes_stage_full := $(MODEL_SET_nodes_reservations) POOL_STAGE_1=2 RESERVE_STAGE_1=0 \
  POOL_STAGE_2=2 RESERVE_STAGE_2=0
MODEL_SOURCE_nodes_failures := nodes
MODEL_SET_nodes_failures := HOST_HEADER=false HOST_CHILD_1=false RESERVATIONS=true \
  HOST_REPEATS=true PUBLISHER_REFUSES=true OUTSTANDING_LIMIT=2

# variants, each without one rule of the design and with the result it must give
MODEL_VARIANTS := messages_tag_compare messages_tag_compare_stopping messages_barrier_early \
  messages_release_early messages_lock_unordered messages_one_family messages_begin_early \
  messages_chain_none messages_direct_early pipeline_wrap pipeline_recirculation pipeline_release \
  nodes_header_target_first nodes_header_unlocked nodes_no_reread nodes_release_early \
  nodes_head_passes nodes_no_wake nodes_grant_held nodes_done_unordered nodes_no_fence \
  nodes_lock_then_reserve nodes_reserve_behind_place nodes_no_owner nodes_retries_unordered \
  nodes_no_reserve nodes_root_unreserved nodes_supply_unspent nodes_failed_early \
  nodes_sub_record_freed

MODEL_SOURCE_messages_tag_compare := messages
MODEL_SET_messages_tag_compare := SAFE_POINTER=false STOPPING_TRAFFIC=false
MODEL_EXPECT_messages_tag_compare := liveness property "every command completes" violated

MODEL_SOURCE_messages_tag_compare_stopping := messages
MODEL_SET_messages_tag_compare_stopping := SAFE_POINTER=false CONTINUOUS_TRAFFIC=false
MODEL_EXPECT_messages_tag_compare_stopping := No error found

MODEL_SOURCE_messages_barrier_early := messages
MODEL_SET_messages_barrier_early := BARRIER_DRAIN=false
MODEL_EXPECT_messages_barrier_early := next hop rewritten before a lookup of its old route read it

MODEL_SOURCE_messages_release_early := messages
MODEL_SET_messages_release_early := RELEASE_AFTER_WRITE=false
MODEL_EXPECT_messages_release_early := flip published a node line before it was written

MODEL_SOURCE_messages_lock_unordered := messages
MODEL_SET_messages_lock_unordered := LOCK_IN_ORDER=false
MODEL_EXPECT_messages_lock_unordered := changes under one /16 completed out of command order

MODEL_SOURCE_messages_one_family := messages
MODEL_SET_messages_one_family := $(MODEL_SET_messages_families) BOTH_FAMILIES=false
MODEL_EXPECT_messages_one_family := a lookup read an older version after a newer one

MODEL_SOURCE_messages_begin_early := messages
MODEL_SET_messages_begin_early := $(MODEL_SET_messages_transactions) BEGIN_WAITS=false
MODEL_EXPECT_messages_begin_early := a change outside a transaction completed before it was published

MODEL_SOURCE_messages_chain_none := messages
MODEL_SET_messages_chain_none := $(MODEL_SET_messages_transactions) TRANSACTION_CHAIN=false
MODEL_EXPECT_messages_chain_none := allocated plus free plus deferred equals capacity

MODEL_SOURCE_messages_direct_early := messages
MODEL_SET_messages_direct_early := $(MODEL_SET_messages_direct) DIRECT_HOLD=false
MODEL_EXPECT_messages_direct_early := drain wrote a direct root owned by another vrf

MODEL_SOURCE_pipeline_wrap := pipeline
MODEL_SET_pipeline_wrap := ADVANCE_INTO_FREE_EPOCH=false
MODEL_EXPECT_pipeline_wrap := lookup read a line of another version

MODEL_SOURCE_pipeline_recirculation := pipeline
MODEL_SET_pipeline_recirculation := COUNT_THROUGH_RECIRCULATION=false
MODEL_EXPECT_pipeline_recirculation := line rewritten while a lookup or the live root can read it

MODEL_SOURCE_pipeline_release := pipeline
MODEL_SET_pipeline_release := RELEASE_AFTER_WRITE=false
MODEL_EXPECT_pipeline_release := line rewritten while a lookup or the live root can read it

MODEL_SOURCE_nodes_header_target_first := nodes
MODEL_SET_nodes_header_target_first := CHILD_LOCK_FIRST=false
MODEL_EXPECT_nodes_header_target_first := deadlock

MODEL_SOURCE_nodes_header_unlocked := nodes
MODEL_SET_nodes_header_unlocked := HEADER_LOCKS_CHILD=false
MODEL_EXPECT_nodes_header_unlocked := changes of one node completed out of command order

MODEL_SOURCE_nodes_no_reread := nodes
MODEL_SET_nodes_no_reread := REREAD_AFTER_LOCK=false
MODEL_EXPECT_nodes_no_reread := a change put back an old version of another change

MODEL_SOURCE_nodes_release_early := nodes
MODEL_SET_nodes_release_early := RELEASE_AFTER_RECORDS=false
MODEL_EXPECT_nodes_release_early := a change put back an old version of another change

MODEL_SOURCE_nodes_head_passes := nodes
MODEL_SET_nodes_head_passes := HEAD_CHECKS_WAITING=false
MODEL_EXPECT_nodes_head_passes := changes of one node completed out of command order

MODEL_SOURCE_nodes_no_wake := nodes
MODEL_SET_nodes_no_wake := WAKE_ON_RELEASE=false
MODEL_EXPECT_nodes_no_wake := deadlock

MODEL_SOURCE_nodes_grant_held := nodes
MODEL_SET_nodes_grant_held := GRANT_CHECKS_HOLDER=false
MODEL_EXPECT_nodes_grant_held := a node lock has at most one holder

MODEL_SOURCE_nodes_done_unordered := nodes
MODEL_SET_nodes_done_unordered := DONE_IN_ACCEPT_ORDER=false
MODEL_EXPECT_nodes_done_unordered := changes of one node completed out of command order

MODEL_SOURCE_nodes_no_fence := nodes
MODEL_SET_nodes_no_fence := $(MODEL_SET_nodes_fence) FENCES=false
MODEL_EXPECT_nodes_no_fence := a change inside a transaction was published before its commit

MODEL_SOURCE_nodes_lock_then_reserve := nodes
MODEL_SET_nodes_lock_then_reserve := $(MODEL_SET_nodes_stage_full) RESERVE_BEFORE_LOCK=false
MODEL_EXPECT_nodes_lock_then_reserve := deadlock

MODEL_SOURCE_nodes_reserve_behind_place := nodes
MODEL_SET_nodes_reserve_behind_place := $(MODEL_SET_nodes_stage_full) ISSUE_WHEN_FIRST=false
MODEL_EXPECT_nodes_reserve_behind_place := deadlock

MODEL_SOURCE_nodes_no_owner := nodes
MODEL_SET_nodes_no_owner := $(MODEL_SET_nodes_reservations) OWNER_RULE=false
MODEL_EXPECT_nodes_no_owner := a waiting reservation was overtaken by more changes than there are

MODEL_SOURCE_nodes_retries_unordered := nodes
MODEL_SET_nodes_retries_unordered := $(MODEL_SET_nodes_reservations) RETRIES_FIRST=false
MODEL_EXPECT_nodes_retries_unordered := a waiting reservation was overtaken by more changes than

MODEL_SOURCE_nodes_no_reserve := nodes
MODEL_SET_nodes_no_reserve := $(MODEL_SET_nodes_reservations) POOL_STAGE_1=1 RESERVE_STAGE_1=0
MODEL_EXPECT_nodes_no_reserve := deadlock

MODEL_SOURCE_nodes_root_unreserved := nodes
MODEL_SET_nodes_root_unreserved := $(MODEL_SET_nodes_reservations) ROOT_SHARE=false POOL_ROOT=3 \
  RESERVE_ROOT=0
MODEL_EXPECT_nodes_root_unreserved := no lock is held while the publisher waits for root units

MODEL_SOURCE_nodes_supply_unspent := nodes
MODEL_SET_nodes_supply_unspent := $(MODEL_SET_nodes_reservations) SUPPLY_COUNTS_SPENT=false
MODEL_EXPECT_nodes_supply_unspent := a change whose growth fits failed with CAPACITY

MODEL_SOURCE_nodes_failed_early := nodes
MODEL_SET_nodes_failed_early := $(MODEL_SET_nodes_failures) FAILED_IN_DONE_ORDER=false
MODEL_EXPECT_nodes_failed_early := changes of one node completed out of command order

MODEL_SOURCE_nodes_sub_record_freed := nodes
MODEL_SET_nodes_sub_record_freed := $(MODEL_SET_nodes_failures) SUB_RECORD_OFF_CREATED=false
MODEL_EXPECT_nodes_sub_record_freed := a linked /8 sub-record is allocated

.PHONY: model model-variants

$(MODEL_BUILD):
	mkdir -p $@

# a copy of the source with the run's constants, each of which must exist, then the verifier
define model_build
$(MODEL_BUILD)/$(1).m: $(MODEL_DIR)/$(MODEL_SOURCE_$(1)).m mk/model.mk | $(MODEL_BUILD)
	cp $$< $$@.tmp
	for setting in $(MODEL_SET_$(1)); do \
	  name=$$$${setting%%=*}; value=$$$${setting#*=}; \
	  grep -q "^  $$$$name : " $$@.tmp || { echo "$(1): no constant $$$$name"; exit 1; }; \
	  sed -i "s/^  $$$$name : .*;/  $$$$name : $$$$value;/" $$@.tmp; \
	done
	mv $$@.tmp $$@

$(MODEL_BUILD)/$(1).c: $(MODEL_BUILD)/$(1).m
	rumur --threads $(2) $(MODEL_RUMUR_FLAGS) --output $$@ $$<

$(MODEL_BUILD)/$(1): $(MODEL_BUILD)/$(1).c
	cd $(MODEL_BUILD) && cc -O2 -mcx16 -o $(1) $(1).c -lpthread
endef

# variants run on one thread so that the first error found is always the same
$(foreach run,$(MODEL_RUNS),$(eval $(call model_build,$(run),2)))
$(foreach run,$(MODEL_VARIANTS),$(eval $(call model_build,$(run),1)))

define model_run
start=$$(date +%s); \
timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; code=$$?; \
seconds=$$(( $$(date +%s) - start )); \
states=$$(grep -o "[0-9]* states, [0-9]* rules fired" $(MODEL_BUILD)/$(1).log | tail -n 1); \
if [ $$code -eq 0 ] && grep -q "No error found" $(MODEL_BUILD)/$(1).log; then \
  echo "$(1): passed, $$states, $$seconds s"; \
else \
  echo "$(1): FAILED (exit $$code after $$seconds s), see $(MODEL_BUILD)/$(1).log"; status=1; \
fi
endef

define model_variant
timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; \
if grep -qF '$(MODEL_EXPECT_$(1))' $(MODEL_BUILD)/$(1).log; then \
  echo '$(1): $(MODEL_EXPECT_$(1)), as expected'; \
else \
  echo "$(1): FAILED, see $(MODEL_BUILD)/$(1).log"; status=1; \
fi
endef

# the models run one after another, each on two threads
model: $(addprefix $(MODEL_BUILD)/,$(MODEL_RUNS))
	@status=0; $(foreach run,$(MODEL_RUNS),$(call model_run,$(run));) exit $$status

model-variants: $(addprefix $(MODEL_BUILD)/,$(MODEL_VARIANTS))
	@status=0; $(foreach run,$(MODEL_VARIANTS),$(call model_variant,$(run));) exit $$status

.DEFAULT_GOAL := $(MODEL_SAVED_GOAL)
