SHELL := bash
.DEFAULT_GOAL := all
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= $(CURDIR)/build
TOP ?= cm_l2_top
RTL_F ?= rtl/cm_l2.f
SEEDS ?= 1 2
TEST_TIMEOUT ?= 7200
UNITS ?=

# every build configuration of the tests, and the small build of make pnr
CONFIGS := default small small_tests three quad
PARAMS_default := NUM_CORES=8 NUM_BANKSETS=4 BANK_KB=256 NUM_MSHRS=16
PARAMS_small := NUM_CORES=4 NUM_BANKSETS=2 BANK_KB=32 NUM_MSHRS=16
PARAMS_small_tests := NUM_CORES=4 NUM_BANKSETS=2 BANK_KB=32 NUM_MSHRS=4
PARAMS_three := NUM_CORES=8 NUM_BANKSETS=3 BANK_KB=32 NUM_MSHRS=16
PARAMS_quad := NUM_CORES=4 NUM_BANKSETS=4 BANK_KB=64 NUM_MSHRS=4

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

.PHONY: all lint test elab regress flush-time model format format-check mutants clean synth pnr regs
.PHONY: pnr-report pnr-synth
.PHONY: lint-regs formal formal-faults coverage gates gates-test gates-reset
.PHONY: $(addprefix lint-,$(CONFIGS)) $(addprefix elab-,$(CONFIGS)) check-top

all: lint test elab

# the top must be in the file list, or lint and elab would check nothing
check-top:
	@grep -qsw "module $(TOP)" $$(grep -v '^[+-]' $(RTL_F)) || \
	  { echo "error: top module $(TOP) is not in any file of $(RTL_F)"; exit 1; }

lint: $(addprefix lint-,$(CONFIGS)) lint-regs

# The register header is printed from the register package by sw/cm_l2_regs_gen.sv, and lint
# fails when the committed header or the tables of the Registers chapter differ from what the
# package gives.
REGS_HEADER := sw/include/cm_l2_regs.h
REGS_GEN := $(BUILD)/regs/Vcm_l2_regs_gen

$(REGS_GEN): rtl/cm_pkg.sv rtl/cm_reg_pkg.sv sw/cm_l2_regs_gen.sv
	mkdir -p $(BUILD)/regs
	verilator --binary -Wno-fatal $^ --top-module cm_l2_regs_gen -Mdir $(BUILD)/regs \
	  >$(BUILD)/regs/build.log 2>&1 || { cat $(BUILD)/regs/build.log; exit 1; }

regs: $(REGS_GEN)
	$(REGS_GEN) +out=$(REGS_HEADER) >/dev/null

lint-regs: $(REGS_GEN)
	$(REGS_GEN) +out=$(BUILD)/regs/cm_l2_regs.h +doc=$(BUILD)/regs/chapter.txt >/dev/null
	diff -u $(REGS_HEADER) $(BUILD)/regs/cm_l2_regs.h
	scripts/regs_doc.sh check doc/registers.rst $(BUILD)/regs/chapter.txt

# The three-bankset build has the widest tag, so there the casts of a tag to MAX_TAG_W and of a
# computed tag to TAG_W keep its width, which slang reports as useless. The casts are needed in
# every other build.
SLANG_WAIVERS_three := -Wno-useless-cast

$(addprefix lint-,$(CONFIGS)): lint-%: check-top
	scripts/sim.sh slot verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_F) \
	  --top-module $(TOP) $(addprefix -G,$(PARAMS_$*))
	slang -q -Werror -f rtl/lint/slang.f $(SLANG_WAIVERS_$*) -f $(RTL_F) --top $(TOP) \
	  $(addprefix -G ,$(PARAMS_$*))

elab: $(addprefix elab-,$(CONFIGS))

# The tag compare of the locator's lookup unrolls to more than the 4,000 iterations that
# read_slang allows by default in the three-bankset build, whose tags are wider.
ELAB_UNROLL_LIMIT := 16384

$(addprefix elab-,$(CONFIGS)): elab-%: check-top
	mkdir -p $(BUILD)
	TMPDIR=/tmp scripts/sim.sh slot yosys -q -l $(BUILD)/elab-$*.log -p "read_slang -DSYNTHESIS \
	  -DCM_MACRO_BLACKBOX --unroll-limit $(ELAB_UNROLL_LIMIT) -f $(RTL_F) $(MACRO_MODELS) \
	  --top $(TOP) $(addprefix -G ,$(PARAMS_$*)); \
	  hierarchy -check -top $(TOP); script syn/elab.ys; write_rtlil $(BUILD)/elab-$*.il"
	@# read_slang ties an undriven net to a constant X, which check cannot see
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD)/elab-$*.il; then \
	  echo "error: nets above are undriven or assigned X ($*)"; exit 1; fi

# Every run waits only for its own build, and builds and runs share the job server. The longest
# runs are started first, so that none of them is left for the end.
LONG_TESTS := maint_reset maint_flush_time migration_cancel_cases migration_writeback \
  payoff_apache payoff_ocean migration_cancel_cases_small probe_race
TEST_ORDER = $(foreach test,$(LONG_TESTS),$(filter $(test),$(TESTS))) \
  $(filter-out $(LONG_TESTS),$(TESTS))

test: $(call RUNS_OF,$(TEST_ORDER))
	@TESTS="$(TESTS)" scripts/sim.sh summary

# long random runs and full-length forms of dv/regress.list, outside CI
regress:
	$(MAKE) --no-print-directory LIST=regress test

# the flush time of the default build with 256 lines per core, as the README gives it
FLUSH_TIME_KEY = $(shell LIST=regress scripts/sim.sh key maint_flush_time_long)
FLUSH_TIME_LOG = $(BUILD)/tests/$(FLUSH_TIME_KEY)/run.maint_flush_time_long.1.log

flush-time:
	$(MAKE) --no-print-directory LIST=regress TESTS=maint_flush_time_long test
	@grep -E '\] flush (of the empty cache|with)' $(FLUSH_TIME_LOG)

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
	$(MAKE) -C model BUILD_DIR=$(BUILD)/model

# SymbiYosys proofs of dv/formal, one job each, and their deliberate faults outside CI
# proofs too slow for CI run in make formal-long
FORMAL_LONG := cm_locator_migration_deep cm_locator_deep cm_locator_bound
FORMAL_PROOFS := $(filter-out $(FORMAL_LONG),$(sort $(basename $(notdir $(wildcard dv/formal/*.sby)))))

.PHONY: $(addprefix formal.,$(FORMAL_PROOFS) $(FORMAL_LONG)) formal-long

formal: $(addprefix formal.,$(FORMAL_PROOFS))
	@scripts/formal.sh summary $(FORMAL_PROOFS)

formal-long: $(addprefix formal.,$(FORMAL_LONG))
	@scripts/formal.sh summary $(FORMAL_LONG)

$(addprefix formal.,$(FORMAL_PROOFS) $(FORMAL_LONG)): formal.%:
	@scripts/formal.sh prove $*

formal-faults:
	scripts/formal.sh faults

# Line and branch coverage and the cover points of the runs of dv/coverage.list. Their build is
# the coverage build (see scripts/sim.sh), and the runs are those of make test when both are made.
COVERAGE_TESTS = $(shell sed -e 's/#.*//' dv/coverage.list)
COVERAGE_RUNS = $(foreach test,$(COVERAGE_TESTS),$(addprefix $(test).,$(call seeds_of,$(test))))

COVERAGE_UNKNOWN = $(strip $(foreach test,$(COVERAGE_TESTS),$(if $(call seeds_of,$(test)),,$(test))))

coverage: $(call RUNS_OF,$(COVERAGE_TESTS))
	@if [[ -n "$(COVERAGE_UNKNOWN)" ]]; then \
	  echo "coverage: not in the test list: $(COVERAGE_UNKNOWN)"; exit 1; fi
	scripts/coverage_report.sh $(BUILD)/coverage-report $(COVERAGE_RUNS)

# synthesis and timing of every distinct unit of the default build, ASAP7 slow corner
SYN_DIR := $(BUILD)/synth
SYN_LIB_DIR := $(SYN_DIR)/lib
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120
ASAP7_MACRO_LIBS := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 fakeram_256x128 \
  fakeram_256x64 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64

SYN_UNITS := hub_subbank hub_switch bank_yard locator migration mem_if core_port edge_node maint \
  mesh_endpoint router_center router_corner router_edge
# a unit is its top module and its parameters, given as NAME=VALUE or as the name of a build
# parameter that takes its value from the build
SYN_core_port := cm_core_port NUM_CORES NUM_BANKSETS BANK_KB
SYN_router_edge := cm_router NUM_LOCAL=1 LOCAL_BYPASS=0
SYN_router_center := cm_router NUM_LOCAL=2 LOCAL_BYPASS=1
SYN_router_corner := cm_router NUM_LOCAL=2 LOCAL_BYPASS=0
SYN_edge_node := cm_edge_node NUM_CORES NUM_BANKSETS
SYN_mesh_endpoint := cm_mesh_endpoint NUM_CORES NUM_BANKSETS
SYN_hub_switch := cm_hub_switch NUM_CORES NUM_BANKSETS BANK_KB
SYN_bank_yard := cm_bank NUM_CORES NUM_BANKSETS BANK_KB HUB=0
SYN_hub_subbank := cm_bank_subbank NUM_CORES NUM_BANKSETS BANK_KB HUB=1
SYN_locator := cm_locator NUM_CORES NUM_BANKSETS BANK_KB NUM_MSHRS
SYN_migration := cm_migration_engine NUM_CORES NUM_BANKSETS
SYN_mem_if := cm_mem_if NUM_CORES NUM_BANKSETS BANK_KB PORT=0
SYN_maint := cm_maint NUM_CORES NUM_BANKSETS BANK_KB NUM_MSHRS
# The data array of one yard bank of the small build (32 sets) with its twelve macros, a unit of
# make pnr only. It puts the macros through a layout, because the whole yard bank does not fit the
# machine and is not laid out. make synth leaves it inside bank_yard.
SYN_bank_data := cm_bank_data SETS=32
# units mapped with the quick ABC script
SYN_FAST := hub_switch locator

UNIT_TOP = $(word 1,$(SYN_$(1)))
UNIT_PARAMS = $(foreach word,$(wordlist 2,99,$(SYN_$(1))),\
  $(if $(findstring =,$(word)),$(word),$(filter $(word)=%,$(PARAMS_$(2)))))

.PRECIOUS: $(SYN_DIR)/%.v

synth: $(SYN_UNITS:%=$(SYN_DIR)/%.summary)
	syn/report.sh $(SYN_DIR) $(SYN_UNITS) > $(SYN_DIR)/report.txt
	cat $(SYN_DIR)/report.txt

# one unit alone, as synth.UNIT
$(foreach unit,$(SYN_UNITS),$(eval .PHONY: synth.$(unit))$(eval synth.$(unit): $(SYN_DIR)/$(unit).summary))

$(SYN_LIB_DIR)/.done:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_LIB_DIR)
	for lib in $(ASAP7_CELL_LIBS); do \
	  gunzip -c $(ASAP7_LIB)/asap7sc7p5t_$$lib.lib.gz > $(SYN_LIB_DIR)/asap7sc7p5t_$$lib.lib; done
	cp $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(ASAP7_MACRO_LIBS:%=$(ASAP7_LIB)/%.lib) \
	  $(SYN_LIB_DIR)/
	touch $@

$(SYN_DIR)/%.v: $(SYN_LIB_DIR)/.done $(SV_FILES) syn/synth.tcl
	rm -f $@
	SYN_TOP=$(call UNIT_TOP,$*) SYN_PARAMS="$(addprefix -G ,$(call UNIT_PARAMS,$*,default))" \
	  SYN_OUT=$(SYN_DIR)/$* LIB_DIR=$(SYN_LIB_DIR) RTL_F=$(RTL_F) MACRO_MODELS="$(MACRO_MODELS)" \
	  SYN_ABC=$(if $(filter $*,$(SYN_FAST)),fast,full) TMPDIR=/tmp yosys -q -l $(SYN_DIR)/$*.yosys.log -c syn/synth.tcl > /dev/null

$(SYN_DIR)/%.summary: $(SYN_DIR)/%.v syn/sta.tcl syn/cm_l2.sdc
	rm -f $@
	SYN_UNIT=$* SYN_TOP=$(call UNIT_TOP,$*) SYN_OUT=$(SYN_DIR)/$* LIB_DIR=$(SYN_LIB_DIR) \
	  SDC=syn/cm_l2.sdc sta -no_splash -exit syn/sta.tcl > $(SYN_DIR)/$*.sta.log 2>&1 || \
	  { tail -5 $(SYN_DIR)/$*.sta.log; exit 1; }
	test -s $@

# one unit of the small build through the OpenROAD flow, two threads
PNR_UNIT ?= mesh_endpoint

PNR_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(BUILD)/pnr \
  NUM_CORES=2 PNR_UNIT=$(PNR_UNIT) PNR_TOP=$(call UNIT_TOP,$(PNR_UNIT)) \
  PNR_PARAMS="$(subst =, ,$(call UNIT_PARAMS,$(PNR_UNIT),small))"

pnr:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	$(PNR_FLOW)
	$(MAKE) pnr-report

# the flow's synthesis of the unit alone, to size it before a layout
pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set"; exit 1; }
	$(PNR_FLOW) $(BUILD)/pnr/results/asap7/cm_l2_$(PNR_UNIT)/base/1_2_yosys.v
	grep -w cells $(BUILD)/pnr/reports/asap7/cm_l2_$(PNR_UNIT)/base/synth_stat.txt

# routing, DRC, slack at every corner and cells of the finished layout
pnr-report:
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=cm_report

# the synthesized netlist of PNR_UNIT in a top-level test and, from unknown registers, through
# reset in Icarus Verilog
GATES_NETLIST ?= $(BUILD)/pnr/results/asap7/cm_l2_$(PNR_UNIT)/base/1_2_yosys.v
GATES_TEST ?= random_small
GATES_SEED ?= 1

gates: gates-test gates-reset

gates-test:
	scripts/gates.sh test $(PNR_UNIT) $(GATES_NETLIST) $(GATES_TEST) $(GATES_SEED)

gates-reset:
	scripts/gates.sh reset $(PNR_UNIT) $(GATES_NETLIST)

format:
	verible-verilog-format --inplace $(SV_FILES)

format-check:
	@status=0; for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "needs format: $$file"; status=1; }; \
	done; exit $$status

clean:
	rm -rf $(BUILD)
