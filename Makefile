# Yardarm-PF build targets

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

RTL_F := rtl/yd_pf.f
TOP := yd_pf
BUILD := build
JOBS ?= $(shell nproc)

# Reuse object files across the many Verilator builds when ccache is present
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache

.PHONY: all lint test coverage elab synth formal mutants traces clean

all: lint elab test

# Lint the simulation build and the synthesis build
lint:
	@echo "lint: verilator -Wall, simulation build"
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP)
	@echo "lint: slang, simulation build"
	slang -q -f $(RTL_F) --top $(TOP)
	@echo "lint: slang, synthesis build"
	slang -q -DSYNTHESIS -f $(RTL_F) syn/macro_stubs.v --top $(TOP)
	@echo "lint: clean"

# Read the whole design and look for latches, loops and bad nets, clock
# gates that are not clocked by clk_i and port to port paths
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys, synthesis build"
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

# Run every test on builds that also count coverage
test:
	JOBS=$(JOBS) python3 dv/scripts/run_tests.py

# Merge and check the coverage that the last make test wrote
coverage:
	python3 dv/scripts/coverage.py

# Prove the formal properties
formal:
	FORMAL_JOBS=$${FORMAL_JOBS:-$(JOBS)} bash dv/formal/run_formal.sh

# Run every mutant of dv/mutants/table.tsv against its test
mutants:
	JOBS=$(JOBS) python3 dv/mutants/run.py

synth:
	bash syn/run_synth.sh

.PHONY: pnr pnr-units gls budget assemble

# Port budgets of the units from the make synth netlist
budget:
	bash syn/run_budget.sh

# Sign off the layout for ASAP7 unit by unit: make budget, every unit build
# (YD_PNR_PARALLEL at a time) and the assembled timing check. YD_TOP=<unit>
# builds one unit alone with the budget of make budget, and YD_TOP=yd_pf the
# whole block, and neither is the sign-off.
pnr:
	bash syn/run_pnr.sh

# Another name for the sign-off of make pnr, whatever YD_TOP says
pnr-units:
	bash syn/run_units.sh

# Time the paths between the routed unit builds (YD_ASSEMBLE_UNITS for a partial run)
assemble:
	bash syn/run_assemble.sh

# Simulate the synthesized netlist in Icarus Verilog
gls:
	bash dv/gls/run_gls.sh

# Regenerate the RISC-V kernel traces (needs gcc-riscv64-unknown-elf and qemu-user)
traces:
	python3 dv/scripts/make_traces.py

clean:
	rm -rf $(BUILD)
