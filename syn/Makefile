# Velletri-MUD synthesis and layout on ASAP7
#
# Run from the repository root with the OpenROAD flow scripts in FLOW_HOME:
#   make synth DESIGN=vmd_rd_engine      synthesis, then timing at WC and BC
#   make pnr DESIGN=vmd_top VERILOG_TOP_PARAMS="PE_COUNT 16" FLOW_VARIANT=pe16
# A unit is read from rtl/vmd_common.f and rtl/<unit>.f, the top from
# rtl/vmd_top.f. Results land in $(VMD_BUILD)/syn, or build/syn.
# NUM_CORES sets the flow's threads. Reports are in
# reports/asap7/<design>/<variant>, with the post-synthesis timing
# summary in synth_timing.rpt and the layout checks in pnr_check.rpt.

SYN_DIR      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR     := $(abspath $(SYN_DIR)/..)
VMD_BUILD    ?= $(REPO_DIR)/build
WORK_HOME    ?= $(VMD_BUILD)/syn
DESIGN       ?= vmd_top
FLOW_VARIANT ?= base
NUM_CORES    ?= 2

export TMPDIR := /tmp
export TERM   ?= xterm

FLOW := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/config.mk \
        DESIGN=$(DESIGN) FLOW_VARIANT=$(FLOW_VARIANT) WORK_HOME=$(WORK_HOME) NUM_CORES=$(NUM_CORES)
REPORTS := $(WORK_HOME)/reports/asap7/$(DESIGN)/$(FLOW_VARIANT)
RESULTS := $(WORK_HOME)/results/asap7/$(DESIGN)/$(FLOW_VARIANT)

.PHONY: synth pnr clean check-flow

check-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	    { echo "FAIL: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }

synth: check-flow
	@echo "Synthesizing $(DESIGN) ($(FLOW_VARIANT))"
	@$(FLOW) synth; status=$$?; \
	    python3 $(FLOW_HOME)/scripts/mem_dump.py $(RESULTS)/mem.json > $(REPORTS)/synth_memories.txt; \
	    grep -A3 "^Summary" $(REPORTS)/synth_memories.txt; exit $$status
	grep -H "problems" $(REPORTS)/synth_check.txt
	$(FLOW) run RUN_SCRIPT=$(SYN_DIR)/synth_timing.tcl RUN_LOG_NAME_STEM=1_4_synth_timing

pnr: check-flow
	@echo "Laying out $(DESIGN) ($(FLOW_VARIANT))"
	$(FLOW) finish
	$(FLOW) run RUN_SCRIPT=$(SYN_DIR)/pnr_check.tcl RUN_LOG_NAME_STEM=6_check

clean:
	$(FLOW) clean_all
