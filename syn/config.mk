# Velletri-MUD on ASAP7

SYN_DIR  := $(abspath $(dir $(DESIGN_CONFIG)))
REPO_DIR := $(abspath $(SYN_DIR)/..)

DESIGN ?= vmd_top

export PLATFORM        = asap7
export DESIGN_NAME     = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)

# Read the unit's list after the shared one, or the top list alone
SYNTH_FILELISTS ?= $(if $(filter vmd_top,$(DESIGN)),rtl/vmd_top.f,rtl/vmd_common.f rtl/$(DESIGN).f)

# Expand nested -f lists and drop comments, passing a missing list on as a file
FILELIST_AWK = function expand(list, line, words, status) { \
    while ((status = (getline line < list)) > 0) { \
        sub(/\/\/.*/, "", line); \
        if (split(line, words) == 0) continue; \
        if (words[1] == "-f") expand(words[2]); else print words[1]; \
    } \
    if (status < 0) print list; \
    close(list); \
} \
BEGIN { for (i = 1; i < ARGC; i++) expand(ARGV[i]) }

export VERILOG_FILES := $(addprefix $(REPO_DIR)/,$(shell cd $(REPO_DIR) && awk '$(FILELIST_AWK)' $(SYNTH_FILELISTS)))

# Stop on a source or list that is not there
$(foreach file,$(VERILOG_FILES),$(if $(wildcard $(file)),,$(error $(file) is missing)))

export VERILOG_INCLUDE_DIRS  = $(REPO_DIR)/rtl
export VERILOG_DEFINES       = -D VMD_SYNTH
export SDC_FILE              = $(SYN_DIR)/constraint.sdc

# Keep Yosys's own adder and multiplier structures because abc turns them into slow chains
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Map with the area script, because the speed script's five resynthesis
# rounds take hours on the solver and the array
export ABC_AREA ?= 1

# Time at the slow corner, and check hold at the fast one
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

include $(SYN_DIR)/asap7_macros.mk

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
