pnr_default_goal := $(.DEFAULT_GOAL)

LAYPNR_EXE ?= $(shell command -v $(LAYPNR))
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES ?= 4

# UNITS AND SIZES
# Units past about 150,000 cells at their default sizes are laid out with the
# parameters below, and the graph store and the prior generator, which stay
# past that at reduced sizes, through their own sub-units. The README of
# tools/ gives the reasons.
PNR_UNITS := reset_sync regs dma ingest sched sol_store commit bp_engine_ctl \
  bp_engine_pipe bp_engine_report hazard_sb post_mem benes cnp vnu conv relay \
  graph_store_pool graph_store_load graph_store_issue \
  prior_gen_mech prior_gen_sched prior_gen_lane prior_gen_buffer osd osd_rows
PNR_PARAMS_post_mem := SlotWords=24
PNR_PARAMS_vnu := SlotWords=8
PNR_PARAMS_graph_store_pool := NumRecords=128
PNR_PARAMS_graph_store_load := NumCtx=4 SlotWords=24 CsWords=64 NumRecords=128
PNR_PARAMS_graph_store_issue := SlotWords=24
PNR_PARAMS_prior_gen_sched := SchedEntries=8192 NumSchedules=32

# Unit netlist with the stages that guide the equivalence check.
# $(1): unit, $(2): parameters, $(3): run folder
define PNR_SYN
	@mkdir -p $(3)
	@$(GATESYN) -e "set_thread_count $(SYN_THREADS)" \
	  "read_liberty {$(SYN_LIBS) $(SYN_MACRO_LIBS)}" \
	  "set_dont_use {$(SYN_DONT_USE)}" \
	  "set_memory_limit $(SYN_MEM_BITS)" \
	  "set_design_rules -same_polarity" \
	  "set_reset_inputs rst_n" \
	  "read_rtl -top lbv_$(1) $(addprefix -define ,$(SYN_DEFINES)) $(addprefix -parameter ,$(2)) $(syn_top_files)" \
	  "read_sdc $(SYN_SDC)" \
	  "set_layout_estimate -figures {pin_trees $(SYN_PIN_TREES)}" \
	  "synthesize -stages $(abspath $(3))/stages" \
	  "write_netlist $(3)/lbv_$(1).v" \
	  "report_results > $(3)/results.rpt" \
	  > $(3)/synth.log 2>&1 || { tail -20 $(3)/synth.log; exit 1; }
	@grep -h "^cells\|^area\|^worst slack" $(3)/results.rpt
endef

# One layout in the stock flow. The flow takes the netlist and constraints as
# its synthesis results, and -o keeps it from building them again.
# The floorplan's hook gives the virtual clock of the input minimums
# (syn/lbv.sdc) the arrival of the clock at the unit's registers, and later
# steps keep it so. The stock flow does not read laypnr's own
# PNR_ALIGN_VIRTUAL_CLOCKS.
# $(1): unit, $(2): run folder
pnr_results = $(abspath $(2))/flow/results/asap7/lbv_$(1)/base
define PNR_FLOW
	rm -rf $(2)/flow
	@mkdir -p $(pnr_results)
	cp $(2)/syn/lbv_$(1).v $(pnr_results)/1_2_yosys.v
	cp $(SYN_SDC) $(pnr_results)/1_2_yosys.sdc
	@start=$$(date +%s); \
	env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -C $(2)/flow -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(2))/flow \
	  OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) \
	  LBV_UNIT=$(1) LBV_NETLIST=$(abspath $(2))/syn/lbv_$(1).v \
	  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align_clocks.tcl) \
	  -o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc \
	  finish > $(2)/flow.log 2>&1; \
	status=$$?; \
	echo "runtime $$(( $$(date +%s) - start ))" > $(2)/runtime.txt; \
	test $$status -eq 0 || { grep -h "ERROR" $(2)/flow.log | tail -5; echo "pnr: the flow stopped on $(1)"; \
	  $(PYTHON) syn/pnr/check_layout.py $(2)/flow lbv_$(1) $(2)/runtime.txt; exit 1; }
endef

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-syn-,$(PNR_UNITS)) \
  $(addprefix pnr-check-,$(PNR_UNITS))

# Every unit runs, and the target fails if any of them missed.
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr: missed:$$failed"; exit 1; }

define pnr_unit_rule
pnr-syn-$(1): $(PNR_DIR)/$(1)/syn/lbv_$(1).v

$(PNR_DIR)/$(1)/syn/lbv_$(1).v: $(syn_top_files) $(SYN_SDC) $(PNR_DIR)/$(1)/syn/params.txt
	$$(call PNR_SYN,$(1),$(PNR_PARAMS_$(1)),$(PNR_DIR)/$(1)/syn)

$(PNR_DIR)/$(1)/syn/params.txt: FORCE
	@mkdir -p $$(dir $$@)
	@echo "$(PNR_PARAMS_$(1))" | cmp -s - $$@ || echo "$(PNR_PARAMS_$(1))" > $$@

pnr-$(1): $(PNR_DIR)/$(1)/syn/lbv_$(1).v
	$$(call PNR_FLOW,$(1),$(PNR_DIR)/$(1))
	$(PYTHON) syn/pnr/check_layout.py $(PNR_DIR)/$(1)/flow lbv_$(1) $(PNR_DIR)/$(1)/runtime.txt

pnr-check-$(1):
	$(PYTHON) syn/pnr/check_layout.py $(PNR_DIR)/$(1)/flow lbv_$(1) $(PNR_DIR)/$(1)/runtime.txt
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_unit_rule,$(unit))))

.DEFAULT_GOAL := $(pnr_default_goal)
