.PHONY: mutants coverage formal

# MUTANTS
# Rows run when their test column is listed in the enabled list. Each enabled test must
# pass unmutated first, so a failing test never counts as a kill. A row whose test is
# eqy always runs, as an equivalence proof against the unmutated design. A row whose test
# is top.NAME runs the top-level test NAME alone, when top is enabled.
MUTANTS_DIR := $(BUILD)/mutants
MUTANTS_TABLE := dv/mutants/mutants.tsv
MUTANTS_ENABLED ?= dv/mutants/enabled.txt

mutant_rows = $(shell awk -F'\t' 'FILENAME == ARGV[1] { if ($$1 ~ /^[a-z0-9_]+$$/) on[$$1] = 1; next } \
                $$1 ~ /^m[0-9]+$$/ && ($$7 in on || $$7 == "eqy" || ($$7 ~ /^top[.]/ && "top" in on)) { print $$1 ":" $$7 }' \
                $(MUTANTS_ENABLED) $(MUTANTS_TABLE))
MUTANT_ROWS := $(mutant_rows)
MUTANT_IDS := $(foreach r,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(r))))
MUTANTS_BASE := $(MUTANTS_DIR)/base
mutant_baseline = $(if $(filter top,$(1)),top,$(if $(filter top.%,$(1)),$(BUILD)/top/pass.$(patsubst top.%,%,$(1)),$(if $(filter eqy,$(1)),,$(MUTANTS_BASE)/unit/pass.$(1))))

MUTANT_BASES := $(sort $(filter $(MUTANTS_BASE)/%,$(foreach r,$(MUTANT_ROWS),$(call mutant_baseline,$(word 2,$(subst :, ,$(r)))))))

# Make starts prerequisites in the order listed. The unmutated builds go ahead of the rows,
# because a build listed with its rows started only once every earlier row had a job slot.
mutants: $(MUTANT_BASES) $(MUTANT_IDS:%=$(MUTANTS_DIR)/%.result)
	@MUTANTS_DIR=$(MUTANTS_DIR) MUTANTS_TABLE=$(MUTANTS_TABLE) dv/mutants/check.sh $(MUTANT_IDS)

$(MUTANTS_DIR)/%.result: FORCE
	@MUTANTS_DIR=$(MUTANTS_DIR) MUTANTS_TABLE=$(MUTANTS_TABLE) JOBS=$(JOBS) dv/mutants/run.sh $* || true

$(foreach r,$(MUTANT_ROWS),$(eval $(MUTANTS_DIR)/$(word 1,$(subst :, ,$(r))).result: \
  | $(call mutant_baseline,$(word 2,$(subst :, ,$(r))))))

# The unmutated unit test is built as the mutant copies are, without coverage,
# because a test that fails only in that build would count every row as killed.
$(MUTANTS_BASE)/unit/pass.%: FORCE
	@$(MAKE) --no-print-directory BUILD=$(MUTANTS_BASE) COVERAGE=0 JOBS=$(JOBS) $@

# COVERAGE
# The unit and top-level tests of the test target run with line, branch and user
# coverage (see COVERAGE in the Makefile). This target merges their data. A test that
# did not pass leaves no data, and its status says so, so one report lists them all.
COV_DIR := $(BUILD)/coverage
COV_TOP_NAMES := $(foreach t,$(TOP_TESTS),$(word 1,$(subst %, ,$(t))))
COV_STATUS := $(UNIT_TESTS:%=$(COV_DIR)/unit.%.status) $(TB_BUILDS:%=$(COV_DIR)/tb.%.status) \
              $(COV_TOP_NAMES:%=$(COV_DIR)/top.%.status)

coverage: $(COV_STATUS)
	@[ "$(COVERAGE)" = 1 ] || { echo "coverage: the tests were built without coverage (COVERAGE=$(COVERAGE))"; exit 1; }
	@COV_DIR=$(BUILD) dv/coverage/report.sh $(COV_STATUS)

$(COV_DIR)/unit.%.status: $(BUILD)/unit/pass.%
	@mkdir -p $(COV_DIR)
	@echo pass > $@

$(COV_DIR)/tb.%.status: $(BUILD)/tb/%/Vtb_top
	@mkdir -p $(COV_DIR)
	@echo pass > $@

$(COV_DIR)/top.%.status: $(BUILD)/top/pass.%
	@mkdir -p $(COV_DIR)
	@echo pass > $@

# FORMAL
# Each proof runs in its own folder because the file lists are relative to it.
FORMAL_DIR := $(BUILD)/formal
FORMAL_SBY := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_STATUS := $(FORMAL_SBY:dv/formal/%.sby=$(FORMAL_DIR)/%.status)

formal: $(FORMAL_STATUS)
	@[ -n "$(FORMAL_SBY)" ] || { echo "formal: no proof found (dv/formal/*/*.sby)"; exit 1; }
	@failed=0; \
	for status in $(FORMAL_STATUS); do \
	  prefix=$${status%.status}; \
	  tasks=0; \
	  for work in $$prefix $${prefix}_*; do \
	    [ -f $$work/config.sby ] || continue; \
	    tasks=$$((tasks + 1)); \
	    mode=$$(awk '$$1 == "mode" { print $$2; exit }' $$work/config.sby); \
	    depth=$$(awk '$$1 == "depth" { print $$2; exit }' $$work/config.sby); \
	    result=$$(cat $$work/status 2>/dev/null | awk '{ print $$1 }'); \
	    echo "formal $${work#$(FORMAL_DIR)/}: mode $$mode, depth $${depth:-default}: $${result:-no status}"; \
	    [ "$$result" = PASS ] || failed=1; \
	  done; \
	  [ $$tasks -gt 0 ] || { echo "formal $${prefix#$(FORMAL_DIR)/}: no task ran, see $$prefix.log"; failed=1; }; \
	  [ "$$(cat $$status)" = 0 ] || { echo "formal $${prefix#$(FORMAL_DIR)/}: sby returned $$(cat $$status)"; failed=1; }; \
	done; \
	[ $$failed -eq 0 ] && echo "formal: PASS" || { echo "formal: FAIL"; exit 1; }

$(FORMAL_DIR)/%.status: dv/formal/%.sby FORCE
	@mkdir -p $(dir $@)
	@rm -rf $(FORMAL_DIR)/$* $(FORMAL_DIR)/$*_*
	@cd $(dir $<) && sby -f --prefix $(abspath $(FORMAL_DIR)/$*) $(notdir $<) > $(abspath $(FORMAL_DIR)/$*.log) 2>&1; \
	  echo $$? > $(abspath $@)
