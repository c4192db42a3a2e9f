SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= $(CURDIR)/build
TOP ?= cm_l2_top
RTL_F ?= rtl/cm_l2.f
SEEDS ?= 1 2
TEST_TIMEOUT ?= 120
UNITS ?=

CONFIGS := default small
PARAMS_default := NUM_CORES=8 NUM_BANKSETS=4 BANK_KB=256 NUM_MSHRS=16
PARAMS_small := NUM_CORES=4 NUM_BANKSETS=2 BANK_KB=32 NUM_MSHRS=16

MACRO_MODELS := $(sort $(wildcard dv/models/*.sv))
SV_FILES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

# unit tests from dv/unit/*/tb.f, top-level tests and extra configurations from dv/tests.list
TESTS ?= $(shell scripts/sim.sh list)

export BUILD_DIR := $(BUILD)
export TEST_TIMEOUT

.PHONY: all lint test elab model format format-check mutants clean test-runs
.PHONY: $(addprefix lint-,$(CONFIGS)) $(addprefix elab-,$(CONFIGS)) check-top

all: lint test elab

# the top must be in the file list, or lint and elab would check nothing
check-top:
	@grep -qsw "module $(TOP)" $$(grep -v '^[+-]' $(RTL_F)) || \
	  { echo "error: top module $(TOP) is not in any file of $(RTL_F)"; exit 1; }

lint: $(addprefix lint-,$(CONFIGS))

$(addprefix lint-,$(CONFIGS)): lint-%: check-top
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_F) --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*))
	slang -q -Werror -f rtl/lint/slang.f -f $(RTL_F) --top $(TOP) $(addprefix -G ,$(PARAMS_$*))

elab: $(addprefix elab-,$(CONFIGS))

$(addprefix elab-,$(CONFIGS)): elab-%: check-top
	mkdir -p $(BUILD)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab-$*.log -p "read_slang -DSYNTHESIS -DCM_MACRO_BLACKBOX \
	  -f $(RTL_F) $(MACRO_MODELS) --top $(TOP) $(addprefix -G ,$(PARAMS_$*)); \
	  hierarchy -check -top $(TOP); script syn/elab.ys; write_rtlil $(BUILD)/elab-$*.il"
	@# read_slang ties an undriven net to a constant X, which check cannot see
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD)/elab-$*.il; then \
	  echo "error: nets above are undriven or assigned X ($*)"; exit 1; fi

test:
	rm -rf $(BUILD)/results
	$(MAKE) --no-print-directory test-runs
	scripts/sim.sh summary

# tests that share a file list, top and build options share one build
KEY_OF = $(shell scripts/sim.sh key $(1))
SEEDS_OF = $(shell SEEDS="$(SEEDS)" scripts/sim.sh seeds $(1))
TEST_KEYS := $(foreach test,$(TESTS),$(test):$(call KEY_OF,$(test)))
RUN_TARGETS :=

define build_rule
.PHONY: build.$(1)
build.$(1):
	@scripts/sim.sh build $(1)
endef

define run_rules
RUN_TARGETS += $(foreach seed,$(call SEEDS_OF,$(1)),run.$(1).$(seed))
.PHONY: $(foreach seed,$(call SEEDS_OF,$(1)),run.$(1).$(seed))
$(foreach seed,$(call SEEDS_OF,$(1)),run.$(1).$(seed)): run.$(1).%: build.$(2)
	@scripts/sim.sh run $(1) $$*
endef

PAIR_TEST = $(word 1,$(subst :, ,$(1)))
PAIR_KEY = $(word 2,$(subst :, ,$(1)))
BUILD_KEYS := $(sort $(foreach pair,$(TEST_KEYS),$(call PAIR_KEY,$(pair))))
$(foreach key,$(BUILD_KEYS),$(eval $(call build_rule,$(key))))
$(foreach pair,$(TEST_KEYS),$(eval $(call run_rules,$(call PAIR_TEST,$(pair)),$(call PAIR_KEY,$(pair)))))

test-runs: $(RUN_TARGETS)

model:
	$(MAKE) -C model

format:
	verible-verilog-format --inplace $(SV_FILES)

format-check:
	@status=0; for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "needs format: $$file"; status=1; }; \
	done; exit $$status

mutants:
	scripts/mutants_run.sh $(UNITS)

clean:
	rm -rf $(BUILD)
