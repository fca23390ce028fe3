# Unit synthesis and static timing on ASAP7

SYNTH_TOPS := $(if $(TOP),$(TOP),$(sort $(basename $(notdir $(wildcard rtl/*.f)))))

.PHONY: synth

# Synthesize one unit at a time and tabulate the figures
synth:
	@test -n "$(SYNTH_TOPS)" || { echo "synth: no rtl/*.f file list found"; exit 1; }
	@failed=""; \
	for top in $(SYNTH_TOPS); do \
	  rc=0; syn/synth.sh $$top || rc=$$?; \
	  if [ $$rc -ne 0 ]; then failed="$$failed $$top"; fi; \
	done; \
	echo; \
	printf "%-16s %10s %9s %12s %7s %18s %18s %8s %9s\n" top cells flops "area um2" macros "WC setup slack ps" \
	  "BC hold slack ps" "time s" "peak MB"; \
	for top in $(SYNTH_TOPS); do \
	  summary=build/synth/$$top/summary.txt; \
	  if [ -f $$summary ]; then \
	    awk -v top=$$top '{ value[$$1] = $$2 } END { printf "%-16s %10s %9s %12s %7s %18s %18s %8s %9s\n", top, \
	      value["cells"], value["flops"], value["area_um2"], value["macros"], value["wc_setup_slack_ps"], \
	      value["bc_hold_slack_ps"], value["total_seconds"], value["synth_peak_mb"] }' $$summary; \
	  elif [ -f build/synth/$$top/stopped.txt ]; then \
	    printf "%-16s %10s %9s %12s %7s %18s %18s %8s %9s\n" $$top - - - - "stopped" "stopped" \
	      $$(awk '{ print $$2, $$3 }' build/synth/$$top/stopped.txt); \
	  else \
	    printf "%-16s %10s %9s %12s %7s %18s %18s %8s %9s\n" $$top - - - - "no result" "no result" - -; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "synth FAILED:$$failed"; exit 1; fi; \
	echo "synth passed: $(SYNTH_TOPS)"

# Units that each top is assembled from, with the parameters its instances take
SYNTH_CORE_UNITS := jv_axi jv_refc jv_ipre jv_ime jv_fme jv_md jv_pred jv_rec jv_recw jv_rc
SYNTH_UNITS_jv_frame := jv_src $(SYNTH_CORE_UNITS)
SYNTH_UNITS_jv_stream := jv_stream_src $(SYNTH_CORE_UNITS)

.PHONY: synth-top

# Time a top assembled from the netlists of its units, which make synth must have produced
synth-top:
	@test -n "$(SYNTH_UNITS_$(TOP))" || { echo "synth-top: give TOP=jv_frame or TOP=jv_stream"; exit 1; }
	syn/top.sh $(TOP) $(SYNTH_UNITS_$(TOP))
