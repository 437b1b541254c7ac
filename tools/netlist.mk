# Netlist checks: eqcheck against the RTL, and Poppy runs of the whole top's
# netlists with the ASAP7 cell models.

GATES_DIR ?= $(BUILD_DIR)/gates
EQ_BUDGET ?= 1800
EQ_THREADS ?= 2
# The largest unit proof stays far below this; the machine is shared
EQ_RSS_GB ?= 6
EQ_JOB := python3 tools/eq_job.py

# LIBRARIES
# The cells that synthesis reads, and the fakeram macros, which have no
# function and are compared at their pins.

EQ_LIB_DIR := $(ASAP7_PLATFORM)/lib/NLDM
EQ_CELL_LIBS := $(addprefix $(EQ_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
EQ_MACRO_LIBS = $(sort $(wildcard $(EQ_LIB_DIR)/fakeram*.lib $(EQ_LIB_DIR)/fakeregfile*.lib))

# Cells of the layout that hold no logic
EQ_IGNORED_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
  DECAPx10_ASAP7_75t_R

# UNITS
# The jobs of synth-units, and the other units that wg_top instantiates,
# with their own default parameters.

EQ_MORE_UNITS := $(filter-out $(SYNTH_UNITS),wg_frame_end wg_irq wg_log_master wg_log_rec \
  wg_policer wg_rst_sync wg_rule_counters)
EQ_UNITS := $(SYNTH_UNITS) $(EQ_MORE_UNITS)

# Every clock of a unit; the decoder has none
EQ_CLOCKS ?= clk_i
EQ_CLOCKS_wg_secded_dec :=
eq_clocks = $(if $(filter undefined,$(origin EQ_CLOCKS_$1)),$(EQ_CLOCKS),$(EQ_CLOCKS_$1))

.PHONY: eq-units eq-netlist eq-top-small eq-top-large eq-top-formal eq-top-formal-flat eq-top-netlist \
  gates-small gates-large gates-formal gates-small-flat gates-formal-flat gate-sim-smoke gate-sim-reset

# SYNTHESIS FOR EQUIVALENCE
# As synth-units, with the stages that guide the proof and the reference
# written from the same reading of the sources. Neither changes the netlist.

define gates_run
	@command -v gatesyn >/dev/null || { echo "gates: gatesyn not found"; exit 1; }
	@test -d "$(EQ_LIB_DIR)" || { echo "gates: set FLOW_HOME or ASAP7_PLATFORM"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "gates $1: $(@D)"
	@start=$$(date +%s); \
	if gatesyn $(SYNTH_SCRIPT) -platform $(ASAP7_PLATFORM) -top $2 -out $(@D) \
	     -sdc $3 -threads $(SYNTH_THREADS) -effort $(SYNTH_EFFORT) -goal $(SYNTH_GOAL) -aim $(SYNTH_AIM) \
	     -stages $(@D)/stages -reference $(@D)/ref.v \
	     $4 -f $(RTL_LIST) $5 > $(@D)/synth.log 2>&1; then \
	  echo "wall_seconds $$(( $$(date +%s) - start ))" > $(@D)/run_time.txt; \
	else \
	  tail -n 40 $(@D)/synth.log; echo "gates $1: FAILED"; exit 1; \
	fi
endef

# Kept, because the checks and the runs read the synthesis folders later
.PRECIOUS: $(GATES_DIR)/units/%/summary.tsv $(GATES_DIR)/top_%/summary.tsv \
  $(GATES_DIR)/glue_%/summary.tsv $(GATES_DIR)/boxes/%/summary.tsv

$(GATES_DIR)/units/%/summary.tsv: $(SYNTH_DEPS)
	$(call gates_run,$*,$(call synth_top,$*),$(or $(SYNTH_SDC_$*),$(SYNTH_SDC)),$(addprefix -param ,$(SYNTH_PARAMS_$*)),$(SYNTH_UNIT_EXTRA))

# The whole top flattened: the small build for its estimate, and the formal
# build as the layout of top_formal takes it
build_param = -param Build=wg_pkg::BUILD_$(BUILD_NAME_$1)
BUILD_NAME_small := SMALL
BUILD_NAME_large := LARGE
BUILD_NAME_formal := FORMAL

$(GATES_DIR)/top_%_flat/summary.tsv: $(SYNTH_DEPS)
	$(call gates_run,wg_top $* flat,wg_top,$(SYNTH_SDC),$(call build_param,$*),$(SYNTH_UNLISTED))

gates-small-flat: $(GATES_DIR)/top_small_flat/summary.tsv
gates-formal-flat: $(GATES_DIR)/top_formal_flat/summary.tsv

# HIERARCHICAL TOP
# wg_top is synthesized with every unit instance as a black box, one box for
# each set of parameters (the glue). Each box is then synthesized alone at
# the parameters that wg_top gives it, and the netlist of the whole top is
# the glue with the unit netlists under the box names. A box without
# parameters (wg_rst_sync, wg_timebase, wg_irq, wg_log_master) is one job
# for both builds.

EQ_BOX_PATTERN := 's/^[[:space:]]*(wg_[a-z0-9_]+)[[:space:]]+(\#[(]|u_[a-z0-9_]+[[:space:]]*[(]).*/\1/p'
EQ_BOX_MODULES := $(shell sed -nE $(EQ_BOX_PATTERN) rtl/wg_top.sv | sort -u)
EQ_BOX_OPTIONS = $(addprefix -blackbox ,$(EQ_BOX_MODULES)) -boxes_by_parameters
EQ_BOXES := python3 tools/eq_boxes.py
BOX_DIR := $(GATES_DIR)/boxes

$(GATES_DIR)/glue_%/summary.tsv: $(SYNTH_DEPS)
	@test -n "$(EQ_BOX_MODULES)" || { echo "gates: no unit instances found in rtl/wg_top.sv"; exit 1; }
	$(call gates_run,wg_top $* glue,wg_top,$(SYNTH_SDC),$(call build_param,$*),$(SYNTH_UNLISTED) $(EQ_BOX_OPTIONS))

$(GATES_DIR)/glue_%/boxes.txt: $(GATES_DIR)/glue_%/summary.tsv tools/eq_boxes.py
	@$(EQ_BOXES) specs --boxes $(<D)/ref.v.boxes --glue $(<D)/wg_top.v --out $(BOX_DIR)/specs --list $@

# The units add up to wg_top only if nothing but their ports joins them to it
# (no name reaching into or out of a module, no bind that adds outputs), so
# the whole top is read once with gatesyn's check for that (SV-035).
$(GATES_DIR)/glue_%/apart.log: $(SYNTH_DEPS)
	@mkdir -p $(@D)
	@if gatesyn ref --top wg_top -G Build=wg_pkg::BUILD_$(BUILD_NAME_$*) \
	     -D WG_FAKERAM --ignore-assertions --modules-apart $(addprefix --lib ,$(EQ_CELL_LIBS) $(EQ_MACRO_LIBS)) \
	     -o $(@D)/apart.v -f $(RTL_LIST) $(SYNTH_UNLISTED) > $@.tmp 2>&1; then \
	  rm -f $(@D)/apart.v; mv $@.tmp $@; echo "apart $*: units joined by ports alone"; \
	else \
	  grep -m 20 'ERROR' $@.tmp; echo "apart $*: FAILED"; exit 1; \
	fi

# A box's job file names its module on the first line and a parameter a line
$(BOX_DIR)/%/summary.tsv: $(BOX_DIR)/specs/%.spec $(SYNTH_DEPS)
	$(call gates_run,$*,$$(head -n 1 $<),$(SYNTH_SDC),$$(sed -n '2,$$s/^/-param /p' $<),$(SYNTH_UNIT_EXTRA))

# glue, box syntheses, then the whole netlist; each box runs on
define top_compose
	@$(MAKE) -s --no-print-directory $(GATES_DIR)/glue_$1/boxes.txt
	@status=0; \
	for box in $$(cut -f 1 $(GATES_DIR)/glue_$1/boxes.txt); do \
	  $(MAKE) -s --no-print-directory $(BOX_DIR)/$$box/summary.tsv || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "gates $1: a unit synthesis FAILED"; exit 1; fi
	@mkdir -p $(GATES_DIR)/top_$1
	@$(EQ_BOXES) compose --boxes $(GATES_DIR)/glue_$1/ref.v.boxes --glue $(GATES_DIR)/glue_$1/wg_top.v \
	  --list $(GATES_DIR)/glue_$1/boxes.txt --units $(BOX_DIR) --output $(GATES_DIR)/top_$1/wg_top.v
endef

gates-small:
	$(call top_compose,small)

gates-large:
	$(call top_compose,large)

gates-formal:
	$(call top_compose,formal)

# EQUIVALENCE JOBS
# eq_job writes the job, copies its inputs one folder below its own and
# records unit, cells, result and seconds. Only exit 0 counts as a pass, so
# the tables below fail on any other row.

eq_run = $(EQ_JOB) --work $1 --name $2 --top $3 --reference $4 --netlist $5 \
  $(if $6,--stages $6) $(addprefix --clock ,$7) \
  $(addprefix --lib ,$(EQ_CELL_LIBS) $(EQ_MACRO_LIBS)) $(addprefix --ignore-cell ,$(EQ_IGNORED_CELLS)) \
  --budget $(EQ_BUDGET) --rss-gb $(EQ_RSS_GB) --threads $(EQ_THREADS)

$(GATES_DIR)/units/%/eq/result.tsv: $(GATES_DIR)/units/%/summary.tsv tools/eq_job.py
	@command -v eqcheck >/dev/null || { echo "eq: eqcheck not found"; exit 1; }
	@$(call eq_run,$(@D),$*,$(call synth_top,$*),$(<D)/ref.v,$(<D)/$(call synth_top,$*).v,$(<D)/stages,$(call eq_clocks,$*))

$(GATES_DIR)/top_%/eq/result.tsv: $(GATES_DIR)/top_%/summary.tsv tools/eq_job.py
	@command -v eqcheck >/dev/null || { echo "eq: eqcheck not found"; exit 1; }
	@$(call eq_run,$(@D),top_$*,wg_top,$(<D)/ref.v,$(<D)/wg_top.v,$(<D)/stages,$(EQ_CLOCKS))

$(GATES_DIR)/glue_%/eq/result.tsv: $(GATES_DIR)/glue_%/summary.tsv tools/eq_job.py
	@command -v eqcheck >/dev/null || { echo "eq: eqcheck not found"; exit 1; }
	@$(call eq_run,$(@D),glue_$*,wg_top,$(<D)/ref.v,$(<D)/wg_top.v,$(<D)/stages,$(EQ_CLOCKS))

$(BOX_DIR)/%/eq/result.tsv: $(BOX_DIR)/%/summary.tsv tools/eq_job.py
	@command -v eqcheck >/dev/null || { echo "eq: eqcheck not found"; exit 1; }
	@module=$$(head -n 1 $(BOX_DIR)/specs/$*.spec); \
	$(call eq_run,$(@D),$*,$$module,$(<D)/ref.v,$(<D)/$$module.v,$(<D)/stages,$(EQ_CLOCKS))

eq_table = ( \
	printf '%-22s %9s %-16s %8s\n' unit cells result seconds; \
	failed=0; \
	for row in $1; do \
	  if [ -f $$row ]; then \
	    awk -F'\t' '{ printf "%-22s %9d %-16s %8d\n", $$1, $$2, $$3, $$4 }' $$row; \
	    grep -q '	equivalent	' $$row || failed=1; \
	  else \
	    echo "$$row: missing"; failed=1; \
	  fi; \
	done; \
	exit $$failed ) > $2.tmp; status=$$?; mv $2.tmp $2; cat $2; exit $$status

# Each unit runs on; the table then fails if any row is not a pass
eq-units:
	@for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory $(GATES_DIR)/units/$$unit/eq/result.tsv || true; \
	done
	@$(call eq_table,$(foreach unit,$(EQ_UNITS),$(GATES_DIR)/units/$(unit)/eq/result.tsv),$(GATES_DIR)/eq_units.txt)

# The whole top of a build, hierarchically: every box against its RTL at
# the parameters of its instances, and the glue against the RTL of wg_top
# with the same boxes. The table fails on any row that is not a pass, and the
# target fails if the whole netlist cannot be put together.
define eq_top_boxes
	@status=0; \
	$(MAKE) -s --no-print-directory $(GATES_DIR)/glue_$1/apart.log || status=1; \
	$(MAKE) -s --no-print-directory gates-$1 || status=1; \
	test -f $(GATES_DIR)/glue_$1/boxes.txt || exit 1; \
	for box in $$(cut -f 1 $(GATES_DIR)/glue_$1/boxes.txt); do \
	  $(MAKE) -s --no-print-directory $(BOX_DIR)/$$box/eq/result.tsv || true; \
	done; \
	$(MAKE) -s --no-print-directory $(GATES_DIR)/glue_$1/eq/result.tsv || true; \
	$(EQ_BOXES) table --list $(GATES_DIR)/glue_$1/boxes.txt --units $(BOX_DIR) --glue-name glue_$1 \
	  --glue-result $(GATES_DIR)/glue_$1/eq/result.tsv --output $(GATES_DIR)/eq_top_$1.txt || status=1; \
	if [ $$status -ne 0 ]; then echo "eq-top-$1: FAILED"; exit 1; fi
endef

eq-top-small:
	$(call eq_top_boxes,small)

eq-top-large:
	$(call eq_top_boxes,large)

eq-top-formal:
	$(call eq_top_boxes,formal)

# The flat netlist of the formal build in one job, for a larger budget
eq-top-formal-flat: $(GATES_DIR)/top_formal_flat/eq/result.tsv
	@$(call eq_table,$<,$(GATES_DIR)/eq_top_formal_flat.txt)

# ANY NETLIST
# A routed netlist (6_final.v of the layout flow, say) against the RTL of a
# synthesis job: make eq-netlist EQ_UNIT=wg_calendar EQ_NETLIST=FILE.
# EQ_UNIT=top_formal_flat or top_small_flat takes the flat top's reference.
# The stages of that synthesis are the hints.

EQ_UNIT ?=
EQ_NETLIST ?=
EQ_NAME ?= $(EQ_UNIT)_$(basename $(notdir $(EQ_NETLIST)))
eq_unit_dir = $(if $(filter top_%,$1),$(GATES_DIR)/$1,$(GATES_DIR)/units/$1)
eq_unit_top = $(if $(filter top_%,$1),wg_top,$(call synth_top,$1))

eq-netlist:
	@test -n "$(EQ_UNIT)" -a -n "$(EQ_NETLIST)" || { echo "eq-netlist: set EQ_UNIT and EQ_NETLIST"; exit 1; }
	@test -f "$(EQ_NETLIST)" || { echo "eq-netlist: $(EQ_NETLIST) not found"; exit 1; }
	@command -v eqcheck >/dev/null || { echo "eq: eqcheck not found"; exit 1; }
	@$(MAKE) --no-print-directory $(call eq_unit_dir,$(EQ_UNIT))/summary.tsv
	@$(call eq_run,$(GATES_DIR)/netlists/$(EQ_NAME),$(EQ_NAME),$(call eq_unit_top,$(EQ_UNIT)),$(call eq_unit_dir,$(EQ_UNIT))/ref.v,$(EQ_NETLIST),$(call eq_unit_dir,$(EQ_UNIT))/stages,$(call eq_clocks,$(EQ_UNIT)))
	@$(call eq_table,$(GATES_DIR)/netlists/$(EQ_NAME)/result.tsv,$(GATES_DIR)/netlists/$(EQ_NAME).txt)

# A NETLIST THAT KEPT ITS UNITS
# A whole-top netlist whose units are still modules under their box names,
# such as the router's from the composed netlist, is taken apart again and
# proved as eq-top-<build> proves the composed one: each unit module against
# its box's RTL, and the top module against the glue's RTL with the boxes.
# Unit output bits that the top module leaves unconnected are left off both
# sides of that unit's proof by a wrapper, because the router may drop their
# drivers and nothing reads them. A unit input bit on a net that nothing
# drives is tied low at the box on both sides of the glue proof, but only
# where no statement of that unit's module names the bit; split lists both
# kinds.
# make eq-top-netlist EQ_BUILD=formal EQ_NETLIST=FILE

EQ_BUILD ?= formal
# Unit proofs that run at once, each with EQ_THREADS
EQ_JOBS ?= 1
# Boxes or instances whose proofs are not run; their rows stay missing
EQ_SKIP ?=
EQ_TOP_NAME ?= top_$(EQ_BUILD)_$(basename $(notdir $(EQ_NETLIST)))
EQ_SPLIT_DIR = $(GATES_DIR)/netlists/$(EQ_TOP_NAME)

eq-top-netlist:
	@test -f "$(EQ_NETLIST)" || { echo "eq-top-netlist: set EQ_NETLIST to a netlist"; exit 1; }
	@command -v eqcheck >/dev/null || { echo "eq: eqcheck not found"; exit 1; }
	@$(MAKE) -s --no-print-directory gates-$(EQ_BUILD)
	@rm -rf $(EQ_SPLIT_DIR)
	@$(EQ_BOXES) split --boxes $(GATES_DIR)/glue_$(EQ_BUILD)/ref.v.boxes --reference $(GATES_DIR)/glue_$(EQ_BUILD)/ref.v \
	  --list $(GATES_DIR)/glue_$(EQ_BUILD)/boxes.txt --netlist $(EQ_NETLIST) --out $(EQ_SPLIT_DIR)
	@awk -F'\t' -v skip="$(EQ_SKIP)" 'BEGIN { n = split(skip, list, " "); for (i = 1; i <= n; i++) left[list[i]] = 1 } \
	  { out = ($$1 in left); n = split($$3, places, ","); for (i = 1; i <= n; i++) if (places[i] in left) out = 1; \
	    if (out) print "eq-top-netlist: " $$1 " left out, its row stays missing" > "/dev/stderr"; else print $$1 }' \
	  $(GATES_DIR)/glue_$(EQ_BUILD)/boxes.txt | xargs -P $(EQ_JOBS) -n 1 sh -c ' \
	  box=$$1; module=$$(head -n 1 $(BOX_DIR)/specs/$$box.spec); top=$$module; wrapper=; \
	  if [ -f $(EQ_SPLIT_DIR)/$$box/wrap.v ]; then top=$${module}__read; wrapper="--wrapper $(EQ_SPLIT_DIR)/$$box/wrap.v"; fi; \
	  $(call eq_run,$(EQ_SPLIT_DIR)/$$box/eq,$$box,$$top,$(BOX_DIR)/$$box/ref.v,$(EQ_SPLIT_DIR)/$$box/$$module.v,$(BOX_DIR)/$$box/stages,$(EQ_CLOCKS)) $$wrapper' sh || true
	@$(call eq_run,$(EQ_SPLIT_DIR)/glue/eq,glue_$(EQ_BUILD),wg_top,$(EQ_SPLIT_DIR)/glue/ref.v,$(EQ_SPLIT_DIR)/glue/wg_top.v,$(GATES_DIR)/glue_$(EQ_BUILD)/stages,$(EQ_CLOCKS))
	@$(EQ_BOXES) table --list $(GATES_DIR)/glue_$(EQ_BUILD)/boxes.txt --units $(EQ_SPLIT_DIR) --glue-name glue_$(EQ_BUILD) \
	  --glue-result $(EQ_SPLIT_DIR)/glue/eq/result.tsv --output $(GATES_DIR)/netlists/$(EQ_TOP_NAME).txt || \
	  { echo "eq-top-netlist $(EQ_TOP_NAME): FAILED"; exit 1; }

# NETLIST SIMULATION
# A netlist of the whole top runs in Poppy, four-state and from X, with the
# platform's RVT cell models (timing off) and the fakeram models of dv/. The
# benches reach wg_top through dv/netlist/wg_top_bench.sv, which under
# WG_NETLIST instantiates the netlist's wg_top without its parameter.
# GATE_BUILD (small, large or formal) picks the bench's build and the default
# netlist, that of gates-GATE_BUILD; GATE_NETLIST runs another netlist of that
# build, such as a routed one, under GATE_NAME.

GATE_BUILD ?= small
GATE_NETLIST ?= $(GATES_DIR)/top_$(GATE_BUILD)/wg_top.v
GATE_NAME ?= $(GATE_BUILD)
GATE_CELL_DIR := $(ASAP7_PLATFORM)/verilog/stdcell
GATE_CELL_MODELS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_RAM_MODELS = $(sort $(wildcard dv/models/fakeram*.sv))
GATE_PACKAGES = $(shell sed -nE '/^[[:space:]]*rtl\/.*_pkg\.sv[[:space:]]*$$/p' $(RTL_LIST))
GATE_SIM_DIR = $(GATES_DIR)/sim/$(GATE_NAME)
GATE_SIM_FLAGS := -nospecify
GATE_DEFINES = +define+WG_NETLIST $(if $(filter large formal,$(GATE_BUILD)),+define+WG_BENCH_$(if $(filter large,$(GATE_BUILD)),LARGE,FORMAL))
GATE_BENCH := dv/top/wg_axil_if.sv dv/netlist/wg_top_io.sv dv/netlist/wg_top_bench.sv

# The default netlist is built first; one that is named must exist
gate_netlist_ready = $(if $(filter command line environment,$(origin GATE_NETLIST)), \
  test -f "$(GATE_NETLIST)" || { echo "gate-sim: $(GATE_NETLIST) not found"; exit 1; }, \
  $(MAKE) --no-print-directory gates-$(GATE_BUILD))

$(GATE_SIM_DIR)/netlist.f: FORCE
	@$(gate_netlist_ready)
	@test -f "$(GATE_CELL_DIR)/empty.v" || { echo "gate-sim: no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@grep -Eq '^[[:space:]]*module[[:space:]]+wg_top[[:space:]]*\(' $(GATE_NETLIST) || \
	  { echo "gate-sim: no module wg_top in $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(@D)
	@{ echo "+incdir+."; \
	  for word in $(GATE_DEFINES); do echo $$word; done; \
	  for file in $(GATE_PACKAGES); do echo $$file; done; \
	  for file in $(GATE_CELL_MODELS); do echo "-v $$file"; done; \
	  for file in $(GATE_RAM_MODELS); do echo $$file; done; \
	  echo $(abspath $(GATE_NETLIST)); \
	  for file in $(GATE_BENCH); do echo $$file; done; } > $@

# gate_sim name, top, bench files, plusargs
define gate_sim
	@command -v poppy >/dev/null || { echo "gate-sim: poppy not found"; exit 1; }
	@echo "gate-sim $1 on $(GATE_NETLIST): $(GATE_SIM_DIR)/$1.log"
	@start=$$(date +%s); \
	poppy sim $(GATE_SIM_FLAGS) -f $(GATE_SIM_DIR)/netlist.f $3 --top $2 --seed 1 $4 \
	  > $(GATE_SIM_DIR)/$1.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q 'TEST PASSED' $(GATE_SIM_DIR)/$1.log && \
	   ! grep -q 'TEST FAILED' $(GATE_SIM_DIR)/$1.log; then \
	  printf '%s\tpassed\t%d\n' $1 $$seconds > $(GATE_SIM_DIR)/$1.result; \
	  echo "gate-sim $1: passed in $$seconds s"; \
	else \
	  printf '%s\tfailed\t%d\n' $1 $$seconds > $(GATE_SIM_DIR)/$1.result; \
	  grep -m 20 'TEST FAILED\|ERROR\|rror:' $(GATE_SIM_DIR)/$1.log; \
	  echo "gate-sim $1: FAILED (exit $$status) after $$seconds s"; exit 1; \
	fi
endef

gate-sim-smoke: $(GATE_SIM_DIR)/netlist.f
	$(call gate_sim,top_smoke,tb_top_smoke,dv/model/wg_ref_pkg.sv dv/top/wg_axil_host_pkg.sv dv/unit/top_smoke/tb_top_smoke.sv,)

gate-sim-reset: $(GATE_SIM_DIR)/netlist.f
	$(call gate_sim,netlist_reset,tb_netlist_reset,dv/netlist/tb_netlist_reset.sv,)
