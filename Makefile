# Jacinth-VENC checks

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

J ?= $(shell nproc)
T ?=
TOPS := $(sort $(basename $(notdir $(wildcard rtl/*.f))))
SBY_FILES := $(sort $(wildcard dv/formal/*/*.sby))

.PHONY: lint test elab formal mutants ci clean

# Lint every build with Verilator -Wall and with slang as Verilog-2005
lint:
	@test -n "$(TOPS)" || { echo "lint: no rtl/*.f file list found"; exit 1; }
	@failed=""; \
	for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f rtl/$$top.f --top-module $$top || failed="$$failed verilator:$$top"; \
	  echo "lint: slang $$top"; \
	  slang --std 1364-2005 -Werror -q -f rtl/$$top.f --top $$top || failed="$$failed slang:$$top"; \
	done; \
	if [ -n "$$failed" ]; then echo "lint FAILED:$$failed"; exit 1; fi; \
	echo "lint passed: $(TOPS)"

# Build and run every testbench under dv/tests
# Reference-model unit tests, then every testbench
test:
	@if [ -z "$(T)" ]; then echo "test: reference model unit tests"; \
	  cd dv/model && python3 -m unittest discover -s tests -t . ; fi
	python3 dv/run_tests.py -j $(J) $(foreach name,$(T),--only $(name))

# Elaborate every build in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@test -n "$(TOPS)" || { echo "elab: no rtl/*.f file list found"; exit 1; }
	@mkdir -p build/elab; failed=""; \
	for top in $(TOPS); do \
	  echo "elab: $$top"; start=$$SECONDS; \
	  if TMPDIR=/tmp ELAB_TOP=$$top yosys -q -l build/elab/$$top.log -c syn/elab.tcl > /dev/null; then \
	    echo "elab: $$top passed in $$((SECONDS - start)) s"; \
	  else \
	    echo "elab: $$top FAILED in $$((SECONDS - start)) s, log build/elab/$$top.log"; \
	    grep -E "^(ERROR|Warning)" build/elab/$$top.log | head -40; \
	    failed="$$failed $$top"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "elab FAILED:$$failed"; exit 1; fi

# Run every SymbiYosys job from the repository root and require PASS of each task
formal:
	@test -n "$(SBY_FILES)" || { echo "formal: no dv/formal/*/*.sby found"; exit 1; }
	@mkdir -p build/formal; failed=""; \
	for sby in $(SBY_FILES); do \
	  name=$$(basename $$(dirname $$sby))_$$(basename $$sby .sby); \
	  echo "formal: $$sby"; start=$$SECONDS; \
	  rc=0; TMPDIR=/tmp sby -f --prefix build/formal/$$name $$sby > build/formal/$$name.log 2>&1 || rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" build/formal/$$name.log \
	     && ! grep -qE "DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)" build/formal/$$name.log; then \
	    echo "formal: $$sby PASS in $$((SECONDS - start)) s"; \
	  else \
	    echo "formal: $$sby FAILED (rc $$rc) in $$((SECONDS - start)) s, log build/formal/$$name.log"; \
	    tail -20 build/formal/$$name.log; \
	    failed="$$failed $$sby"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal FAILED:$$failed"; exit 1; fi

# Apply every mutant of the table to a copy and run its test
mutants:
	python3 dv/mutants/run.py -j $(J)

# Run the CI checks in order, stopping at the first failure
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) mutants

clean:
	rm -rf build obj_dir

include syn/synth.mk
