SHELL := bash
.DEFAULT_GOAL := all
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= $(CURDIR)/build
TOP ?= cm_l2_top
RTL_F ?= rtl/cm_l2.f
SEEDS ?= 1 2
TEST_TIMEOUT ?= 3600
UNITS ?=

CONFIGS := default small
PARAMS_default := NUM_CORES=8 NUM_BANKSETS=4 BANK_KB=256 NUM_MSHRS=16
PARAMS_small := NUM_CORES=4 NUM_BANKSETS=2 BANK_KB=32 NUM_MSHRS=16

MACRO_MODELS := $(sort $(wildcard dv/models/*.sv))
SV_FILES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))

export BUILD_DIR := $(BUILD)
export TEST_TIMEOUT
export CCACHE_DIR ?= $(BUILD)/ccache
export LIST ?= tests

# top-level tests from dv/tests.list (dv/regress.list with LIST=regress) and unit tests from
# dv/unit/*/tb.f, one word per test as name=key=seed,seed
comma := ,
PLAN := $(shell LIST=$(LIST) SEEDS="$(SEEDS)" scripts/sim.sh plan)
plan_name = $(word 1,$(subst =, ,$(1)))
plan_key = $(word 2,$(subst =, ,$(1)))
plan_seeds = $(subst $(comma), ,$(word 3,$(subst =, ,$(1))))
seeds_of = $(call plan_seeds,$(filter $(1)=%,$(PLAN)))
TESTS ?= $(foreach entry,$(PLAN),$(call plan_name,$(entry)))
RUNS_OF = $(foreach test,$(1),$(addprefix run.$(test).,$(call seeds_of,$(test))))

# tests with the same file list, top and build options share one build
define build_rule
.PHONY: build.$(1)
build.$(1):
	+@scripts/sim.sh build $(1)
endef

define run_rule
.PHONY: run.$(1).$(3)
run.$(1).$(3): build.$(2)
	@scripts/sim.sh run $(1) $(3)
endef

define mutant_rule
.PHONY: mutant.$(1)
mutant.$(1): $(addprefix run.$(2).,$(3))
	+@scripts/mutants_run.sh run $(1) $(3)
endef

$(foreach key,$(sort $(foreach entry,$(PLAN),$(call plan_key,$(entry)))),\
  $(eval $(call build_rule,$(key))))
$(foreach entry,$(PLAN),$(foreach seed,$(call plan_seeds,$(entry)),\
  $(eval $(call run_rule,$(call plan_name,$(entry)),$(call plan_key,$(entry)),$(seed)))))

.PHONY: all lint test elab regress model format format-check mutants clean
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

# every run waits only for its own build, and builds and runs share the job server
test: $(call RUNS_OF,$(TESTS))
	@TESTS="$(TESTS)" scripts/sim.sh summary

# long random runs of dv/regress.list, outside CI
regress:
	$(MAKE) --no-print-directory LIST=regress test

# each mutant waits for the unmutated run of its test and reuses that build's compiled objects
MUTANT_PLAN := $(shell scripts/mutants_run.sh plan $(UNITS))
MUTANT_IDS := $(foreach entry,$(MUTANT_PLAN),$(call plan_name,$(entry)))
mutants: $(addprefix mutant.,$(MUTANT_IDS))
	@scripts/mutants_run.sh summary $(MUTANT_IDS)

mutant_test = $(word 2,$(subst =, ,$(1)))
mutant_seed = $(firstword $(MUTANT_SEED) $(call seeds_of,$(call mutant_test,$(1))))
$(foreach entry,$(MUTANT_PLAN),$(eval $(call mutant_rule,$(call plan_name,$(entry)),$(call \
  mutant_test,$(entry)),$(call mutant_seed,$(entry)))))

model:
	$(MAKE) -C model

format:
	verible-verilog-format --inplace $(SV_FILES)

format-check:
	@status=0; for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "needs format: $$file"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD)
