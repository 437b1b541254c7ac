# Layout with laypnr under the stock OpenROAD flow scripts, unit by unit.

PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CORES ?= 2
PNR_CONFIG := pnr/config.mk
PNR_VARIANT := base

# UNITS
# The synthesis jobs laid out one by one. The SECDED decoder has no clock of
# its own and is laid out inside every RAM wrapper that uses it.

PNR_UNITS ?= $(filter-out wg_secded_dec,$(SYNTH_UNITS))

# The whole top at the formal build's size, from the same configuration and
# constraints. It is laid out first, and is checked for equivalence by the
# rules of the top's netlists rather than by pnr-eq.
PNR_TOPS ?= $(SYNTH_TOPS)

# The formal build laid out with its units kept as modules. It takes the
# composed netlist of gates-formal, and its routed netlist is proved unit by
# unit and glue by eq-top-netlist, which pnr does not run.
PNR_HIER_TOPS := top_formal_hier
PNR_TOP_top_formal_hier := wg_top
PNR_NETLIST_top_formal_hier = $(GATES_DIR)/top_formal/wg_top.v
PNR_BUILD_top_formal_hier := formal

PNR_JOBS := $(PNR_TOPS) $(PNR_HIER_TOPS) $(PNR_UNITS)

# Every step of such a job first tells laypnr to keep the module ports
PNR_STEPS := FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO IO_PLACEMENT GLOBAL_PLACE \
  RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL FINAL_REPORT
pnr_hier_hooks = $(if $(filter $1,$(PNR_HIER_TOPS)),$(foreach step,$(PNR_STEPS),PRE_$(step)_TCL=$(CURDIR)/tools/pnr_keep_modules.tcl))

pnr_top = $(or $(PNR_TOP_$1),$(call synth_top,$1))
pnr_netlist = $(or $(PNR_NETLIST_$1),$(SYNTH_DIR)/units/$1/$(call synth_top,$1).v)

pnr_results = $(abspath $(PNR_DIR)/$1)/results/asap7/$1/$(PNR_VARIANT)
pnr_reports = $(abspath $(PNR_DIR)/$1)/reports/asap7/$1/$(PNR_VARIANT)

# The flow's synthesis is skipped: the netlist and constraints of synthesis
# are put where the flow keeps its own, and make is told they are up to date.
# The flow runs its own steps one at a time, because its rules for the
# constraints of a stage name files that an earlier stage writes on the side,
# and a parallel make stops on them ("No rule to make target").
pnr_flow = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)/$1) FLOW_VARIANT=$(PNR_VARIANT) \
	NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v laypnr) \
	PNR_ROOT=$(CURDIR) PNR_UNIT=$1 PNR_TOP=$(call pnr_top,$1) \
	PNR_NETLIST=$(abspath $(call pnr_netlist,$1)) $(call pnr_hier_hooks,$1) \
	-o $(call pnr_results,$1)/1_2_yosys.v -o $(call pnr_results,$1)/1_2_yosys.sdc

PNR_FIGURE_NAMES := cells macros area_um2 die_um nets routed_nets wiring_faults drc setup_wc hold_bc setup_bc hold_wc \
  reset_checks recovery_wc removal_bc recovery_bc removal_wc wall_s
PNR_RESET_NAMES := recovery_wc removal_bc recovery_bc removal_wc

.PHONY: pnr pnr-units pnr-eq

# RUNS
# The flow, the reading of its figures and the verdict are kept apart, so a
# change to the report does not lay the unit out again.

# A synthesis made on the way to a layout is kept, or make deletes it as an
# intermediate file once the layout is done.
.PRECIOUS: $(SYNTH_DIR)/units/%/summary.tsv
.PRECIOUS: $(PNR_DIR)/%/flow.done $(PNR_DIR)/%/figures.txt $(PNR_DIR)/%/netlist_check.txt $(PNR_DIR)/%/verdict.txt
.PRECIOUS: $(PNR_DIR)/%/gds.done $(PNR_DIR)/%/gds_check.txt

define pnr_run
	@command -v laypnr >/dev/null || { echo "pnr: laypnr not found"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME has no flow Makefile"; exit 1; }
	@test -f $(call pnr_netlist,$1) || { echo "pnr $1: no netlist $(call pnr_netlist,$1)"; exit 1; }
	@rm -rf $(PNR_DIR)/$1 && mkdir -p $(call pnr_results,$1)
	@cp $(call pnr_netlist,$1) $(call pnr_results,$1)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(call pnr_results,$1)/1_2_yosys.sdc
	@echo "pnr $1: $(PNR_DIR)/$1"
	@start=$$(date +%s); \
	if ! $(call pnr_flow,$1) $(call pnr_results,$1)/6_final.v $(call pnr_results,$1)/6_final.sdc \
	     > $(PNR_DIR)/$1/flow.log 2>&1; then \
	  tail -n 40 $(PNR_DIR)/$1/flow.log; echo "pnr $1: flow FAILED"; exit 1; \
	fi; \
	echo "wall_s $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$1/flow.done
endef

$(PNR_DIR)/%/flow.done: $(SYNTH_DIR)/units/%/summary.tsv $(PNR_CONFIG) pnr/units/%.mk $(SYNTH_SDC)
	$(call pnr_run,$*)

# A job on a composed netlist builds it first
$(foreach job,$(PNR_HIER_TOPS),$(PNR_DIR)/$(job)/flow.done): $(PNR_DIR)/%/flow.done: $(SYNTH_DEPS) $(PNR_CONFIG) pnr/units/%.mk
	@$(MAKE) -s --no-print-directory gates-$(PNR_BUILD_$*)
	$(call pnr_run,$*)

# A unit passes when every figure was read, all nets are routed, the router
# and the wiring check find nothing, no slack is negative at either corner,
# the routed netlist has no undriven load, multiple driver or unconnected
# input pin, and the merged GDS passes its check. Recovery and removal may
# read none only in a job whose settings declare no timed reset pin, and
# such a job must then have none.

$(PNR_DIR)/%/figures.txt: $(PNR_DIR)/%/flow.done pnr/report.tcl
	@rm -f $@ $(PNR_DIR)/$*/figures.part
	@if ! PNR_FIGURES=$(abspath $(PNR_DIR)/$*/figures.part) $(call pnr_flow,$*) run \
	     RUN_SCRIPT=$(abspath pnr/report.tcl) RUN_LOG_NAME_STEM=pnr_report > $(PNR_DIR)/$*/report.log 2>&1; then \
	  tail -n 40 $(PNR_DIR)/$*/report.log; echo "pnr $*: report FAILED"; exit 1; \
	fi
	@if grep -E '^(Error|\[ERROR)' $(PNR_DIR)/$*/report.log; then echo "pnr $*: report FAILED"; exit 1; fi
	@cat $< >> $(PNR_DIR)/$*/figures.part
	@mv $(PNR_DIR)/$*/figures.part $@

$(PNR_DIR)/%/verdict.txt: $(PNR_DIR)/%/figures.txt $(PNR_DIR)/%/netlist_check.txt $(PNR_DIR)/%/gds_check.txt
	@awk -v unit=$* -v names="$(PNR_FIGURE_NAMES) $(PNR_CHECK_NAMES) $(PNR_GDS_NAMES)" -v reset="$(PNR_RESET_NAMES)" ' \
	  { value[$$1] = $$2 } \
	  END { \
	    bad = ""; n = split(names, list, " "); \
	    split(reset, reset_list, " "); for (i in reset_list) is_reset[reset_list[i]] = 1; \
	    for (i = 1; i <= n; i++) { \
	      name = list[i]; \
	      if (!(name in value)) { bad = bad " " name "-missing"; continue } \
	      if (name == "die_um" || name == "reset_checks" || (name in is_reset && value[name] == "none")) continue; \
	      if (value[name] !~ /^-?[0-9]+(\.[0-9]+)?$$/) bad = bad " " name "-unread"; \
	    } \
	    if (bad == "" && value["reset_checks"] != "timed" && value["reset_checks"] != "none") bad = bad " reset_checks-unread"; \
	    if (bad == "") { \
	      if (value["routed_nets"] != value["nets"] || value["nets"] == 0) bad = bad " unrouted"; \
	      if (value["wiring_faults"] != 0) bad = bad " wiring"; \
	      if (value["drc"] != 0) bad = bad " drc"; \
	      if (value["setup_wc"] < 0) bad = bad " setup-WC"; \
	      if (value["setup_bc"] < 0) bad = bad " setup-BC"; \
	      if (value["hold_bc"] < 0) bad = bad " hold-BC"; \
	      if (value["hold_wc"] < 0) bad = bad " hold-WC"; \
	      untimed = 0; timed = 0; \
	      for (name in is_reset) { if (value[name] == "none") untimed++; else timed++ } \
	      if (value["reset_checks"] == "timed" && untimed > 0) bad = bad " reset-untimed"; \
	      if (value["reset_checks"] == "none" && timed > 0) bad = bad " reset-timed"; \
	      if (value["recovery_wc"] != "none" && value["recovery_wc"] < 0) bad = bad " recovery-WC"; \
	      if (value["recovery_bc"] != "none" && value["recovery_bc"] < 0) bad = bad " recovery-BC"; \
	      if (value["removal_bc"] != "none" && value["removal_bc"] < 0) bad = bad " removal-BC"; \
	      if (value["removal_wc"] != "none" && value["removal_wc"] < 0) bad = bad " removal-WC"; \
	      if (value["undriven"] != 0) bad = bad " undriven"; \
	      if (value["multidriven"] != 0) bad = bad " multidriven"; \
	      if (value["unconnected"] != 0) bad = bad " unconnected"; \
	      if (value["gds_top_faults"] != 0) bad = bad " gds-top"; \
	      if (value["gds_undefined"] != 0) bad = bad " gds-undefined"; \
	      if (value["gds_empty"] != 0) bad = bad " gds-empty"; \
	      if (value["gds_miscounted"] != 0) bad = bad " gds-miscounted"; \
	    } \
	    print (bad == "" ? "met" : "missed" bad); \
	  }' $^ > $@
	@echo "pnr $*: $$(cat $@)"

# NETLIST CHECK
# The routed netlist is read back with the Liberty files that the flow read
# at its own corner, macros included. The old verdict goes first, so a check
# that fails leaves no stale met behind.

PNR_CHECK_NAMES := undriven multidriven unconnected

# Make does not remake a missing intermediate file, and a deleted result
# would then leave an old verdict standing.
.NOTINTERMEDIATE: $(PNR_DIR)/%/netlist_check.txt

$(PNR_DIR)/%/netlist_check.txt: $(PNR_DIR)/%/flow.done pnr/netlist_check.py
	@rm -f $@ $(PNR_DIR)/$*/verdict.txt
	@command -v yosys >/dev/null || { echo "pnr $*: yosys not found"; exit 1; }
	@libs=$$($(call pnr_flow,$*) print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: //p') || libs=; \
	if [ -z "$$libs" ]; then echo "pnr $*: the flow names no Liberty files"; exit 1; fi; \
	if ! python3 pnr/netlist_check.py --top $(call pnr_top,$*) --netlist $(call pnr_results,$*)/6_final.v \
	     --work $(PNR_DIR)/$*/netlist_check --out $@ $$libs > $(PNR_DIR)/$*/netlist_check.log 2>&1; then \
	  tail -n 20 $(PNR_DIR)/$*/netlist_check.log; echo "pnr $*: netlist check FAILED"; exit 1; \
	fi

# GDS
# The flow's own merge writes 6_final.gds from the final DEF and the cells'
# GDS, and fails on an empty cell that the platform's GDS_ALLOW_EMPTY does
# not allow. The fakeram macros have no GDS and stay empty. The merged file
# is then read back and checked against the routed netlist.

PNR_GDS_NAMES := gds_top_faults gds_undefined gds_empty gds_miscounted

.NOTINTERMEDIATE: $(PNR_DIR)/%/gds_check.txt

$(PNR_DIR)/%/gds.done: $(PNR_DIR)/%/flow.done
	@rm -f $@ $(PNR_DIR)/$*/verdict.txt $(call pnr_results,$*)/6_1_merged.gds $(call pnr_results,$*)/6_final.gds
	@command -v klayout >/dev/null || { echo "pnr $*: klayout not found"; exit 1; }
	@start=$$(date +%s); \
	if ! $(call pnr_flow,$*) $(call pnr_results,$*)/6_final.gds > $(PNR_DIR)/$*/gds.log 2>&1; then \
	  tail -n 40 $(PNR_DIR)/$*/gds.log; echo "pnr $*: GDS merge FAILED"; exit 1; \
	fi; \
	echo "merge_s $$(( $$(date +%s) - start ))" > $@

$(PNR_DIR)/%/gds_check.txt: $(PNR_DIR)/%/gds.done pnr/gds_check.py
	@rm -f $@ $(PNR_DIR)/$*/verdict.txt
	@allow=$$($(call pnr_flow,$*) print-GDS_ALLOW_EMPTY 2>/dev/null | sed -n 's/^GDS_ALLOW_EMPTY: //p') || allow=; \
	if ! python3 pnr/gds_check.py --top $(call pnr_top,$*) --gds $(call pnr_results,$*)/6_final.gds \
	     --netlist $(call pnr_results,$*)/6_final.v --allow-empty "$$allow" --out $@ > $(PNR_DIR)/$*/gds_check.log 2>&1; then \
	  tail -n 20 $(PNR_DIR)/$*/gds_check.log; echo "pnr $*: GDS check FAILED"; exit 1; \
	fi
	@cat $< >> $@

# TABLE

# The cells of synthesis are the last row of the job's summary. The GDS
# column sums the four fault counts of the GDS check.
pnr_table = { \
	printf '%-20s %8s %8s %6s %10s %12s %9s %9s %9s %9s %11s %10s %11s %10s %5s %15s %8s %11s %11s %4s %6s %7s  %s\n' unit synth cells macros area_um2 die_um \
	  setup_wc hold_bc setup_bc hold_wc recovery_wc removal_bc recovery_bc removal_wc drc routed undriven multidriven unconnected gds wall_s merge_s verdict; \
	for unit in $1; do \
	  figures=$(PNR_DIR)/$$unit/figures.txt; check=$(PNR_DIR)/$$unit/netlist_check.txt; gds=$(PNR_DIR)/$$unit/gds_check.txt; verdict=$(PNR_DIR)/$$unit/verdict.txt; \
	  synth=$$(tail -n 1 $(SYNTH_DIR)/units/$$unit/summary.tsv 2>/dev/null | cut -f 7 || true); \
	  if [ -f $$verdict ]; then \
	    { cat $$figures; cat $$check $$gds 2>/dev/null || true; } | awk -v unit=$$unit -v synth="$${synth:--}" -v verdict="$$(cat $$verdict)" '{ v[$$1] = $$2 } END { \
	      gds = v["gds_top_faults"] + v["gds_undefined"] + v["gds_empty"] + v["gds_miscounted"]; \
	      printf "%-20s %8s %8s %6s %10s %12s %9s %9s %9s %9s %11s %10s %11s %10s %5s %15s %8s %11s %11s %4s %6s %7s  %s\n", unit, synth, v["cells"], v["macros"], v["area_um2"], v["die_um"], \
	        v["setup_wc"], v["hold_bc"], v["setup_bc"], v["hold_wc"], v["recovery_wc"], v["removal_bc"], v["recovery_bc"], v["removal_wc"], \
	        v["drc"], v["routed_nets"] "/" v["nets"], v["undriven"], v["multidriven"], v["unconnected"], gds, v["wall_s"], v["merge_s"], verdict }'; \
	  else \
	    printf '%-20s %s\n' $$unit 'no result (flow, report or GDS merge failed)'; \
	  fi; \
	done; } | tee $2

# Jobs run in the order of PNR_JOBS, two at a time with -j2. Each job runs
# on when another fails, and the table then fails on any row that missed.

pnr-units:
	@status=0; \
	$(MAKE) --no-print-directory -k $(foreach job,$(PNR_JOBS),$(PNR_DIR)/$(job)/verdict.txt) || status=1; \
	$(call pnr_table,$(PNR_JOBS),$(PNR_DIR)/summary.txt); \
	for unit in $(PNR_JOBS); do \
	  grep -qx met $(PNR_DIR)/$$unit/verdict.txt 2>/dev/null || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED"; else echo "pnr: passed"; fi; \
	exit $$status

# The equivalence checks run even where a unit missed, and both must pass.
pnr:
	@status=0; \
	$(MAKE) --no-print-directory pnr-units || status=1; \
	$(MAKE) --no-print-directory pnr-eq || status=1; \
	exit $$status

# EQUIVALENCE
# Every routed netlist against the RTL of its unit, with the reference and
# stages of the unit's synthesis for equivalence. A row newer than the
# unit's layout is kept. A unit without a routed netlist fails here as well.

pnr-eq:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  netlist=$(PNR_DIR)/$$unit/results/asap7/$$unit/$(PNR_VARIANT)/6_final.v; \
	  if [ ! -f $(PNR_DIR)/$$unit/flow.done ] || [ ! -f $$netlist ]; then \
	    echo "pnr-eq $$unit: no routed netlist"; status=1; continue; \
	  fi; \
	  row=$(GATES_DIR)/netlists/$${unit}_routed/result.tsv; \
	  if [ -f $$row ] && [ $$row -nt $(PNR_DIR)/$$unit/flow.done ]; then \
	    grep -q '	equivalent	' $$row || status=1; continue; \
	  fi; \
	  $(MAKE) --no-print-directory eq-netlist EQ_UNIT=$$unit EQ_NETLIST=$$netlist EQ_NAME=$${unit}_routed || status=1; \
	done; \
	{ printf '%-22s %9s %-16s %8s\n' unit cells result seconds; \
	  for unit in $(PNR_UNITS); do \
	    row=$(GATES_DIR)/netlists/$${unit}_routed/result.tsv; \
	    if [ -f $$row ] && [ $$row -nt $(PNR_DIR)/$$unit/flow.done ]; then \
	      awk -F'\t' '{ printf "%-22s %9d %-16s %8d\n", $$1, $$2, $$3, $$4 }' $$row; \
	    else \
	      printf '%-22s %s\n' $${unit}_routed 'not checked'; \
	    fi; \
	  done; } | tee $(PNR_DIR)/eq.txt; \
	if [ $$status -ne 0 ]; then echo "pnr-eq: FAILED"; else echo "pnr-eq: passed"; fi; \
	exit $$status
