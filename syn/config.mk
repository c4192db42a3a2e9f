# OpenROAD flow settings for one unit of the make pnr build, chosen with PNR_UNIT and PNR_TOP
REPO_DIR := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = cm_l2_$(PNR_UNIT)
export SYN_UNIT = $(PNR_UNIT)

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^+' $(REPO_DIR)/rtl/cm_l2.f)) \
  $(sort $(wildcard $(REPO_DIR)/dv/models/*.sv))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl
export VERILOG_DEFINES = -D CM_MACRO_BLACKBOX
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export SDC_FILE = $(REPO_DIR)/syn/cm_l2.sdc
export ABC_CLOCK_PERIOD_IN_PS = 3000

export SYNTH_HDL_FRONTEND = slang
# The flit queues of the virtual-channel buffers are flops by design. Every RAM of the design
# sits behind the RAM wrappers, which choose the macros.
export SYNTH_MEMORY_MAX_BITS = 16384
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) \
  $(PLATFORM_DIR)/lef/fakeram_256x128.lef $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(wildcard $(PLATFORM_DIR)/lef/fakeregfile_*.lef)
export ADDITIONAL_LIBS = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
  $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
# The edge node has about 9,100 ports and few cells, so its core is sized by the pins on its edge
ifeq ($(PNR_UNIT),edge_node)
export CORE_UTILIZATION = 12
endif
export PLACE_DENSITY = 0.55
# The power grid keeps its own 2 um halo around each macro. A placement halo of 5 um leaves 6 um of
# rows between neighbouring macros, more than the 5.4 um pitch of the M5 stripes, because halos
# that touched left a row between two macros with no stripe, which the grid could not repair.
export MACRO_PLACE_HALO = 5 5

# Hold is repaired after clock tree synthesis and global routing with estimated parasitics, and
# detailed routing shifts it by a few picoseconds, so the repair aims 20 ps above zero at both
# corners. The constraints stay as written.
export HOLD_SLACK_MARGIN = 20
