MODEL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD_DIR ?= $(abspath $(MODEL_DIR)/../../build/model)

RUMUR ?= rumur
CC ?= gcc
CFLAGS ?= -O2 -mcx16
THREADS ?= 1
TIME_LIMIT ?= 300
# raised on a machine loaded past three checks per processor
WALL_FACTOR ?= 3
MEMORY_LIMIT_MB ?= 4096
CHECK_TIME ?= /usr/bin/time -f "processor time %U s user, %S s system"
RUMUR_FLAGS ?= --threads $(THREADS) --deadlock-detection stuck --pack-state off

# one verifier compiles while the previous one checks, and the locks keep it at that with any -j
JOBS ?= 2
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
COMPILE_LOCK = flock $(BUILD_DIR)/.compile.lock
CHECK_LOCK = flock $(BUILD_DIR)/.check.lock

COVER_TAGS := miss lines departure buffer parity migration nack move victim spill slots maint cancel \
  unlock busy drain repair forward overlap channel

# message model runs: constant settings and the cover tags that the run must reach
coherence_SET := LINES=1 LINE1_IN_YARD=false MIGRATIONS=0 PARITY_ERRORS=0 REQUESTS=0 \
  FILL_ANY_BANK=true CORE_WAITS=true
coherence_COVER := miss forward channel
lines_SET := MIGRATIONS=0 PARITY_ERRORS=0 REQUESTS=3
lines_COVER := miss lines
evictions_SET := LINE1_IN_YARD=false MIGRATIONS=0 PARITY_ERRORS=0 REQUESTS=3 OPEN_REQUESTS=1 \
  FILL_ANY_BANK=true
evictions_COVER := miss departure buffer forward overlap
displaced_SET := PRELOAD=true LINE0_START_IN_YARD=true MIGRATIONS=0 PARITY_ERRORS=1 REQUESTS=3 \
  OPEN_REQUESTS=1 LAST_CORE_READS=true
displaced_COVER := miss departure
parity_SET := LINES=1 LINE1_IN_YARD=false MIGRATIONS=0 REQUESTS=4 LAST_CORE_READS=true CORE_WAITS=true
parity_COVER := miss departure parity channel
migration_SET := LINES=1 LINE1_IN_YARD=false PARITY_ERRORS=0 REQUESTS=3 LAST_CORE_READS=true
migration_COVER := miss migration nack move unlock
swap_SET := PRELOAD=true PARITY_ERRORS=0 REQUESTS=2 LAST_CORE_READS=true
swap_COVER := migration spill busy
victim_SET := PRELOAD=true LINE1_IN_YARD=false PARITY_ERRORS=0 REQUESTS=2 LAST_CORE_READS=true
victim_COVER := miss victim
slots_SET := PRELOAD=true SLOTS=2 MIGRATIONS=2 PARITY_ERRORS=0 REQUESTS=1 LAST_CORE_READS=true
slots_COVER := migration slots
maint_SET := LINES=1 PRELOAD=true LINE0_START_IN_YARD=true MIGRATIONS=0 PARITY_ERRORS=0 MAINTS=1 \
  REQUESTS=3
maint_COVER := maint departure
cancel_SET := LINES=1 LINE1_IN_YARD=false PARITY_ERRORS=0 MAINTS=1 REQUESTS=2 LAST_CORE_READS=true
cancel_COVER := migration cancel
maint_victim_SET := PRELOAD=true LINE1_IN_YARD=false PARITY_ERRORS=0 MIGRATIONS=0 MAINTS=1 REQUESTS=2
maint_victim_COVER := miss maint drain
repair_SET := LINES=1 LINE1_IN_YARD=false MIGRATIONS=0 REQUESTS=3 EMPTY_FAULTS=true \
  LAST_CORE_READS=true
repair_COVER := miss repair
repair_move_SET := LINES=1 LINE1_IN_YARD=false REQUESTS=2 VALID_FAULTS=false EMPTY_FAULTS=true \
  LAST_CORE_READS=true
repair_move_COVER := migration repair
MESSAGE_RUNS := coherence lines evictions displaced parity migration swap victim slots maint cancel \
  maint_victim repair repair_move

# the locator checks of a reported victim are removed; the bank rules alone must still hold
unchecked_SET := $(victim_SET) FIX_VICTIM_CHECK=false
unchecked_COVER := miss

# each replaced rule must fail in the run named after it
fill_id_SET := $(evictions_SET) FIX_FILL_ID=false
victim_fence_SET := PRELOAD=true LINE0_START_IN_YARD=true MIGRATIONS=0 PARITY_ERRORS=0 REQUESTS=3 \
  OPEN_REQUESTS=1 FIX_VICTIM_FENCE=false
parity_fence_SET := $(displaced_SET) FIX_PARITY_FENCE=false
inv_ordered_SET := $(parity_SET) FIX_INV_ORDERED=false
wb_credit_SET := $(evictions_SET) WB_DEPTH=1 FIX_WB_CREDIT=false
migration_fence_SET := $(migration_SET) FIX_MIGRATION_FENCE=false
release_SET := $(migration_SET) FIX_RELEASE=false
park_SET := $(victim_SET) FIX_PARK=false
pulled_data_SET := $(parity_SET) FIX_PULLED_DATA=false
parity_wait_SET := $(parity_SET) FIX_PARITY_WAIT=false
wb_reserve_SET := $(displaced_SET) WB_DEPTH=1 FIX_WB_RESERVE=false
victim_nack_SET := $(slots_SET) FIX_VICTIM_NACK=false
maint_lock_SET := $(maint_SET) FIX_MAINT_LOCK=false
maint_fence_SET := $(maint_SET) FIX_MAINT_FENCE=false
maint_owner_SET := $(maint_SET) FIX_MAINT_OWNER=false
maint_wait_SET := $(maint_victim_SET) FIX_MAINT_WAIT=false
maint_drain_SET := $(maint_victim_SET) FIX_MAINT_DRAIN=false
sharer_unique_SET := $(coherence_SET) FIX_SHARER_UNIQUE=false
parity_repair_SET := $(repair_SET) FIX_PARITY_REPAIR=false
give_once_SET := $(parity_SET) FIX_GIVE_ONCE=false
parity_writeback_SET := $(parity_SET) FIX_PARITY_WRITEBACK=false

COUNTEREXAMPLES := fill_id victim_fence parity_fence inv_ordered wb_credit migration_fence \
  release park pulled_data parity_wait wb_reserve victim_nack maint_lock maint_fence \
  maint_owner maint_wait maint_drain sharer_unique parity_repair give_once parity_writeback

# pipeline model runs
PIPELINE_COVER_TAGS := bank locator
bank_SET := UNIT_BANK=true
bank_COVER := bank
locator_SET := UNIT_BANK=false
locator_COVER := locator
PIPELINE_RUNS := bank locator

dir_bypass_SET := UNIT_BANK=true FIX_DIR_BYPASS=false
drop_behind_SET := UNIT_BANK=true FIX_DROP_BEHIND=false
mshr_ahead_SET := UNIT_BANK=false FIX_MSHR_AHEAD=false
victim_event_SET := UNIT_BANK=false FIX_VICTIM_EVENT=false
start_victim_SET := UNIT_BANK=false FIX_START_VICTIM=false
start_answer_SET := UNIT_BANK=false FIX_START_ANSWER=false
PIPELINE_COUNTEREXAMPLES := dir_bypass drop_behind mshr_ahead victim_event start_victim start_answer

set_constants = $(foreach p,$(1),-e 's/^  $(word 1,$(subst =, ,$(p))) : [^;]*;/  $(word 1,$(subst =, ,$(p))) : $(word 2,$(subst =, ,$(p)));/')
drop_covers = $(foreach t,$(1),-e '/cover "$(t): /d')

.PHONY: model message pipeline counterexamples clean
.DELETE_ON_ERROR:
.SECONDARY:

model: message pipeline
	@echo "model: $(words $(MESSAGE_RUNS) $(PIPELINE_RUNS)) runs passed"

message: $(addprefix $(BUILD_DIR)/message_,$(addsuffix .pass,$(MESSAGE_RUNS)))

counterexamples: $(BUILD_DIR)/message_unchecked.pass \
  $(addprefix $(BUILD_DIR)/message_,$(addsuffix .fail,$(COUNTEREXAMPLES))) \
  $(addprefix $(BUILD_DIR)/pipeline_,$(addsuffix .fail,$(PIPELINE_COUNTEREXAMPLES)))

pipeline: $(addprefix $(BUILD_DIR)/pipeline_,$(addsuffix .pass,$(PIPELINE_RUNS)))

$(BUILD_DIR):
	mkdir -p $@

# a run's source keeps its time stamp when an edit leaves it unchanged, so it is not compiled again
$(BUILD_DIR)/message_%.m: $(MODEL_DIR)/cm_message.m $(MODEL_DIR)/Makefile | $(BUILD_DIR)
	sed $(call set_constants,$($*_SET)) \
	  $(call drop_covers,$(if $(filter $*,$(COUNTEREXAMPLES)),$(COVER_TAGS),$(filter-out $($*_COVER),$(COVER_TAGS)))) \
	  $< > $@.new
	@for p in $($*_SET); do grep -q "^  $${p%%=*} : $${p#*=};" $@.new || { echo "$@: $$p not set"; exit 1; }; done
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

$(BUILD_DIR)/pipeline_%.m: $(MODEL_DIR)/cm_pipeline.m $(MODEL_DIR)/Makefile | $(BUILD_DIR)
	sed $(call set_constants,$($*_SET)) \
	  $(call drop_covers,$(if $(filter $*,$(PIPELINE_COUNTEREXAMPLES)),$(PIPELINE_COVER_TAGS),$(filter-out $($*_COVER),$(PIPELINE_COVER_TAGS)))) \
	  $< > $@.new
	@for p in $($*_SET); do grep -q "^  $${p%%=*} : $${p#*=};" $@.new || { echo "$@: $$p not set"; exit 1; }; done
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# A run generates, compiles and checks its verifier in one job, so that with two jobs one run
# compiles while the other checks. A step is skipped when its output is newer than its input. The
# time limit is on processor time, so that a loaded machine does not fail a run, and the wall
# clock limit (WALL_FACTOR times the time limit) only stops a hung check. The shell of make is
# dash, whose ulimit takes one limit per call. Only the soft time limit is set, so a check that
# reaches it ends on SIGXCPU (status 152), where a hard limit of the same value would kill it with
# SIGKILL. GNU time (CHECK_TIME) writes the processor time of the check to its log.
verify = \
  { [ $*.c -nt $< ] || { $(COMPILE_LOCK) $(RUMUR) $(RUMUR_FLAGS) --output $*.c.new $< > /dev/null && \
    mv $*.c.new $*.c; }; } && \
  { [ $*.bin -nt $*.c ] || { $(COMPILE_LOCK) $(CC) $(CFLAGS) -o $*.bin.new $*.c -lpthread && \
    mv $*.bin.new $*.bin; }; } && \
  { ulimit -v $$(($(MEMORY_LIMIT_MB) * 1024)) && ulimit -S -t $(TIME_LIMIT) && \
    $(CHECK_LOCK) timeout $$(($(WALL_FACTOR) * $(TIME_LIMIT))) $(CHECK_TIME) ./$*.bin; }

# a passing run explores every state, breaks no property and reaches every cover it keeps
$(BUILD_DIR)/%.pass: $(BUILD_DIR)/%.m
	@cd $(BUILD_DIR) && status=0; ($(verify)) > $*.log 2>&1 || status=$$?; \
	result=$$(grep -E "states, .* rules fired" $(BUILD_DIR)/$*.log | tail -1 | sed 's/^[[:space:]]*//; s/\.$$//'); \
	cpu=$$(grep "^processor time" $(BUILD_DIR)/$*.log | tail -1); \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD_DIR)/$*.log; then \
	  grep -A3 -E "error trace for|not hit" $(BUILD_DIR)/$*.log | head -20; \
	  echo "FAIL $* (exit $$status, $${result:-no state count}, $${cpu:-no processor time}, log $(BUILD_DIR)/$*.log)"; \
	  exit 1; fi; \
	echo "pass $*: $$result, $$cpu" | tee $@

# an unfixed rule passes only if the checker reports a broken property
$(BUILD_DIR)/%.fail: $(BUILD_DIR)/%.m
	@cd $(BUILD_DIR) && status=0; ($(verify)) > $*.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ] || [ $$status -eq 152 ]; then echo "FAIL $*: time limit reached"; exit 1; fi; \
	if [ $$status -eq 0 ] || grep -q "No error found" $(BUILD_DIR)/$*.log; then \
	  echo "FAIL $*: the unfixed rule passed"; exit 1; fi; \
	if ! grep -q -E "error trace for|liveness" $(BUILD_DIR)/$*.log; then \
	  echo "FAIL $*: no counterexample in $(BUILD_DIR)/$*.log"; exit 1; fi; \
	echo "counterexample $*: $$(grep -A2 "error trace for" $(BUILD_DIR)/$*.log | sed -n 3p | \
	  sed 's/^[[:space:]]*//'), $$(grep -c "^Rule" $(BUILD_DIR)/$*.log) steps" | tee $@

clean:
	rm -rf $(BUILD_DIR)
