# Phosgenite-TSN in ASAP7

export PLATFORM    = asap7

# Lay out the block or one unit of it (PGT_UNIT=pgt_frer)
PGT_UNIT ?= pgt_switch
export DESIGN_NAME = $(PGT_UNIT)

PGT_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PGT_ROOT    := $(abspath $(PGT_SYN_DIR)/..)

# Read the file list, following -f and skipping options and comments
PGT_FILE_LIST ?= rtl/pgt_switch.f
PGT_READ_LIST := function list(file, line, word) { \
  while ((getline line < file) > 0) { \
    sub(/\/\/.*/, "", line); \
    if (split(line, word) == 0) continue; \
    if (word[1] == "-f" || word[1] == "-F") list(word[2]); \
    else if (word[1] !~ /^[-+]/) print word[1]; \
  } \
  close(file); \
} \
BEGIN { list(ARGV[1]) }

export VERILOG_FILES        = $(addprefix $(PGT_ROOT)/,$(shell cd $(PGT_ROOT) && \
                                awk '$(PGT_READ_LIST)' $(PGT_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(PGT_ROOT)/rtl/include
export VERILOG_DEFINES      = -DPGT_ASAP7
export SDC_FILE             = $(PGT_SYN_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Keep the larger modules, so that the statistics give cells per unit
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 5000

# Leave adders to ABC. The platform's adder map places ripple FAx1 and HAxp5
# cells, and the x0.5 cells are on the platform's own dont-use list.
export ADDER_MAP_FILE :=

# RAM macros behind the wrappers in rtl/lib
PGT_MACROS = fakeram_256x128 fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(PGT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PGT_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Let hold repair buffer every port bit of a unit
export PRE_CTS_TCL          = $(PGT_SYN_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PGT_SYN_DIR)/hold_repair.tcl

# Floorplan
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION ?= 40
