gatesim_default_goal := $(.DEFAULT_GOAL)

GATE_DIR = $(BUILD)/gatesim
GATE_NETLIST ?= $(SYN_DIR)/top_test/lbv_top.v
GATE_TEST ?= top_registers
GATE_TESTS ?= top_registers top_smoke dir_relay_all_fail top_osd_directed
GATE_TIMEOUT ?= 7200
GATE_THREADS ?= 1
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
gate_args = $(shell awk -v t=$(1) '$$1 == t { for (i = 3; i <= NF; i++) printf "%s ", $$i }' dv/tests/top_tests.txt)

# The same test on the RTL test build, with the units of GATE_UNITS taken from
# netlists that gatesyn builds at the test-build sizes, for when the whole
# netlist is too large to simulate. These units drive every control output of
# the block. Their RTL checkers stay out because they look inside the RTL.
GATE_UNITS ?= reset_sync regs dma ingest sched commit conv relay
GATE_PARAMS_regs := NumCtx=4 SlotWords=24 NumRecords=128 MechEntries=4096 ObsEntries=1024 BndEntries=1024
GATE_PARAMS_ingest := NumCtx=4
GATE_PARAMS_sched := NumCtx=4
GATE_PARAMS_commit := NumCtx=4 SlotWords=24 MechEntries=4096 ObsEntries=1024 BndEntries=1024
gate_unit_rtl = $(filter-out rtl/lbv_top.sv $(GATE_UNITS:%=rtl/lbv_%.sv),$(shell sed -e 's|//.*||' rtl/lbv.f))

# A copy of the top level without the size parameters of these units, whose
# netlists have their sizes built in
$(GATE_DIR)/lbv_top_units.sv: rtl/lbv_top.sv
	@mkdir -p $(dir $@)
	perl -0pe 's/\b(lbv_(?:$(subst $(eval) ,|,$(strip $(GATE_UNITS)))))\s*#\(.*?\)\s*(u_\w+\s*\()/$$1 $$2/sg' $< > $@
gate_unit_tb = $(shell grep -v '^[-+]' dv/tb/tb.f)
gate_unit_nets = $(foreach unit,$(GATE_UNITS),$(GATE_DIR)/net/$(unit)/lbv_$(unit).v)

define gate_net_rule
$(GATE_DIR)/net/$(1)/lbv_$(1).v: $(syn_top_files) $(SYN_SDC)
	$$(call PNR_SYN,$(1),$(GATE_PARAMS_$(1)),$(GATE_DIR)/net/$(1))
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_net_rule,$(unit))))

.PHONY: gatesim gatesim-units $(GATE_TESTS:%=gatesim-%)

# Each test of GATE_TESTS on the whole netlist, one after the other
gatesim: $(GATE_TESTS:%=gatesim-%)

$(GATE_TESTS:%=gatesim-%): gatesim-%:
	@test -f $(GATE_NETLIST) || { echo "gatesim: no netlist $(GATE_NETLIST) (make synth-test)"; exit 1; }
	@test -n "$(call gate_args,$*)" || { echo "gatesim: $* is not in dv/tests/top_tests.txt"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(POPPY) sim -nospecify --threads $(GATE_THREADS) \
	  -f dv/tb/tb_gate.f $(GATE_CELLS) $(GATE_NETLIST) \
	  $(MODEL_C) --top tb_top $(call gate_args,$*) > $(GATE_DIR)/$*.log 2>&1; \
	status=$$?; \
	echo "$*: run time $$(( $$(date +%s) - start )) s, exit $$status"; \
	grep -h "control outputs after reset" $(GATE_DIR)/$*.log; \
	test $$status -eq 0 || { tail -30 $(GATE_DIR)/$*.log; echo "gatesim: $* failed"; exit 1; }
	@grep -q "^PASS" $(GATE_DIR)/$*.log || { echo "gatesim: no PASS line in $*"; exit 1; }
	@grep -q "^control outputs after reset: [01]*$$" $(GATE_DIR)/$*.log || { echo "gatesim: no known control outputs after reset in $*"; exit 1; }
	@echo "PASS gatesim $*"

gatesim-units: $(gate_unit_nets) $(GATE_DIR)/lbv_top_units.sv
	@test -n "$(call gate_args,$(GATE_TEST))" || { echo "gatesim-units: $(GATE_TEST) is not in dv/tests/top_tests.txt"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(POPPY) sim -nospecify +incdir+dv/tb $(gate_unit_rtl) $(GATE_DIR)/lbv_top_units.sv $(GATE_CELLS) \
	  -f dv/asap7/macros.f $(gate_unit_nets) $(gate_unit_tb) dv/tb/tb_xcheck.sv \
	  $(MODEL_C) --top tb_top $(call gate_args,$(GATE_TEST)) > $(GATE_DIR)/units_$(GATE_TEST).log 2>&1; \
	status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, exit $$status"; \
	grep -h "control outputs after reset" $(GATE_DIR)/units_$(GATE_TEST).log; \
	test $$status -eq 0 || { tail -30 $(GATE_DIR)/units_$(GATE_TEST).log; echo "gatesim-units: $(GATE_TEST) failed"; exit 1; }
	@grep -q "^PASS" $(GATE_DIR)/units_$(GATE_TEST).log || { echo "gatesim-units: no PASS line"; exit 1; }
	@grep -q "^control outputs after reset: [01]*$$" $(GATE_DIR)/units_$(GATE_TEST).log || { echo "gatesim-units: no known control outputs after reset"; exit 1; }
	@echo "PASS gatesim-units $(GATE_TEST) with $(GATE_UNITS) as netlists"

.DEFAULT_GOAL := $(gatesim_default_goal)
