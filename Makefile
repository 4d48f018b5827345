# Libreville-BPD build and test targets. Tool-specific commands live in tools/.

BUILD ?= build
JOBS ?= 4
SEED ?= 1
PYTHON ?= python3

# CODE TOOLS ENVIRONMENT
# The code tools run in a virtual environment made from dv/gen/requirements.txt,
# or in the interpreter named by PYTHON when it is given to make.
ifeq ($(origin PYTHON),file)
GEN_PYTHON := $(BUILD)/venv/bin/python
GEN_ENV := $(BUILD)/venv/ok
else
GEN_PYTHON := $(PYTHON)
GEN_ENV :=
endif

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/eqcheck.mk
include tools/gatesim.mk

RTL_F := rtl/lbv.f
CHK_F := rtl/lbv_chk.f

# Build options: relay, heating, correction vector
OPTIONS := 111 110 101 100 011 010 001 000
split3 = $(shell echo $(1) | sed 's/./& /g')
opt_gparams = -GHasRelay=$(word 1,$(call split3,$(1))) -GHasHeat=$(word 2,$(call split3,$(1))) -GHasCorr=$(word 3,$(call split3,$(1)))

VERILATOR ?= verilator
# The RTL is linted with every warning in its own target, so the simulation
# builds do not stop on lint or style warnings, most of which are the
# testbench's.
VFLAGS_SIM := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) -O2 \
              --x-assign unique --x-initial unique

# The test builds also count line, branch and cover-point coverage, so that the
# coverage target merges the data of the test runs instead of running them again.
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VFLAGS_SIM += --coverage-line --coverage-user
unit_cov = +verilator+coverage+file+$(BUILD)/unit/$(1)/coverage.dat
top_cov = +verilator+coverage+file+$(BUILD)/top/$(1).dat
endif
CFLAGS_MODEL := -std=c99 -O2 -Wall -Wextra

# C++ optimization of the Verilator models (OPT_FAST and OPT_GLOBAL of its make)
# The testbenches are built at -O1 rather than Verilator's -Os. Their runs are short,
# and -Os took three times the CPU time to build tb_prior_gen with coverage and 1.7 times
# that of tb_top, whose runs take up to a quarter longer at -O1. At -O0 tb_sched runs seven
# times longer, which costs its mutant rows more than their builds save.
TOP_OPT ?= -O1
UNIT_OPT ?= -O1
cxx_opt = -MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_GLOBAL=$(1)

UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
TOP_TESTS := $(shell test -f dv/tests/top_tests.txt && grep -v '^\#' dv/tests/top_tests.txt | grep -v '^ *$$' | grep -v '^known-fail ' | tr ' ' '%')
# Failing tests listed in doc/known_issues.rst: run and reported, without failing the target
KNOWN_FAIL_TESTS := $(shell test -f dv/tests/top_tests.txt && grep '^known-fail ' dv/tests/top_tests.txt | cut -d' ' -f2- | tr ' ' '%')

.PHONY: all ci lint test sim elab unit top model-selftest gen-selftest cases model ler macro-sim clean help

all: lint test elab

# What CI runs: see the README
# The model library goes first. Make passes over a testbench whose library is still being
# built and comes back to it only after it has started every later target, mutant rows included.
ci: $(BUILD)/model/liblbvm.a lint test sim elab formal mutants coverage

help:
	@echo "lint test elab: the CI targets; cases: regenerate test cases; model: Murphi models"

# LINT
lint: $(addprefix $(BUILD)/lint/ok.,$(OPTIONS)) $(BUILD)/lint/ok.macros

$(BUILD)/lint/ok.%: $(RTL_F) FORCE
	@mkdir -p $(dir $@)
	$(VERILATOR) --lint-only -Wall $(call opt_gparams,$*) -f $(RTL_F) --top-module lbv_top
	slang --top lbv_top $(call opt_gparams,$*) -f $(RTL_F)
	@touch $@

# The default build with the large arrays mapped to the platform's macros
MACRO_FLAGS := +define+LBV_ASAP7_MACROS -f rtl/lbv_asap7.f -f dv/asap7/macros.f

$(BUILD)/lint/ok.macros: $(RTL_F) FORCE
	@mkdir -p $(dir $@)
	$(VERILATOR) --lint-only -Wall $(MACRO_FLAGS) -f $(RTL_F) --top-module lbv_top
	slang --top lbv_top -DLBV_ASAP7_MACROS -f $(RTL_F) -f rtl/lbv_asap7.f -f dv/asap7/macros.f
	@touch $@

# Top-level tests on the macro-mapped build, outside CI
# Between them these touch every remapped array: all 256 schedules, both table banks and a
# rewrite under traffic, a structural update, resets during loads, the relay's solution spare,
# and a parity flip read back through the mechanism, column, observable, boundary, schedule and
# graph record macros.
MACRO_TESTS := top_smoke top_bb144 top_reset top_abort top_schedules top_table_rewrite \
  top_bank_share top_idle_swap top_struct_update top_reset_dma top_reset_update top_dma_tables \
  top_cols2048 top_relay_bb144 top_parity_mech top_parity_col_commit top_parity_obs \
  top_parity_bnd top_parity_sched top_parity_graph

macro-sim: $(BUILD)/model/liblbvm.a
	@mkdir -p $(BUILD)/macro
	$(VERILATOR) $(VFLAGS_SIM) $(MACRO_FLAGS) -f dv/tb/tb.f $(CURDIR)/$(MODEL_LIB) \
	  --top-module tb_top -Mdir $(BUILD)/macro/tb > $(BUILD)/macro/build.log 2>&1 \
	  || { tail -30 $(BUILD)/macro/build.log; exit 1; }
	@for t in $(MACRO_TESTS); do \
	  args=$$(awk -v t=$$t '$$1 == t { for (i = 3; i <= NF; i++) printf "%s ", $$i }' dv/tests/top_tests.txt); \
	  [ -n "$$args" ] || { echo "macro-sim: $$t is not in dv/tests/top_tests.txt"; exit 1; }; \
	  $(BUILD)/macro/tb/Vtb_top $$args > $(BUILD)/macro/$$t.log 2>&1 && grep -q "^PASS" $(BUILD)/macro/$$t.log \
	    || { echo "FAIL macro $$t"; tail -20 $(BUILD)/macro/$$t.log; exit 1; }; \
	  echo "PASS macro $$t"; \
	done

# ELABORATION IN SYNTHESIS
elab: $(addprefix $(BUILD)/elab/ok.,$(OPTIONS))

$(BUILD)/elab/ok.%: $(RTL_F) FORCE
	@mkdir -p $(dir $@)
	$(call SYN_ELAB,$(call opt_gparams,$*),$(BUILD)/elab/$*.log)
	@touch $@

# TESTS
test: unit model-selftest gen-selftest top

# Unit tests run again with plusargs, from the build of their unit: name, unit and plusargs,
# joined by colons
UNIT_VARIANTS := graph_store_packed:graph_store:+packed_loads \
                 regs_tbl_err_same_cycle:regs:+tbl_err_same_cycle
# Failing runs listed in doc/known_issues.rst: run and reported, without failing the target
UNIT_KNOWN_FAIL :=
UNIT_VARIANT_NAMES := $(foreach v,$(UNIT_VARIANTS),$(word 1,$(subst :, ,$(v))))

unit: $(addprefix $(BUILD)/unit/pass.,$(UNIT_TESTS) $(filter-out $(UNIT_KNOWN_FAIL),$(UNIT_VARIANT_NAMES))) \
      $(addprefix $(BUILD)/unit/known.,$(filter $(UNIT_KNOWN_FAIL),$(UNIT_VARIANT_NAMES)))

$(BUILD)/unit/pass.%: FORCE
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS_SIM) $(call cxx_opt,$(UNIT_OPT)) -f dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/unit/$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }
	$(BUILD)/unit/$*/Vtb_$* +verilator+seed+$(SEED) $(call unit_cov,$*) > $(BUILD)/unit/$*/run.log 2>&1 || { tail -30 $(BUILD)/unit/$*/run.log; exit 1; }
	@grep -q "^PASS tb_$*" $(BUILD)/unit/$*/run.log || { echo "no PASS line in tb_$*"; tail -30 $(BUILD)/unit/$*/run.log; exit 1; }
	@echo "PASS unit $*"
	@touch $@

# $(1): variant, $(2): unit, $(3): plusargs
unit_variant_run = $(BUILD)/unit/$(2)/Vtb_$(2) +verilator+seed+$(SEED) $(3) $(call unit_cov,$(1)) \
  > $(BUILD)/unit/$(1)/run.log 2>&1 && grep -q "^PASS tb_$(2)" $(BUILD)/unit/$(1)/run.log

define unit_variant_rule
$(BUILD)/unit/pass.$(1): $(BUILD)/unit/pass.$(2)
	@mkdir -p $(BUILD)/unit/$(1)
	@$(call unit_variant_run,$(1),$(2),$(3)) || { tail -30 $(BUILD)/unit/$(1)/run.log; exit 1; }
	@echo "PASS unit $(1)"
	@touch $$@

$(BUILD)/unit/known.$(1): $(BUILD)/unit/pass.$(2) FORCE
	@mkdir -p $(BUILD)/unit/$(1)
	@if $(call unit_variant_run,$(1),$(2),$(3)); then \
	  echo "KNOWN FAILURE NOW PASSES $(1): take it off the known-issues list"; \
	else \
	  echo "KNOWN FAILURE $(1) (doc/known_issues.rst)"; \
	fi
endef
$(foreach v,$(UNIT_VARIANTS),$(eval $(call unit_variant_rule,$(word 1,$(subst :, ,$(v))),$(word 2,$(subst :, ,$(v))),$(subst :, ,$(wordlist 3,99,$(subst :, ,$(v)))))))

MODEL_SRC := $(filter-out dv/model/lbvm_run.c,$(wildcard dv/model/lbvm_*.c))
MODEL_LIB := $(BUILD)/model/liblbvm.a

$(MODEL_LIB): $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(BUILD)/model/obj
	cd $(BUILD)/model/obj && rm -f *.o && gcc $(CFLAGS_MODEL) -fPIC -c $(addprefix $(CURDIR)/,$(MODEL_SRC))
	ar rcs $@ $(BUILD)/model/obj/*.o

model-selftest: $(MODEL_LIB)
	gcc $(CFLAGS_MODEL) -DLBVM_MAIN -o $(BUILD)/model/selftest dv/model/selftest.c $(MODEL_LIB) -lm
	$(BUILD)/model/selftest

$(BUILD)/model/lbvm_run: dv/model/lbvm_run.c $(MODEL_LIB)
	gcc $(CFLAGS_MODEL) -DLBVM_MAIN -o $@ $< $(MODEL_LIB) -lm

gen-selftest: | $(GEN_ENV)
	$(GEN_PYTHON) dv/gen/selftest.py

$(BUILD)/venv/ok: dv/gen/requirements.txt
	rm -rf $(BUILD)/venv
	python3 -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/python -m pip install --quiet --no-cache-dir -r dv/gen/requirements.txt
	@touch $@

# Top-level tests: one line of dv/tests/top_tests.txt per run: name, build options, plusargs
TB_BUILDS := $(sort $(foreach t,$(TOP_TESTS),$(word 2,$(subst %, ,$(t)))))

top: $(foreach t,$(TOP_TESTS),$(BUILD)/top/pass.$(word 1,$(subst %, ,$(t)))) \
     $(foreach t,$(KNOWN_FAIL_TESTS),$(BUILD)/top/known.$(word 1,$(subst %, ,$(t))))
	@echo "$(words $(TOP_TESTS)) passed, 0 failed, $(words $(KNOWN_FAIL_TESTS)) known failures run"

$(BUILD)/tb/%/Vtb_top: $(MODEL_LIB) FORCE
	@mkdir -p $(BUILD)/tb/$*
	$(VERILATOR) $(VFLAGS_SIM) $(call cxx_opt,$(TOP_OPT)) $(call opt_gparams,$*) -f dv/tb/tb.f $(CURDIR)/$(MODEL_LIB) \
	  --top-module tb_top -Mdir $(BUILD)/tb/$* > $(BUILD)/tb/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/tb/$*/build.log; exit 1; }

define top_rule
$(BUILD)/top/pass.$(word 1,$(subst %, ,$(1))): $(BUILD)/tb/$(word 2,$(subst %, ,$(1)))/Vtb_top
	@mkdir -p $(BUILD)/top
	$(BUILD)/tb/$(word 2,$(subst %, ,$(1)))/Vtb_top $(wordlist 3,99,$(subst %, ,$(1))) \
	  $(call top_cov,$(word 1,$(subst %, ,$(1)))) > $(BUILD)/top/$(word 1,$(subst %, ,$(1))).log 2>&1 \
	  || { tail -30 $(BUILD)/top/$(word 1,$(subst %, ,$(1))).log; exit 1; }
	@grep -q "^PASS" $(BUILD)/top/$(word 1,$(subst %, ,$(1))).log || { echo "no PASS line"; exit 1; }
	@echo "PASS top $(word 1,$(subst %, ,$(1)))"
	@touch $$@
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_rule,$(t))))

define known_rule
$(BUILD)/top/known.$(word 1,$(subst %, ,$(1))): $(BUILD)/tb/$(word 2,$(subst %, ,$(1)))/Vtb_top FORCE
	@mkdir -p $(BUILD)/top
	@if $(BUILD)/tb/$(word 2,$(subst %, ,$(1)))/Vtb_top $(wordlist 3,99,$(subst %, ,$(1))) > $(BUILD)/top/$(word 1,$(subst %, ,$(1))).log 2>&1 \
	    && grep -q "^PASS" $(BUILD)/top/$(word 1,$(subst %, ,$(1))).log; then \
	  echo "KNOWN FAILURE NOW PASSES $(word 1,$(subst %, ,$(1))): take it off the known-issues list"; \
	else \
	  echo "KNOWN FAILURE $(word 1,$(subst %, ,$(1))) (doc/known_issues.rst)"; \
	fi
endef
$(foreach t,$(KNOWN_FAIL_TESTS),$(eval $(call known_rule,$(t))))

# Top-level tests in the simulator, beside their Verilator runs of the test target
SIM_TESTS := top_smoke top_reset top_bad_packets top_abort top_build_000 top_build_101
MODEL_C := $(MODEL_SRC)

sim: $(SIM_TESTS:%=$(BUILD)/sim/pass.%)
	@echo "$(words $(SIM_TESTS)) top-level tests passed in the simulator"

define sim_rule
$(BUILD)/sim/pass.$(word 1,$(subst %, ,$(1))): FORCE
	@mkdir -p $(BUILD)/sim
	$$(call SIM_TOP,$(call opt_gparams,$(word 2,$(subst %, ,$(1)))),$(wordlist 3,99,$(subst %, ,$(1))),$(BUILD)/sim/$(word 1,$(subst %, ,$(1))).log)
	@grep -q "^PASS" $(BUILD)/sim/$(word 1,$(subst %, ,$(1))).log || { echo "no PASS line"; exit 1; }
	@echo "PASS sim $(word 1,$(subst %, ,$(1)))"
	@touch $$@
endef
$(foreach t,$(filter $(addsuffix \%%,$(SIM_TESTS)),$(TOP_TESTS)),$(eval $(call sim_rule,$(t))))

cases: | $(GEN_ENV)
	$(GEN_PYTHON) dv/gen/make_cases.py

$(BUILD)/model/bp_double: dv/model/bp_double.c $(MODEL_LIB)
	gcc $(CFLAGS_MODEL) -DLBVM_MAIN -o $@ $< $(MODEL_LIB) -lm

# Logical failures of the fixed-point model against double-precision BP on
# the [[72,12,6]] bivariate-bicycle code, with the post-processor off, on
# (OSD 1) and on with growth (OSD 3). bb72_logical commits half of each window
# and bb72_commit_all every round it decodes. The target is 15% relative in
# each run, and the report gives 95% intervals from the experiments that only
# one of two runs fails.
LER_CASES := bb72_logical bb72_commit_all
LER_RUNS := off:-1 osd:1 grow:3

ler: $(LER_CASES:%=$(BUILD)/ler/%/stream.txt) $(BUILD)/model/lbvm_run $(BUILD)/model/bp_double | $(GEN_ENV)
	@for case in $(LER_CASES); do \
	  for run in $(LER_RUNS); do \
	    name=$${run%%:*}; osd=$${run#*:}; opt=; test $$osd -ge 0 && opt="-d $$osd"; \
	    $(BUILD)/model/lbvm_run -q -t $$opt $(BUILD)/ler/$$case > $(BUILD)/ler/$$case.fixed_$$name.txt || exit 1; \
	    $(BUILD)/model/bp_double -q -t $$opt $(BUILD)/ler/$$case > $(BUILD)/ler/$$case.double_$$name.txt || exit 1; \
	  done; \
	done
	$(GEN_PYTHON) dv/gen/ler_report.py --dir $(BUILD)/ler $(LER_CASES)

$(BUILD)/ler/%/stream.txt: dv/gen/make_cases.py dv/gen/codes.py dv/gen/dem.py dv/gen/noise.py dv/gen/compiler.py \
    dv/gen/tables.py | $(GEN_ENV)
	@mkdir -p $(BUILD)/ler
	$(GEN_PYTHON) dv/gen/make_cases.py --large --out $(BUILD)/ler --only $*

# Murphi models, outside CI (Debian package rumur)
MURPHI_MODELS := pipeline window

model: $(addprefix $(BUILD)/murphi/ok.,$(MURPHI_MODELS))

$(BUILD)/murphi/ok.%: dv/murphi/%.m
	@mkdir -p $(BUILD)/murphi
	rumur --deadlock-detection stuck $< --output $(BUILD)/murphi/$*.c
	gcc -O2 -mcx16 -o $(BUILD)/murphi/$* $(BUILD)/murphi/$*.c -lpthread
	timeout 300 $(BUILD)/murphi/$* --threads 2 > $(BUILD)/murphi/$*.log 2>&1 || { tail -40 $(BUILD)/murphi/$*.log; exit 1; }
	@grep -q "No error found" $(BUILD)/murphi/$*.log || { tail -40 $(BUILD)/murphi/$*.log; exit 1; }
	@grep "states," $(BUILD)/murphi/$*.log
	@touch $@

clean:
	rm -rf $(BUILD)

FORCE:

include dv/targets.mk
include dv/perf.mk
