# Unit synthesis and static timing on ASAP7

# Every unit is synthesized on its own, largest first so that the long runs start early. jv_rec and the two
# tops do not fit a flat synthesis in 24 GB, so they are timed from the timing models of their units.
SYNTH_UNITS := jv_ime jv_fme jv_pred jv_md jv_rec_core jv_ipre jv_refc jv_xfm jv_stream_src jv_src jv_x4 \
  jv_quant jv_rec_syntax jv_axi jv_recw jv_rc jv_ctl jv_ring
SYNTH_ASSEMBLED := jv_rec jv_frame jv_stream
SYNTH_UNITS_jv_rec := jv_rec_core jv_rec_syntax
SYNTH_CORE_UNITS := jv_axi jv_refc jv_ipre jv_ime jv_fme jv_md jv_pred jv_rec_core jv_rec_syntax jv_recw jv_rc
SYNTH_UNITS_jv_frame := jv_src $(SYNTH_CORE_UNITS)
SYNTH_UNITS_jv_stream := jv_stream_src $(SYNTH_CORE_UNITS)

# Runs at once, and the time limit of one unit in seconds. The largest units peak near 12 GB in timing.
SYNTH_J ?= 2
SYNTH_LIMIT ?= 10800

SYNTH_MISSING := $(filter-out $(SYNTH_UNITS) $(SYNTH_ASSEMBLED),$(TOPS))
SYNTH_SELECTED := $(if $(TOP),$(filter $(TOP),$(SYNTH_UNITS)),$(SYNTH_UNITS))
SYNTH_SELECTED_TOPS := $(if $(TOP),$(filter $(TOP),$(SYNTH_ASSEMBLED)),$(SYNTH_ASSEMBLED))
SYNTH_ROW := "%-16s %10s %9s %12s %7s %18s %18s %8s %9s\n"

.PHONY: synth synth-top $(addprefix synth-unit-,$(SYNTH_UNITS)) $(addprefix synth-top-,$(SYNTH_ASSEMBLED))

# Synthesize the units, time the assembled levels and tabulate the figures
synth:
	@test -z "$(SYNTH_MISSING)" || { echo "synth: file lists with no synthesis: $(SYNTH_MISSING)"; exit 1; }
	@test -n "$(SYNTH_SELECTED)$(SYNTH_SELECTED_TOPS)" || { echo "synth: $(TOP) is not a unit or top"; exit 1; }
	@mkdir -p build/synth; rm -f build/synth/*.rc; start=$$SECONDS; \
	$(MAKE) --no-print-directory -k -j $(SYNTH_J) $(addprefix synth-unit-,$(SYNTH_SELECTED)) || true; \
	for top in $(SYNTH_SELECTED_TOPS); do \
	  $(MAKE) --no-print-directory synth-top-$$top || true; \
	done; \
	failed=""; echo; \
	printf $(SYNTH_ROW) block cells flops "area um2" macros "WC setup slack ps" \
	  "BC hold slack ps" "time s" "peak MB"; \
	for block in $(SYNTH_SELECTED) $(addsuffix _assembled,$(SYNTH_SELECTED_TOPS)); do \
	  rc=$$(cat build/synth/$$block.rc 2> /dev/null || echo 1); \
	  summary=build/synth/$$block/summary.txt; \
	  if [ -f $$summary ] && [ "$$rc" != 1 ]; then \
	    awk -v block=$$block -v row=$(SYNTH_ROW) '{ value[$$1] = $$2 } END { printf row, block, \
	      value["cells"], value["flops"], value["area_um2"] ? value["area_um2"] : "-", value["macros"], \
	      value["wc_setup_slack_ps"], value["bc_hold_slack_ps"], value["total_seconds"], \
	      value["synth_peak_mb"] ? value["synth_peak_mb"] : "-" }' $$summary; \
	  elif [ -f build/synth/$$block/stopped.txt ]; then \
	    printf $(SYNTH_ROW) $$block - - - - "stopped" "stopped" \
	      $$(awk '{ print $$2, $$3 }' build/synth/$$block/stopped.txt); \
	  else \
	    printf $(SYNTH_ROW) $$block - - - - "no result" "no result" - -; \
	  fi; \
	  if [ "$$rc" != 0 ]; then failed="$$failed $$block"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "synth FAILED after $$((SECONDS - start)) s:$$failed"; exit 1; fi; \
	echo "synth passed in $$((SECONDS - start)) s"

# Map each unit module by module, so that layout can take its modules from the netlist
$(addprefix synth-unit-,$(SYNTH_UNITS)): synth-unit-%:
	@rc=0; HIER=1 SYNTH_LIMIT=$(SYNTH_LIMIT) syn/synth.sh $* || rc=$$?; echo $$rc > build/synth/$*.rc

# Time a level assembled from its glue netlist and unit timing models, which must exist
$(addprefix synth-top-,$(SYNTH_ASSEMBLED)): synth-top-%:
	@rc=0; syn/top.sh $* $(SYNTH_UNITS_$*) || rc=$$?; echo $$rc > build/synth/$*_assembled.rc

synth-top:
	@test -n "$(filter $(TOP),$(SYNTH_ASSEMBLED))" || { echo "synth-top: give TOP= one of $(SYNTH_ASSEMBLED)"; exit 1; }
	@mkdir -p build/synth; $(MAKE) --no-print-directory synth-top-$(TOP); exit $$(cat build/synth/$(TOP)_assembled.rc)
