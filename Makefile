# Kloten-ISP build and checks

include tools/flow.mk

SHELL := /bin/bash
DESIGN_LIST := rtl/klt_isp.f
SIM_LIST := rtl/klt_isp_sim.f
TOP := klt_isp
T ?=

.PHONY: all check lint test elab formal cpsnr mutants versions clean

all: lint test elab

lint:
	@echo "lint: verilator on $(SIM_LIST)"
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt -f $(SIM_LIST)
	@echo "lint: slang on $(SIM_LIST)"
	slang --top $(TOP) -f $(SIM_LIST)
	@echo "lint: C register header"
	gcc -fsyntax-only -Wall -Wextra -x c sw/klt_isp_regs.h
	@scripts/check_format.sh

test:
	@$(TEST_RUNNER) '$(T)'

elab:
	@$(ELAB_CHECK)

.PHONY: synth size
synth:
	@$(SYNTH)

# Cells and registers by module of one unit, without timing
size:
	@$(SIZE) $(U)

.PHONY: pnr gatesim
# Every unit laid out, then the netlist of make synth at gate level
pnr:
	@status=0; $(PNR) || status=1; $(GATESIM) || status=1; exit $$status

gatesim:
	@$(GATESIM)

formal:
	@scripts/run_formal.sh

cpsnr:
	python3 dv/model/cpsnr.py

.PHONY: precision
precision:
	python3 dv/model/precision.py

# Noise filter PSNR and mean level per scene, filter on and off
.PHONY: tnr-psnr
tnr-psnr:
	python3 dv/model/tnr_psnr.py

mutants: test
	@tools/run_mutants.sh

.PHONY: full
# Tests of full-size frames, outside CI
full:
	@TEST_LISTS='dv/lists/*.full' TEST_OUT=build/full $(TEST_RUNNER) '$(T)'

.PHONY: perf
perf:
	@scripts/perf.sh

.PHONY: coverage
coverage:
	@scripts/coverage.sh

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf build

# The continuous-integration command, its stages side by side
check:
	@scripts/check.sh
