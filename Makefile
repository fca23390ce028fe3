# Jacinth-VENC checks

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

J ?= $(shell nproc)
ELAB_J ?= $(J)
MODEL_J ?= 2
T ?=
TOPS := $(sort $(basename $(notdir $(wildcard rtl/*.f))))
SBY_FILES := $(sort $(wildcard dv/formal/*/*.sby))

.PHONY: lint test test-long elab formal mutants gate ci clean $(addprefix lint-,$(TOPS)) $(addprefix elab-,$(TOPS))

# Lint every build with Verilator -Wall and with slang as Verilog-2005, the builds in parallel
lint:
	@test -n "$(TOPS)" || { echo "lint: no rtl/*.f file list found"; exit 1; }
	@mkdir -p build/lint
	@$(MAKE) --no-print-directory -k -j $(J) $(addprefix lint-,$(TOPS)) || { echo "lint FAILED"; exit 1; }
	@echo "lint passed: $(TOPS)"

$(addprefix lint-,$(TOPS)): lint-%:
	@log=build/lint/$*.log; failed=""; start=$$SECONDS; \
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/$*.f --top-module $* > $$log 2>&1 || failed="$$failed verilator"; \
	slang --std 1364-2005 -Werror -q -f rtl/$*.f --top $* >> $$log 2>&1 || failed="$$failed slang"; \
	if [ -n "$$failed" ]; then \
	  echo "lint: $* FAILED in$$failed, log $$log"; cat $$log; exit 1; \
	fi; \
	echo "lint: $* passed in $$((SECONDS - start)) s"

# Reference-model unit tests, then every testbench. The model tests run beside the testbenches in MODEL_J
# processes of their own, one test class each, because the testbench builds leave CPUs idle at first
test:
	@mkdir -p build; model=""; rc=0; \
	if [ -z "$(T)" ]; then \
	  echo "test: reference model unit tests started in $(MODEL_J) processes, log build/model_tests.log"; \
	  python3 dv/model/run_unit_tests.py -j $(MODEL_J) > build/model_tests.log 2>&1 & model=$$!; \
	fi; \
	python3 dv/run_tests.py -j $(J) --summary build/test_summary.json $(foreach name,$(T),--only $(name)) || rc=$$?; \
	if [ -n "$$model" ]; then \
	  if wait $$model; then \
	    echo "test: reference model unit tests passed: $$(grep -E '^Ran [0-9]+ tests' build/model_tests.log)"; \
	  else \
	    echo "test: reference model unit tests FAILED"; cat build/model_tests.log; rc=1; \
	  fi; \
	fi; \
	exit $$rc

# The long runs outside CI: the lines of each test's long_runs file
test-long:
	@mkdir -p build
	python3 dv/run_tests.py -j $(J) --long --summary build/test_long_summary.json $(foreach name,$(T),--only $(name))

# Elaborate every build in Yosys and reject latches, loops, undriven and multiply driven nets, the builds in
# parallel
elab:
	@test -n "$(TOPS)" || { echo "elab: no rtl/*.f file list found"; exit 1; }
	@mkdir -p build/elab
	@$(MAKE) --no-print-directory -k -j $(J) $(addprefix elab-,$(TOPS)) || { echo "elab FAILED"; exit 1; }
	@echo "elab passed: $(TOPS)"

# Units that a larger build takes as black boxes in elab, because their own file lists check them at the
# parameters that build uses
ELAB_UNITS := jv_axi jv_fme jv_ime jv_ipre jv_md jv_pred jv_rc jv_rec jv_recw jv_refc jv_src jv_stream_src
elab-jv_frame elab-jv_stream: ELAB_BLACKBOX = $(ELAB_UNITS)
elab-jv_rec: ELAB_BLACKBOX = jv_rec_core jv_rec_syntax

$(addprefix elab-,$(TOPS)): elab-%:
	@start=$$SECONDS; \
	if TMPDIR=/tmp ELAB_TOP=$* ELAB_BLACKBOX="$(ELAB_BLACKBOX)" yosys -q -l build/elab/$*.log -c syn/elab.tcl > /dev/null; then \
	  echo "elab: $* passed in $$((SECONDS - start)) s"; \
	else \
	  echo "elab: $* FAILED in $$((SECONDS - start)) s, log build/elab/$*.log"; \
	  grep -E "^(ERROR|Warning)" build/elab/$*.log | head -40; \
	  exit 1; \
	fi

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

# Check the netlist of one unit from X through reset in Icarus, and run its listed testbench run on it in
# Verilator
gate:
	@test -n "$(TOP)" || { echo "gate: give TOP=<unit>, and NETLIST=<file> for a netlist other than make synth's"; exit 1; }
	syn/gate.sh $(TOP) $(NETLIST)

# Run a command and write the CPU seconds of it and its children to the file named first
CPU_TIMED := python3 -c 'import resource, subprocess, sys; rc = subprocess.call(sys.argv[2:]); \
  usage = resource.getrusage(resource.RUSAGE_CHILDREN); \
  open(sys.argv[1], "w").write(f"{usage.ru_utime + usage.ru_stime:.0f}\n"); sys.exit(rc)'

# Run the CI checks and report the wall and CPU time of each. Lint goes first, as the quickest to fail. Elab
# runs at low priority beside test, so that it takes the CPUs that the last long runs leave idle, and mutants
# go last, because they start from the test builds.
ci:
	@start=$$SECONDS; mkdir -p build; rm -f build/ci_*.cpu; \
	began=$$SECONDS; echo "ci: make lint started"; \
	$(CPU_TIMED) build/ci_lint.cpu $(MAKE) --no-print-directory lint J=$(J) || { echo "ci: make lint FAILED after $$((SECONDS - began)) s"; exit 1; }; \
	lint_time=$$((SECONDS - began)); echo "ci: make lint passed in $$lint_time s, $$(cat build/ci_lint.cpu) CPU-s"; \
	began=$$SECONDS; echo "ci: make test and make elab started"; \
	( $(CPU_TIMED) build/ci_elab.cpu nice -n 10 $(MAKE) --no-print-directory elab J=$(ELAB_J); echo $$? > build/ci_elab.rc; \
	  echo $$((SECONDS - began)) > build/ci_elab.seconds ) & elab_pid=$$!; \
	test_rc=0; $(CPU_TIMED) build/ci_test.cpu $(MAKE) --no-print-directory test J=$(J) || test_rc=$$?; \
	test_time=$$((SECONDS - began)); wait $$elab_pid; \
	elab_rc=$$(cat build/ci_elab.rc 2> /dev/null || echo 1); elab_time=$$(cat build/ci_elab.seconds 2> /dev/null || echo 0); \
	if [ $$test_rc -ne 0 ]; then echo "ci: make test FAILED after $$test_time s"; exit 1; fi; \
	echo "ci: make test passed in $$test_time s, $$(cat build/ci_test.cpu) CPU-s"; \
	if [ "$$elab_rc" != "0" ]; then echo "ci: make elab FAILED after $$elab_time s"; exit 1; fi; \
	echo "ci: make elab passed in $$elab_time s, $$(cat build/ci_elab.cpu) CPU-s, beside make test"; \
	began=$$SECONDS; echo "ci: make mutants started"; \
	$(CPU_TIMED) build/ci_mutants.cpu $(MAKE) --no-print-directory mutants J=$(J) || { echo "ci: make mutants FAILED after $$((SECONDS - began)) s"; exit 1; }; \
	mutants_time=$$((SECONDS - began)); echo "ci: make mutants passed in $$mutants_time s, $$(cat build/ci_mutants.cpu) CPU-s"; \
	echo "ci: passed in $$((SECONDS - start)) s on $$(nproc) CPUs with J=$(J): lint $$lint_time s, test $$test_time s, elab $$elab_time s beside test, mutants $$mutants_time s"; \
	echo "ci: CPU-s: lint $$(cat build/ci_lint.cpu), test $$(cat build/ci_test.cpu), elab $$(cat build/ci_elab.cpu), mutants $$(cat build/ci_mutants.cpu)"

clean:
	rm -rf build obj_dir

include syn/synth.mk
include syn/pnr.mk
