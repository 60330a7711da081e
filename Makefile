# Velletri-MUD build and check targets

SHELL      := /bin/bash
PYTHON     ?= python3
BUILD      ?= build
JOBS       ?= $(shell nproc)
FILELIST   ?= rtl/vmd_top.f
TOP        ?= vmd_top

# Shipped builds: the full array and the reduced layout build
SHIPPED_TOPS := vmd_top
BUILD_VARIANTS := rtl/vmd_top.f rtl/vmd_top_pe16.f

export VMD_BUILD := $(abspath $(BUILD))

.PHONY: all ci lint lint-verilator lint-slang elab test long formal mutants \
        accuracy convergence throughput contexts rate-table coverage synth pnr gate gate-datapath model clean

all: ci

# One run of every CI suite with one closing count. The top-level tests run on the
# coverage build, so the coverage suite only merges their data.
ci:
	VMD_COVERAGE=tb_top $(PYTHON) dv/run_tests.py lint,test,elab,coverage,formal,mutants -j $(JOBS) --timeout 3600

test:
	$(PYTHON) dv/run_tests.py test -j $(JOBS)

long:
	$(PYTHON) dv/run_tests.py long -j $(JOBS) --timeout 3600

formal:
	$(PYTHON) dv/run_tests.py formal -j $(JOBS)

mutants:
	$(PYTHON) dv/run_tests.py mutants -j $(JOBS)

lint:
	$(PYTHON) dv/run_tests.py lint -j $(JOBS)

elab:
	$(PYTHON) dv/run_tests.py elab -j $(JOBS)

# Lint of one build: Verilator -Wall with the waiver file, then slang
lint-verilator:
	verilator --lint-only -Wall -Irtl rtl/lint_waivers.vlt -f $(FILELIST) --top-module $(TOP)
	@echo "PASS: verilator lint of $(TOP) from $(FILELIST)"

lint-slang:
	slang --quiet -Irtl -f $(FILELIST) --top $(TOP)
	@echo "PASS: slang of $(TOP) from $(FILELIST)"

# Elaboration of one build: no latch, loop, undriven or multiply driven net
elab-one:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$(TOP)_$(notdir $(FILELIST)).log \
	    -p "read_slang -Irtl -f $(FILELIST) --top $(TOP); hierarchy -check -top $(TOP); proc; \
	        select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; flatten; opt_clean; check -assert"
	@echo "PASS: yosys elaboration of $(TOP) from $(FILELIST)"

model:
	$(PYTHON) dv/run_tests.py test -k model -j $(JOBS)

accuracy:
	$(PYTHON) dv/run_tests.py long,test -k accuracy -j $(JOBS)

convergence:
	$(PYTHON) dv/run_tests.py long -k convergence -j $(JOBS)

throughput:
	$(PYTHON) dv/run_tests.py long -k throughput -j $(JOBS)

# Slot span and start latency of four contexts, and one context's span against release 1.0
contexts:
	$(PYTHON) dv/run_tests.py long -k top_ctx_throughput,top_ctx_start_latency,top_ctx_single_span -j $(JOBS) --timeout 3600

# Rows of the rate table measured at the top level, outside CI
rate-table:
	$(PYTHON) dv/tb/rate_table.py -j $(JOBS)

# Line, branch and cover-property coverage of the top-level tests
coverage:
	VMD_COVERAGE=tb_top $(PYTHON) dv/run_tests.py test,coverage -k top_ -j $(JOBS)

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# Gate-level run of the control units in Icarus, outside CI (syn/README.rst)
gate:
	$(PYTHON) dv/gate/run_gate.py --case gate_small

# Gate-level runs of the datapath units at their layout sizes, outside CI (syn/README.rst).
# GATE_NETLISTS names a folder of netlists made elsewhere, to run instead of synthesizing,
# and GATE_OPTIONS adds options of run_gate_units.py. Any failed or unfinished run fails.
GATE_UNITS := mac_pe,adder_tree,llr_calc,chan_norm,ldl_mul

gate-datapath:
	$(PYTHON) dv/gate/run_gate_units.py --only $(GATE_UNITS) \
		$(if $(GATE_NETLISTS),--netlists $(GATE_NETLISTS)) $(GATE_OPTIONS)

clean:
	rm -rf $(BUILD)
