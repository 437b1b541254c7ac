SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

NPROC ?= $(shell nproc)
BUILD_DIR := build
RTL_LIST := rtl/wg_rtl.f
PKG_FILE := rtl/wg_pkg.sv

# Each top is linted and elaborated over the whole file list, once per build
# where the module has the Build parameter.
LINT_TOPS := \
  wg_pkg \
  wg_ram_1p \
  wg_secded_dec \
  wg_ecc_ram \
  wg_fifo \
  wg_crc32 \
  wg_rst_sync \
  wg_timebase \
  wg_irq \
  wg_eth_parser \
  wg_can_keygen \
  wg_calendar \
  wg_epoch_ctrl \
  wg_lookup_ctl \
  wg_hash_table \
  wg_acl_scan \
  wg_trie \
  wg_policer \
  wg_stream_filter \
  wg_stream_gate \
  wg_flow_meter \
  wg_stream_stage \
  wg_resolve \
  wg_release \
  wg_rr_arbiter \
  wg_frame_end \
  wg_rule_counters \
  wg_log_rec \
  wg_log_master \
  wg_host_pkg \
  wg_host_log \
  wg_host_regs \
  wg_top

BUILDS := BUILD_LARGE BUILD_SMALL

# TOP AND BUILD LOOKUP

top_file = $(firstword $(shell grep -E '(^|/)$(1)\.sv$$' $(RTL_LIST) 2>/dev/null))
has_build = $(shell grep -Eqs '\<build_e[[:space:]]+Build\>' $(call top_file,$1) && echo yes)
is_package = $(shell grep -Eqs '^[[:space:]]*package[[:space:]]+$(1)[[:space:]]*;' $(call top_file,$1) && echo yes)
top_variants = $(if $(call has_build,$1),$(addprefix $1@,$(BUILDS)),$1@default)
job_top = $(word 1,$(subst @, ,$1))
job_build = $(word 2,$(subst @, ,$1))

# Verilator takes a number for the enum parameter, read from the package.
build_value = $(shell sed -nE "s/^[[:space:]]*$(1)[[:space:]]*=[[:space:]]*([0-9]+'d[0-9]+).*/\1/p" $(PKG_FILE))

LINT_JOBS = $(foreach t,$(LINT_TOPS),$(call top_variants,$t))

include tools/tools.mk
include tools/mutants.mk
include tools/synth.mk
include tools/netlist.mk
include tools/pnr.mk

.PHONY: ci check-tools lint lint-verilator lint-slang test vtest vtest-top coverage coverage-report elab formal formal-slow formal-bug model policer-stall check-rtl clean FORCE

# Lint, elaboration and the proofs run in parallel, then the tests, the
# mutants and the coverage runs, which use every core.
ci:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(NPROC) -O lint elab formal || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	if [ $$status -ne 0 ]; then echo "ci: FAILED"; else echo "ci: passed"; fi; \
	exit $$status

# TOOLS
# The machine image carries every tool; they are checked, never installed.

OPEN_TOOLS := verilator slang yosys

check-tools:
	@status=0; \
	for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "check-tools: $$tool not found"; status=1; }; \
	done; \
	exit $$status

# FILE LIST

check-rtl:
	@test -f $(RTL_LIST) || { echo "check-rtl: $(RTL_LIST) missing"; exit 1; }
	@missing=0; \
	while read -r word; do \
	  case "$$word" in ''|'#'*|'//'*|+*|-*) continue ;; esac; \
	  if [ ! -f "$$word" ]; then echo "check-rtl: $$word listed but missing"; missing=1; fi; \
	done < $(RTL_LIST); \
	for top in $(LINT_TOPS); do \
	  grep -Eq "(^|/)$$top\.sv$$" $(RTL_LIST) || { echo "check-rtl: top $$top not in $(RTL_LIST)"; missing=1; }; \
	done; \
	exit $$missing

# LINT
# Waivers that no single file can carry inline. A package declares constants
# for every unit, and each unit uses only a few of them. The descriptor field
# queue clashes with a C++ name that Verilator renames. The assertion macro
# disables on the asynchronous reset, which Verilator counts as a synchronous
# use of rst_ni.

LINT_DIR := $(BUILD_DIR)/lint
VERILATOR_WAIVERS := $(LINT_DIR)/waivers.vlt

lint: lint-verilator lint-slang

lint-verilator: $(addprefix $(LINT_DIR)/verilator/,$(addsuffix .log,$(LINT_JOBS)))
	@echo "lint: Verilator clean on $(words $(LINT_JOBS)) top and build pairs"

lint-slang: $(addprefix $(LINT_DIR)/slang/,$(addsuffix .log,$(LINT_JOBS)))
	@echo "lint: slang clean on $(words $(LINT_JOBS)) top and build pairs"

$(VERILATOR_WAIVERS): Makefile
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' \
	  'lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"' \
	  'lint_off -rule SYMRSVDWORD -file "*rtl/wg_pkg.sv" -match "*common word: '"'"'queue'"'"'*"' \
	  'lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*flopped as both synchronous and async: '"'"'rst_ni'"'"'*"' > $@

$(LINT_DIR)/verilator/%.log: $(VERILATOR_WAIVERS) FORCE | check-rtl
	@command -v verilator >/dev/null || { echo "lint: verilator not found"; exit 1; }
	@mkdir -p $(@D)
	@top=$(call job_top,$*); build=$(call job_build,$*); \
	param=""; \
	if [ "$$build" != default ]; then \
	  value="$(call build_value,$(call job_build,$*))"; \
	  [ -n "$$value" ] || { echo "lint: $$build not found in $(PKG_FILE)"; exit 1; }; \
	  param="-GBuild=$$value"; \
	fi; \
	if verilator --lint-only -Wall $(VERILATOR_WAIVERS) -f $(RTL_LIST) \
	     --top-module $$top $$param > $@ 2>&1; then \
	  echo "lint verilator $$top $$build: clean"; \
	else \
	  cat $@; echo "lint verilator $$top $$build: FAILED"; exit 1; \
	fi

$(LINT_DIR)/slang/%.log: FORCE | check-rtl
	@command -v slang >/dev/null || { echo "lint: slang not found"; exit 1; }
	@mkdir -p $(@D)
	@top=$(call job_top,$*); build=$(call job_build,$*); \
	param=""; topopt="--top $$top"; files=$(RTL_LIST); \
	[ "$$build" = default ] || param="-G Build=wg_pkg::$$build"; \
	if [ "$(call is_package,$(call job_top,$*))" = yes ]; then \
	  topopt="-Wno-missing-top"; files=$(@D)/$$top.f; \
	  sed -E "/(^|\/)$$top\.sv$$/q" $(RTL_LIST) > $$files; \
	fi; \
	if slang --error-limit=50 $$topopt $$param -f $$files > $@ 2>&1 \
	   && ! grep -q 'warning:' $@; then \
	  echo "lint slang $$top $$build: clean"; \
	else \
	  cat $@; echo "lint slang $$top $$build: FAILED"; exit 1; \
	fi

# TESTS

TEST_TIMEOUT ?= 600

test:
	$(SIM_TEST_RUNNER) --jobs $(NPROC) --timeout $(TEST_TIMEOUT)

# Verilator models are built with coverage and the cover points of dv/cover,
# so vtest, vtest-top and coverage share them ($(BUILD_DIR)/vmodel).
vtest:
	@command -v verilator >/dev/null || { echo "vtest: verilator not found"; exit 1; }
	$(SIM_TEST_RUNNER) --simulator verilator --add-files $(COVERAGE_FILES) --jobs $(NPROC) --timeout $(TEST_TIMEOUT)

# Every test of the shared top-level benches of dv/top, one model per build,
# and top_smoke on its own bench
TOP_TESTS := $(sort $(patsubst dv/unit/%/files.f,%,$(shell grep -l 'dv/top/tb_top_' dv/unit/*/files.f)) top_smoke)

vtest-top:
	@command -v verilator >/dev/null || { echo "vtest-top: verilator not found"; exit 1; }
	$(SIM_TEST_RUNNER) --simulator verilator --add-files $(COVERAGE_FILES) --jobs $(NPROC) --timeout $(TEST_TIMEOUT) $(TOP_TESTS)

# COVERAGE
# Every test of COVERAGE_TESTS runs under Verilator with line and user
# coverage and the cover points of dv/cover bound in, and every run writes its
# own data. coverage-report merges the data of $(BUILD_DIR)/vcov with a census of
# wg_top with its counts set to zero, so every point of the RTL is counted and
# a line that no test builds is missed. The census is the data of a run of
# the build's shared top-level bench, which holds every point of its wg_top,
# or else a model of wg_top alone, run for no cycle. The report
# takes line and branch points of rtl/*.sv apart, drops the lines of
# dv/cover/exclusions.txt and lists the plan's cover points. It fails on a
# missing tool or file, an unparsed line, an exclusion or cover point that
# matches nothing, a missed cover point of the plan and a figure below
# COVERAGE_FLOOR. COVERAGE_TARGET is the required figure it compares with,
# and the floor is set to the same.

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_TARGET ?= 90
COVERAGE_FLOOR ?= 90
COVERAGE_JOBS ?= $(NPROC)
# top_smoke keeps a bench of its own for the netlist runs, so it would need a
# whole-top model of its own, and every check it makes is also made on the
# shared benches (top_e2e, top_host, top_protect).
COVERAGE_SKIP := top_smoke
COVERAGE_TESTS ?= $(filter-out $(COVERAGE_SKIP),$(notdir $(patsubst %/files.f,%,$(wildcard dv/unit/*/files.f))))
COVERAGE_CENSUS_BUILD ?= BUILD_SMALL
COVERAGE_CENSUS_BENCH = $(if $(filter BUILD_SMALL,$(COVERAGE_CENSUS_BUILD)),tb_top_small,tb_top_large)
COVERAGE_FILES := dv/cover/cover.f
# The top-level tests run only their first seed here, because their runs are
# most of the coverage time and CI must end within two hours. make test runs
# every seed of them under the simulator.
COVERAGE_FIRST_SEED ?= $(filter $(TOP_TESTS),$(COVERAGE_TESTS))
COVERAGE_SCOPE ?= $(words $(COVERAGE_TESTS)) tests of dv/unit, every unit test on all its seeds and every top-level test of both builds but top_smoke on its first seed

coverage:
	@command -v verilator >/dev/null || { echo "coverage: verilator not found"; exit 1; }
	@rm -f $(BUILD_DIR)/vcov/*.dat
	@status=0; start=$$SECONDS; \
	$(SIM_TEST_RUNNER) --simulator verilator --coverage --add-files $(COVERAGE_FILES) \
	  --jobs $(COVERAGE_JOBS) --timeout $(TEST_TIMEOUT) $(addprefix --first-seed ,$(COVERAGE_FIRST_SEED)) \
	  $(COVERAGE_TESTS) || status=1; \
	echo "coverage: tests $$((SECONDS - start)) s"; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; else echo "coverage: passed"; fi; \
	exit $$status

coverage-report:
	@for tool in verilator verilator_coverage python3; do \
	  command -v $$tool >/dev/null || { echo "coverage: $$tool not found"; exit 1; }; \
	done
	@for file in $(COVERAGE_FILES) dv/cover/exclusions.txt dv/cover/cover_points.txt; do \
	  test -f $$file || { echo "coverage: $$file missing"; exit 1; }; \
	done
	@rm -rf $(COVERAGE_DIR); mkdir -p $(COVERAGE_DIR)
	@status=0; start=$$SECONDS; \
	census_run=$$(grep -l -m 1 "$(COVERAGE_CENSUS_BENCH)\.u_harness\.u_dut" $(BUILD_DIR)/vcov/*.dat 2>/dev/null | head -n 1 || true); \
	if [ -n "$$census_run" ]; then \
	  echo "coverage: census taken from $$census_run"; \
	  cp $$census_run $(COVERAGE_DIR)/census.raw.dat; \
	else \
	  value="$(call build_value,$(COVERAGE_CENSUS_BUILD))"; \
	  [ -n "$$value" ] || { echo "coverage: $(COVERAGE_CENSUS_BUILD) not found in $(PKG_FILE)"; exit 1; }; \
	  verilator --binary -Wno-fatal --coverage-line --coverage-user -f $(RTL_LIST) -f $(COVERAGE_FILES) \
	    --top-module wg_top -GBuild=$$value -Mdir $(COVERAGE_DIR)/census -j $(COVERAGE_JOBS) \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" > $(COVERAGE_DIR)/census.build.log 2>&1 \
	    || { tail -n 20 $(COVERAGE_DIR)/census.build.log; echo "coverage: census model failed to build"; exit 1; }; \
	  $(COVERAGE_DIR)/census/Vwg_top +verilator+coverage+file+$(COVERAGE_DIR)/census.raw.dat \
	    > $(COVERAGE_DIR)/census.log 2>&1 || { echo "coverage: census model failed"; exit 1; }; \
	fi; \
	sed -E "s/^(C '.*') [0-9]+$$/\1 0/" $(COVERAGE_DIR)/census.raw.dat > $(COVERAGE_DIR)/census.dat; \
	echo "coverage: census $$((SECONDS - start)) s"; start=$$SECONDS; \
	runs=$$(ls $(BUILD_DIR)/vcov/*.dat 2>/dev/null | wc -l); \
	[ "$$runs" -gt 0 ] || { echo "coverage: no run left coverage data"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(BUILD_DIR)/vcov/*.dat $(COVERAGE_DIR)/census.dat \
	  > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
	for type in line branch; do \
	  verilator_coverage --filter-type $$type --write-info $(COVERAGE_DIR)/$$type.info \
	    $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/$$type.log 2>&1 \
	    || { cat $(COVERAGE_DIR)/$$type.log; echo "coverage: $$type data not written"; exit 1; }; \
	done; \
	python3 dv/scripts/coverage_report.py --line-info $(COVERAGE_DIR)/line.info \
	  --branch-info $(COVERAGE_DIR)/branch.info --data $(COVERAGE_DIR)/merged.dat \
	  --exclusions dv/cover/exclusions.txt --cover-points dv/cover/cover_points.txt \
	  --target $(COVERAGE_TARGET) --minimum $(COVERAGE_FLOOR) --runs $$runs \
	  --scope "Runs of $(COVERAGE_SCOPE), census of wg_top in $(COVERAGE_CENSUS_BUILD)." \
	  > $(COVERAGE_DIR)/report.txt || status=1; \
	cat $(COVERAGE_DIR)/report.txt; \
	echo "coverage: merge and report $$((SECONDS - start)) s, report in $(COVERAGE_DIR)/report.txt"; \
	exit $$status

# FORMAL
# Each proof runs in its own folder, and sby exits 0 only when every task of
# the file passes, so an undecided or failed proof fails the target.

FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_RUNS := $(patsubst formal/%.sby,$(FORMAL_DIR)/%.status,$(wildcard formal/*.sby))

formal: $(FORMAL_RUNS)
	@echo "formal: $(words $(FORMAL_RUNS)) proofs passed"

# Proofs under formal/slow take longer than a CI run allows and run only
# with formal-slow.

FORMAL_SLOW_RUNS := $(patsubst formal/slow/%.sby,$(FORMAL_DIR)/%.status,$(wildcard formal/slow/*.sby))

formal-slow: $(FORMAL_SLOW_RUNS)
	@echo "formal-slow: $(words $(FORMAL_SLOW_RUNS)) proofs passed"

$(FORMAL_DIR)/%.status: formal/slow/%.sby FORCE
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(@D); rm -rf $(FORMAL_DIR)/$*_*
	@start=$$(date +%s); \
	if (cd $(FORMAL_DIR) && sby -f --prefix $* ../../$< > $*.log 2>&1); then \
	  echo "formal $*: PASS in $$(( $$(date +%s) - start )) s" | tee $@; \
	else \
	  echo "formal $*: FAILED, see $(FORMAL_DIR)/$*.log"; rm -f $@; exit 1; \
	fi

$(FORMAL_DIR)/%.status: formal/%.sby FORCE
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(@D); rm -rf $(FORMAL_DIR)/$*_*
	@start=$$(date +%s); \
	if (cd $(FORMAL_DIR) && sby -f --prefix $* ../../$< > $*.log 2>&1); then \
	  echo "formal $*: PASS in $$(( $$(date +%s) - start )) s" | tee $@; \
	else \
	  echo "formal $*: FAILED, see $(FORMAL_DIR)/$*.log"; rm -f $@; exit 1; \
	fi

# Deliberate test bug: hash_view runs on a copy of the RTL in which a hashed
# table's move clears the old place before it writes the new one, and the
# target passes only if the proof fails with a counterexample.

FORMAL_BUG_DIR := $(BUILD_DIR)/formal-bug
FORMAL_BUG_SED := /\/\/ RAM PORT/,/\/\/ OUTPUTS/{s/CKO_MOVE_WRITE: begin/CKO_MOVE_SWAP: begin/;s/CKO_MOVE_CLEAR: begin/CKO_MOVE_WRITE: begin/;s/CKO_MOVE_SWAP: begin/CKO_MOVE_CLEAR: begin/}

formal-bug:
	@command -v sby >/dev/null || { echo "formal-bug: sby not found"; exit 1; }
	@rm -rf $(FORMAL_BUG_DIR); mkdir -p $(FORMAL_BUG_DIR)/tree/build/formal
	@cp -r rtl formal $(FORMAL_BUG_DIR)/tree/
	@sed -i '$(FORMAL_BUG_SED)' $(FORMAL_BUG_DIR)/tree/rtl/wg_hash_cuckoo.sv
	@if cmp -s rtl/wg_hash_cuckoo.sv $(FORMAL_BUG_DIR)/tree/rtl/wg_hash_cuckoo.sv; then \
	  echo "formal-bug: the change did not apply"; exit 1; \
	fi
	@start=$$(date +%s); log=$(FORMAL_BUG_DIR)/tree/build/formal/hash_view.log; \
	rc=0; (cd $(FORMAL_BUG_DIR)/tree/build/formal && sby -f --prefix hash_view ../../formal/hash_view.sby hold_copy > hash_view.log 2>&1) || rc=$$?; \
	if [ $$rc -eq 0 ] || ! grep -q "summary: counterexample trace" $$log; then \
	  echo "formal-bug: hash_view found no counterexample (exit $$rc), see $$log"; exit 1; \
	fi; \
	grep -E "(Temporal induction failed|BMC failed|Assert failed in|Trying induction in step|Checking assertions in step)" $$log | \
	  grep -B1 -E "(induction failed|BMC failed|Assert failed)" | sed -E 's/^SBY +[0-9:]+ //'; \
	! grep -q "Assert failed in wg_hash_view_fv" $$log || echo "failed: the hold check of task hold_copy"; \
	echo "formal-bug: hash_view failed on the bug with a counterexample in $$(( $$(date +%s) - start )) s"

# SECOND SOLVER
# The proofs whose prove tasks run on yices run once more on copies of their
# files in which only the smtbmc solver is switched and the file paths are
# made absolute. Cover tasks only show reachability, so they run only when
# SOLVER_MODES names cover. Each copy is checked to give every selected task
# the second solver alone, which keeps a failed switch from re-running yices.

SOLVER_ENGINE ?= bitwuzla
SOLVER_MODES ?= prove
SOLVER_DIR := $(BUILD_DIR)/formal-solvers/$(SOLVER_ENGINE)
SOLVER_PROOFS ?= acl_view calendar_wait epoch_flip filter_view frame_end_spill_free gate_view host_cmd meter_view \
  policer_charge_stall policer_view top_cmd_path top_epoch top_header trie_view
SOLVER_SLOW_PROOFS ?= frame_end_spill_small policer_charge_rate top_globals

define SOLVER_TASKS_PY
import json, sys

action, solver, modes = sys.argv[1], sys.argv[2], sys.argv[3].split()
tasks = json.load(sys.stdin)

def engines(info):
    return [args for group in info["engines"].values() for args in group]

if action == "select":
    for name, info in tasks.items():
        on_yices = any(args[0] == "smtbmc" and "yices" in args[1:] for args in engines(info))
        if info["mode"] in modes and on_yices:
            print(name or "-")
else:
    for name in sys.argv[4:]:
        info = tasks.get("" if name == "-" else name)
        if info is None or info["mode"] not in modes:
            sys.exit(f"task {name} missing from the copy or not in {modes}")
        for args in engines(info):
            if args[0] != "smtbmc" or solver not in args[1:] or "yices" in args[1:]:
                sys.exit(f"task {name} still runs {' '.join(args)}")
endef
export SOLVER_TASKS_PY

.PHONY: formal-solvers formal-solvers-slow

formal-solvers: $(patsubst %,$(SOLVER_DIR)/%.status,$(SOLVER_PROOFS))
	@echo "formal-solvers: $(words $^) proofs passed with $(SOLVER_ENGINE)"

formal-solvers-slow: $(patsubst %,$(SOLVER_DIR)/%.status,$(SOLVER_SLOW_PROOFS))
	@echo "formal-solvers-slow: $(words $^) proofs passed with $(SOLVER_ENGINE)"

$(SOLVER_DIR)/%.status: FORCE
	@for tool in sby python3 $(SOLVER_ENGINE); do \
	  command -v $$tool >/dev/null || { echo "formal-solvers: $$tool not found"; exit 1; }; \
	done
	@src="$(firstword $(wildcard formal/$*.sby formal/slow/$*.sby))"; \
	[ -n "$$src" ] || { echo "formal-solvers $*: no such proof in formal or formal/slow"; exit 1; }; \
	mkdir -p $(@D); rm -rf $@ $(@D)/$* $(@D)/$*_* $(@D)/$*.sby $(@D)/$*.log $(@D)/$*.result; \
	copy=$(@D)/$*.sby; \
	tasks=$$(sby --dumptaskinfo $$src | python3 -c "$$SOLVER_TASKS_PY" select $(SOLVER_ENGINE) "$(SOLVER_MODES)") \
	  || { echo "formal-solvers $*: the tasks of $$src not read"; exit 1; }; \
	[ -n "$$tasks" ] || { echo "formal-solvers $*: no $(SOLVER_MODES) task runs on yices in $$src"; exit 1; }; \
	sed -E -e 's/\<smtbmc([[:space:]]+-[^[:space:]]+)*[[:space:]]+yices\>/smtbmc\1 $(SOLVER_ENGINE)/' \
	  -e '/^\[files\]/,/^\[/s#^\.\./\.\./#$(CURDIR)/#' $$src > $$copy; \
	if cmp -s $$src $$copy || ! grep -Eq '\<smtbmc\>.*\<$(SOLVER_ENGINE)\>' $$copy; then \
	  echo "formal-solvers $*: the engine switch did not apply to $$copy"; exit 1; \
	fi; \
	sby --dumptaskinfo $$copy | python3 -c "$$SOLVER_TASKS_PY" check $(SOLVER_ENGINE) "$(SOLVER_MODES)" $$tasks \
	  || { echo "formal-solvers $*: the engine switch did not apply to $$copy"; exit 1; }; \
	for file in $$(sby --dumpfiles $$copy); do \
	  [ -f "$$file" ] || { echo "formal-solvers $*: $$file missing"; exit 1; }; \
	done; \
	names=$$tasks; [ "$$tasks" != - ] || names=""; \
	start=$$(date +%s); rc=0; \
	(cd $(@D) && sby -f --prefix $* $*.sby $$names > $*.log 2>&1) || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	failures=""; times=""; \
	for task in $$tasks; do \
	  if [ "$$task" = - ]; then dir=$(@D)/$*; else dir=$(@D)/$*_$$task; fi; \
	  log=$$dir/logfile.txt; result=NONE; \
	  for status in PASS FAIL UNKNOWN TIMEOUT ERROR CANCELLED; do \
	    if [ -f $$dir/$$status ]; then result=$$status; break; fi; \
	  done; \
	  if [ ! -f $$log ] || ! grep -q "Solver: $(SOLVER_ENGINE)$$" $$log \
	     || grep "Solver: " $$log | grep -vq "Solver: $(SOLVER_ENGINE)$$"; then \
	    result="$$result without the solver confirmed"; \
	  fi; \
	  task_time=$$(sed -nE 's/.*summary: Elapsed clock time .*\(([0-9]+)\)$$/\1/p' $$log 2>/dev/null | tail -n 1); \
	  times="$$times, $${task/#-/$*} $${task_time:-?} s"; \
	  [ "$$result" = PASS ] || failures="$$failures, $${task/#-/$*} $$result"; \
	done; \
	[ $$rc -eq 0 ] || [ -n "$$failures" ] || failures=", exit $$rc"; \
	verdict=PASS; [ -z "$$failures" ] || verdict="FAILED ($${failures#, })"; \
	line="formal-solvers $* with $(SOLVER_ENGINE): $$verdict in $$seconds s ($${times#, })"; \
	echo "$$line" > $(@D)/$*.result; \
	if [ -z "$$failures" ]; then \
	  echo "$$line" | tee $@; \
	else \
	  echo "$$line, see $(@D)/$*.log"; exit 1; \
	fi

# PROTOCOL MODELS
# Each model must pass as written. Each switch turns one decision of the
# protocol off, and the model must then find its counterexample.

MODEL_DIR := $(BUILD_DIR)/model
MODELS := epoch hash_move
MODEL_SWITCHES := \
  epoch:HoldArmForEngine \
  epoch:HoldArmForWalker \
  epoch:HoldWritesInDrain \
  epoch:ShortDrain \
  hash_move:PathMayRevisit \
  hash_move:ExecuteForward \
  hash_move:ScrubAtomic \
  hash_move:MovesDuringWalk \
  hash_move:ClearBeforeWrite
MODEL_TIMEOUT ?= 300

model:
	@command -v rumur >/dev/null || { echo "model: rumur not found (Debian package rumur)"; exit 1; }
	@command -v cc >/dev/null || { echo "model: no C compiler"; exit 1; }
	@rm -rf $(MODEL_DIR); mkdir -p $(MODEL_DIR)
	@for m in $(MODELS); do \
	  rumur --quiet --output $(MODEL_DIR)/$$m.c model/$$m.m; \
	  cc -O2 -mcx16 -o $(MODEL_DIR)/$$m $(MODEL_DIR)/$$m.c -lpthread; \
	  start=$$SECONDS; \
	  if timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$m > $(MODEL_DIR)/$$m.log 2>&1 \
	     && grep -q 'No error found' $(MODEL_DIR)/$$m.log; then \
	    echo "model $$m: no error, $$(grep -Eo '[0-9]+ states' $(MODEL_DIR)/$$m.log | tail -n 1), $$((SECONDS - start)) s"; \
	  else \
	    tail -n 40 $(MODEL_DIR)/$$m.log; echo "model $$m: FAILED"; exit 1; \
	  fi; \
	done
	@for pair in $(MODEL_SWITCHES); do \
	  m=$${pair%%:*}; switch=$${pair#*:}; variant=$(MODEL_DIR)/$$m.$$switch; \
	  sed -E "s/^( *$$switch: *)(true|false);/\1\2_flip;/; s/true_flip/false/; s/false_flip/true/" \
	    model/$$m.m > $$variant.m; \
	  ! cmp -s model/$$m.m $$variant.m || { echo "model $$m: no switch $$switch"; exit 1; }; \
	  rumur --quiet --output $$variant.c $$variant.m; \
	  cc -O2 -mcx16 -o $$variant $$variant.c -lpthread; \
	  rc=0; timeout $(MODEL_TIMEOUT) $$variant > $$variant.log 2>&1 || rc=$$?; \
	  found=$$(grep -m 1 -E 'invariant .* failed|Assertion failed|violated|deadlock' $$variant.log | sed 's/^[[:space:]]*//' || true); \
	  if [ $$rc -eq 0 ] || [ $$rc -eq 124 ] || [ -z "$$found" ]; then \
	    echo "model $$m with $$switch flipped: no counterexample (exit $$rc), FAILED"; exit 1; \
	  fi; \
	  echo "model $$m with $$switch flipped: $$found"; \
	done

# Refusal bounds of the policer's charge port, enumerated from its issue rule
policer-stall:
	@python3 dv/scripts/policer_charge_stall.py

clean:
	rm -rf $(BUILD_DIR)

FORCE:
