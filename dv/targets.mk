.PHONY: mutants coverage formal

# MUTANTS
# Rows run when their test column is listed in the enabled list. Each enabled test must
# pass unmutated first, so a failing test never counts as a kill.
MUTANTS_DIR := $(BUILD)/mutants
MUTANTS_TABLE := dv/mutants/mutants.tsv
MUTANTS_ENABLED ?= dv/mutants/enabled.txt

mutant_rows = $(shell awk -F'\t' 'FILENAME == ARGV[1] { if ($$1 ~ /^[a-z0-9_]+$$/) on[$$1] = 1; next } \
                FNR > 1 && ($$7 in on) { print $$1 ":" $$7 }' $(MUTANTS_ENABLED) $(MUTANTS_TABLE))
MUTANT_ROWS := $(mutant_rows)
MUTANT_IDS := $(foreach r,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(r))))
mutant_baseline = $(if $(filter top,$(1)),top,$(BUILD)/unit/pass.$(1))

mutants: $(MUTANT_IDS:%=$(MUTANTS_DIR)/%.result)
	@MUTANTS_DIR=$(MUTANTS_DIR) MUTANTS_TABLE=$(MUTANTS_TABLE) dv/mutants/check.sh $(MUTANT_IDS)

$(MUTANTS_DIR)/%.result: FORCE
	@MUTANTS_DIR=$(MUTANTS_DIR) MUTANTS_TABLE=$(MUTANTS_TABLE) JOBS=$(JOBS) dv/mutants/run.sh $* || true

$(foreach r,$(MUTANT_ROWS),$(eval $(MUTANTS_DIR)/$(word 1,$(subst :, ,$(r))).result: \
  | $(call mutant_baseline,$(word 2,$(subst :, ,$(r))))))

# COVERAGE
# Every unit test and every top-level test of the test target runs with line, branch and
# user coverage. A run that fails still leaves its status, so one report lists them all.
COV_DIR := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_TOP_ARGS = $(CURDIR)/$(MODEL_LIB)  # as in the top-level build of the test target
COV_TOP_NAMES := $(foreach t,$(TOP_TESTS),$(word 1,$(subst %, ,$(t))))
COV_TOP_BUILDS := $(sort 111 $(TB_BUILDS))
COV_STATUS := $(UNIT_TESTS:%=$(COV_DIR)/unit.%.status) $(COV_TOP_BUILDS:%=$(COV_DIR)/tb.%.status) \
              $(COV_TOP_NAMES:%=$(COV_DIR)/top.%.status)

coverage: $(COV_STATUS)
	@COV_DIR=$(COV_DIR) dv/coverage/report.sh $(COV_STATUS)

$(COV_DIR)/unit.%.status: FORCE
	@mkdir -p $(COV_DIR)/unit/$*
	@rm -f $(COV_DIR)/unit/$*/coverage.dat
	@if ! $(VERILATOR) $(VFLAGS_SIM) $(COV_FLAGS) -f dv/unit/$*/tb.f --top-module tb_$* -Mdir $(COV_DIR)/unit/$* \
	    > $(COV_DIR)/unit/$*/build.log 2>&1; then \
	  echo "fail: tb_$* did not build, see $(COV_DIR)/unit/$*/build.log"; \
	elif $(COV_DIR)/unit/$*/Vtb_$* +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_DIR)/unit/$*/coverage.dat \
	    > $(COV_DIR)/unit/$*/run.log 2>&1 && grep -q "^PASS tb_$*" $(COV_DIR)/unit/$*/run.log; then \
	  echo pass; \
	else \
	  echo "fail: tb_$* failed, see $(COV_DIR)/unit/$*/run.log"; \
	fi > $@

$(COV_DIR)/tb.%.status: $(MODEL_LIB) FORCE
	@mkdir -p $(COV_DIR)/tb/$*
	@if [ ! -f dv/tb/tb.f ]; then \
	  echo "fail: no top-level testbench (dv/tb/tb.f)"; \
	elif ! $(VERILATOR) $(VFLAGS_SIM) $(COV_FLAGS) $(call opt_gparams,$*) -f dv/tb/tb.f $(COV_TOP_ARGS) \
	    --top-module tb_top -Mdir $(COV_DIR)/tb/$* > $(COV_DIR)/tb/$*/build.log 2>&1; then \
	  echo "fail: tb_top with options $* did not build, see $(COV_DIR)/tb/$*/build.log"; \
	else \
	  echo pass; \
	fi > $@

define cov_top_rule
$(COV_DIR)/top.$(word 1,$(subst %, ,$(1))).status: $(COV_DIR)/tb.$(word 2,$(subst %, ,$(1))).status FORCE
	@mkdir -p $(COV_DIR)/top
	@rm -f $(COV_DIR)/top/$(word 1,$(subst %, ,$(1))).dat
	@if [ "$$$$(cat $$<)" != pass ]; then \
	  echo "fail: tb_top with options $(word 2,$(subst %, ,$(1))) did not build"; \
	elif $(COV_DIR)/tb/$(word 2,$(subst %, ,$(1)))/Vtb_top $(wordlist 3,99,$(subst %, ,$(1))) \
	    +verilator+coverage+file+$(COV_DIR)/top/$(word 1,$(subst %, ,$(1))).dat \
	    > $(COV_DIR)/top/$(word 1,$(subst %, ,$(1))).log 2>&1 \
	    && grep -q "^PASS" $(COV_DIR)/top/$(word 1,$(subst %, ,$(1))).log; then \
	  echo pass; \
	else \
	  echo "fail: see $(COV_DIR)/top/$(word 1,$(subst %, ,$(1))).log"; \
	fi > $$@
endef
$(foreach t,$(TOP_TESTS),$(eval $(call cov_top_rule,$(t))))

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
