# Block layout on ASAP7

# Blocks that make pnr lays out: every unit of make synth, smallest first, or <unit>.<module> for one module of
# a unit's hierarchical netlist. A unit past 40,000 cells after make synth fails at once.
PNR_BLOCKS ?= jv_ring jv_ctl jv_rc jv_recw jv_axi jv_rec_syntax jv_quant jv_src jv_stream_src jv_x4 jv_xfm \
  jv_refc jv_ipre jv_md jv_ime jv_rec_core jv_pred jv_fme
PNR_JOBS ?= 2
BLOCK ?=
PNR_RUN := $(if $(BLOCK),$(BLOCK),$(PNR_BLOCKS))
PNR_ROW := "%-22s %-6s %8s %10s %13s %6s %9s %9s %9s %9s %5s %7s %8s\n"

.PHONY: pnr $(addprefix pnr-,$(PNR_RUN))

# Lay out PNR_JOBS blocks at a time, then tabulate every block and fail on any block without a pass
pnr:
	@test -n "$(PNR_RUN)" || { echo "pnr: no block given"; exit 1; }
	@mkdir -p build/pnr
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_RUN)) || true
	@echo; failed=""; \
	printf $(PNR_ROW) block result cells "area um2" "die um" macros "WC setup" "WC hold" "BC setup" "BC hold" \
	  DRC "time s" "peak MB"; \
	for block in $(PNR_RUN); do \
	  summary=build/pnr/$$block/summary.txt; \
	  if [ ! -f $$summary ]; then \
	    printf $(PNR_ROW) $$block "none" - - - - - - - - - - -; failed="$$failed $$block"; continue; \
	  fi; \
	  awk -v row=$(PNR_ROW) '{ value[$$1] = $$2 } END { printf row, value["block"], value["result"], value["cells"], \
	    value["area_um2"], value["die_um"], value["macros"], value["wc_setup_slack_ps"], value["wc_hold_slack_ps"], \
	    value["bc_setup_slack_ps"], value["bc_hold_slack_ps"], value["drc_violations"], value["run_seconds"], \
	    value["peak_mb"] }' $$summary; \
	  grep -q "^result pass$$" $$summary || failed="$$failed $$block"; \
	done; \
	for block in $$failed; do \
	  if [ -f build/pnr/$$block/summary.txt ]; then \
	    sed -n "s/^failure /pnr: $$block: /p" build/pnr/$$block/summary.txt; \
	  else \
	    echo "pnr: $$block: no result"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr FAILED:$$failed"; exit 1; fi; \
	echo "pnr passed: $(PNR_RUN)"

$(addprefix pnr-,$(PNR_RUN)): pnr-%:
	@rm -f build/pnr/$*/summary.txt
	@syn/pnr.sh $*
