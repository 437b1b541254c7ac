# Synthesis with gatesyn on ASAP7 at the slow corner (RVT, SS), large build.

ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS ?= 2
SYNTH_EFFORT ?= medium
SYNTH_GOAL ?= balanced
# Share of the clock period that synthesis builds for. The rest is kept for
# placement, clock tree and repair: 400 ps at 2.5 ns, and 50 ps more because
# the estimate's worst path lands a few picoseconds either side of the aim.
SYNTH_AIM ?= 0.82
SYNTH_DIR ?= $(BUILD_DIR)/synth
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_SDC := syn/wg_top.sdc

# SOURCES
# Sources that the file list does not name yet are added by hand. The top is
# left out of the unit runs, so a unit never waits on its edits.

SYNTH_LISTED := $(shell sed -nE '/^[[:space:]]*rtl\/.*\.sv[[:space:]]*$$/p' $(RTL_LIST) 2>/dev/null)
SYNTH_UNLISTED := $(filter-out $(SYNTH_LISTED),$(wildcard rtl/*.sv))
SYNTH_UNIT_EXTRA := $(filter-out rtl/wg_top.sv,$(SYNTH_UNLISTED))
SYNTH_DEPS := $(RTL_LIST) $(wildcard rtl/*.sv rtl/*.svh) $(SYNTH_SCRIPT) $(wildcard syn/*.sdc) tools/synth.mk

# UNITS
# Each job names a top, its parameters and, where the top has no clock, its
# own constraints. The secded job takes the trie node word, the widest one.

SYNTH_UNITS := wg_eth_parser wg_can_keygen wg_calendar wg_release \
  wg_hash_table_k128 wg_hash_table_k35 wg_acl_scan wg_trie wg_timebase \
  wg_secded_dec wg_lookup_ctl wg_resolve wg_epoch_ctrl wg_host_regs \
  wg_rst_sync wg_irq wg_log_rec wg_log_master wg_frame_end wg_policer \
  wg_rule_counters wg_stream_stage wg_hash_table_k67 wg_stream_filter \
  wg_stream_gate wg_flow_meter

synth_top = $(or $(SYNTH_TOP_$1),$1)
SYNTH_TOP_wg_hash_table_k128 := wg_hash_table
SYNTH_PARAMS_wg_hash_table_k128 := KeyW=128 ResW=8
SYNTH_TOP_wg_hash_table_k35 := wg_hash_table
SYNTH_PARAMS_wg_hash_table_k35 := KeyW=35 ResW=43 Buckets=1024
SYNTH_TOP_wg_hash_table_k67 := wg_hash_table
SYNTH_PARAMS_wg_hash_table_k67 := KeyW=67 ResW=8 Buckets=512
SYNTH_PARAMS_wg_secded_dec := DataW=273
SYNTH_SDC_wg_secded_dec := syn/wg_secded_dec.sdc

# Whole tops at a reduced size, in the same folders as the units. They are
# no part of synth-units, and their job names are no module names.
SYNTH_TOPS := top_formal
SYNTH_TOP_top_formal := wg_top
SYNTH_PARAMS_top_formal := Build=wg_pkg::BUILD_FORMAL

.PHONY: synth synth-units

# RUNS
# One folder a run. A row of the table adds the margin that gatesyn reports
# for a build aimed at speed (FLOW-041), or its note on a missed clock. The
# estimate's slack est_ps counts from the aim and spare_ps from the period.

define synth_run
	@command -v gatesyn >/dev/null || { echo "synth: gatesyn not found"; exit 1; }
	@test -d "$(ASAP7_PLATFORM)/lib/NLDM" || { echo "synth: set FLOW_HOME or ASAP7_PLATFORM"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "synth $1: $(@D)"
	@start=$$(date +%s); \
	if gatesyn $(SYNTH_SCRIPT) -platform $(ASAP7_PLATFORM) -top $2 -out $(@D) \
	     -sdc $3 -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) -aim $(SYNTH_AIM) \
	     $(addprefix -param ,$4) -f $(RTL_LIST) $5 > $(@D)/synth.log 2>&1; then \
	  echo "wall_seconds $$(( $$(date +%s) - start ))" > $(@D)/run_time.txt; \
	else \
	  tail -n 40 $(@D)/synth.log; echo "synth $1: FAILED"; exit 1; \
	fi
endef

$(SYNTH_DIR)/units/%/summary.tsv: $(SYNTH_DEPS)
	$(call synth_run,$*,$(call synth_top,$*),$(or $(SYNTH_SDC_$*),$(SYNTH_SDC)),$(SYNTH_PARAMS_$*),$(SYNTH_UNIT_EXTRA))

$(SYNTH_DIR)/top/summary.tsv: $(SYNTH_DEPS)
	@test -f rtl/wg_top.sv || { echo "synth: rtl/wg_top.sv missing"; exit 1; }
	$(call synth_run,wg_top,wg_top,$(SYNTH_SDC),,$(SYNTH_UNLISTED))

# TABLES

synth_table = { \
	printf '%-20s %7s %8s %8s %9s %8s %9s %6s %10s %6s  %s\n' unit period est_ps spare_ps sta_ps speed_ps cells macros area_um2 wall_s worst_path; \
	for run in $1; do \
	  dir=$(SYNTH_DIR)/$$run; \
	  speed=$$(sed -nE 's/.*FLOW-041.* some ([0-9.-]+) ps to spare.*/\1/p' $$dir/synth.log | head -n 1); \
	  grep -q 'FLOW-042' $$dir/synth.log && speed=missed; \
	  tail -n 1 $$dir/summary.tsv | awk -F'\t' -v unit=$$(basename $$run) -v speed="$${speed:--}" \
	    -v wall="$$(awk '{print $$2}' $$dir/run_time.txt)" \
	    '{ printf "%-20s %7.0f %8.1f %8.1f %9.1f %8s %9d %6d %10.1f %6s  %s -> %s\n", unit, $$2, $$3, $$12, $$4, speed, $$7, $$8, $$9, wall, $$5, $$6 }'; \
	done; } | tee $2

synth-units: $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/units/$(unit)/summary.tsv)
	@$(call synth_table,$(addprefix units/,$(SYNTH_UNITS)),$(SYNTH_DIR)/units.txt)

synth: $(SYNTH_DIR)/top/summary.tsv
	@$(call synth_table,top,$(SYNTH_DIR)/top.txt)
	@grep -E 'FLOW-04[0-2]' $(SYNTH_DIR)/top/synth.log || true
