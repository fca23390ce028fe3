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
	printf "%-16s %10s %12s %7s %18s %18s %8s\n" top cells "area um2" macros "WC setup slack ps" "BC hold slack ps" "time s"; \
	for top in $(SYNTH_TOPS); do \
	  summary=build/synth/$$top/summary.txt; \
	  if [ -f $$summary ]; then \
	    awk -v top=$$top '{ value[$$1] = $$2 } END { printf "%-16s %10s %12s %7s %18s %18s %8s\n", top, value["cells"], \
	      value["area_um2"], value["macros"], value["wc_setup_slack_ps"], value["bc_hold_slack_ps"], \
	      value["total_seconds"] }' $$summary; \
	  elif [ -f build/synth/$$top/stopped.txt ]; then \
	    printf "%-16s %10s %12s %7s %18s %18s %8s\n" $$top - - - "stopped" "stopped" \
	      $$(awk '{ print $$2 }' build/synth/$$top/stopped.txt); \
	  else \
	    printf "%-16s %10s %12s %7s %18s %18s %8s\n" $$top - - - "no result" "no result" -; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "synth FAILED:$$failed"; exit 1; fi; \
	echo "synth passed: $(SYNTH_TOPS)"
