# Team tool recipes, included by the top Makefile.

TEAM_TOOLS := gatesyn laypnr poppy eqcheck
SIM_TEST_RUNNER = python3 tools/run_tests.py --build-dir $(BUILD_DIR)

# ELABORATION
# gatesyn lint reads each top over the whole file list and refuses latches,
# combinational loops, undriven and multiply driven nets. A package has no
# module of its own, so it is read through an empty module that imports it.

ELAB_DIR := $(BUILD_DIR)/elab
ELAB_FLAGS := --rules chip --no-latches
ELAB_BLACKBOXES :=

elab: $(addprefix $(ELAB_DIR)/,$(addsuffix .log,$(LINT_JOBS)))
	@echo "elab: gatesyn lint clean on $(words $(LINT_JOBS)) top and build pairs"

$(ELAB_DIR)/%.log: FORCE | check-rtl
	@command -v gatesyn >/dev/null || { echo "elab: gatesyn not found"; exit 1; }
	@mkdir -p $(@D)
	@top=$(call job_top,$*); build=$(call job_build,$*); \
	param=""; extra=""; elab_top=$$top; \
	[ "$$build" = default ] || param="-G Build=wg_pkg::$$build"; \
	if [ "$(call is_package,$(call job_top,$*))" = yes ]; then \
	  elab_top=$${top}_probe; extra=$(ELAB_DIR)/$${top}_probe.sv; \
	  printf 'module %s\n  import %s::*;\n();\nendmodule\n' $$elab_top $$top > $$extra; \
	fi; \
	if gatesyn lint --top $$elab_top $(ELAB_FLAGS) $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) \
	     $$param -f $(RTL_LIST) $$extra > $@ 2>&1; then \
	  echo "elab $$top $$build: clean"; \
	else \
	  cat $@; echo "elab $$top $$build: FAILED"; exit 1; \
	fi
