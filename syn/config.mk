# Guadalupe-FH on ASAP7

export PLATFORM = asap7

# Pick the design and its sources
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
GFH_ROOT ?= $(abspath $(SYN_DIR)/..)
export DESIGN_NAME ?= gfh_top_u

# A unit is built from the package, the common modules and UNIT_FILES
# (repository paths), the whole block from the file list RTL_LIST. Options
# such as +incdir+ in the list are skipped because the include folder is
# passed below.
RTL_LIST ?= $(GFH_ROOT)/rtl/$(if $(filter gfh_top_t,$(DESIGN_NAME)),gfh_t.f,gfh_u.f)
ifneq ($(strip $(UNIT_FILES)),)
  export VERILOG_FILES = $(GFH_ROOT)/rtl/gfh_pkg.sv \
                         $(sort $(wildcard $(GFH_ROOT)/rtl/common/*.sv)) \
                         $(addprefix $(GFH_ROOT)/,$(UNIT_FILES))
else
  export VERILOG_FILES = $(addprefix $(GFH_ROOT)/,$(filter %.sv %.v,$(shell sed -e 's://.*$$::' $(RTL_LIST))))
endif
export VERILOG_INCLUDE_DIRS = $(GFH_ROOT)/rtl
# UNIT_DEFINES sets reduced sizes for a unit layout (-D GFH_REDUCED), as
# syn/units.mk gives them
export VERILOG_DEFINES = -D GFH_ASAP7 -D SYNTHESIS $(UNIT_DEFINES)
export SDC_FILE = $(GFH_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Map each large module on its own and flatten in OpenROAD after mapping.
# The flat block hands ABC one network of about 545,000 gates, which had not
# been mapped after 35 minutes. Module by module, ABC finishes and the log
# names the module it is working on. Only optimization across the kept
# module boundaries is given up.
export SYNTH_HIERARCHICAL ?= 1

# RAM macros behind the wrappers
RAM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Timing repair margins
# Hold is repaired to 10 ps above zero because repair sees global-route
# parasitics, and the extracted fast corner can land a little below them.
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT ?= 100
