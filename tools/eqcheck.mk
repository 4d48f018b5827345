eq_default_goal := $(.DEFAULT_GOAL)

EQ_DIR = $(BUILD)/eqcheck
EQ_BUDGET_S ?= 3600
EQ_THREADS ?= 2
eq_libs = $(SYN_LIBS) $(SYN_MACRO_LIBS)
eq_list = [$(subst $(eval) ,$(comma) ,$(strip $(foreach f,$(1),'$(f)')))]
comma := ,

# One proof. gatesyn writes the reference from the RTL, and eqcheck runs in the
# real folder $(4) with every input below it. Only exit 0 passes.
# $(1): top module, $(2): parameters, $(3): netlist, $(4): work folder,
# $(5): stages folder of the netlist's synthesis, or empty
define EQ_RUN
	@mkdir -p $(4)/eq
	@$(GATESYN) ref --top $(1) $(addprefix --lib ,$(eq_libs)) $(addprefix -D ,$(SYN_DEFINES)) \
	  $(addprefix -G ,$(2)) --findings $(4)/eq/findings.txt -o $(4)/eq/ref.v $(syn_top_files) \
	  > $(4)/eq/ref.log 2>&1 || { tail -20 $(4)/eq/ref.log; exit 1; }
	@cp $(3) $(4)/eq/net.v
	@golden_x=free; \
	if grep -qE "^(x|undriven|full_case|parallel_case)\b" $(4)/eq/findings.txt; then golden_x=dont_care; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"; \
	  echo "  - ['eq/net.v', 'eq/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: $(call eq_list,$(eq_libs))"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  $(if $(5),echo "hints: ['$(5)']";) \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "report_json: 'eq/report.json'"; \
	} > $(4)/eq/job.yaml
	@cd $(4) && start=$$(date +%s); \
	$(EQCHECK) --config eq/job.yaml > eq/eqcheck.log 2>&1; \
	status=$$?; \
	echo "$(1): exit $$status after $$(( $$(date +%s) - start )) s, golden_x $$(sed -n 's/^golden_x: //p' eq/job.yaml)" | tee eq/result.txt; \
	grep -h "Verdict" eq/eqcheck.log | tail -1 | cut -c1-200; \
	test $$status -eq 0 || { echo "eqcheck: $(1) not proved (exit $$status)"; exit 1; }
	@echo "PASS eqcheck $(1)"
endef

.PHONY: eqcheck $(addprefix eqcheck-pnr-,$(PNR_UNITS)) $(addprefix eqcheck-synth-,$(SYN_UNITS))

# Every proof runs, and the target fails if any of them is not proved.
eqcheck:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) eqcheck-pnr-$$unit || failed="$$failed pnr-$$unit"; \
	done; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) eqcheck-synth-$$unit || failed="$$failed synth-$$unit"; \
	done; \
	test -z "$$failed" || { echo "eqcheck: not proved:$$failed"; exit 1; }

define eq_pnr_rule
eqcheck-pnr-$(1):
	@test -f $(PNR_DIR)/$(1)/flow/results/asap7/lbv_$(1)/base/6_final.v || { echo "eqcheck: no routed netlist of $(1) (make pnr-$(1))"; exit 1; }
	$$(call EQ_RUN,lbv_$(1),$(PNR_PARAMS_$(1)),$(PNR_DIR)/$(1)/flow/results/asap7/lbv_$(1)/base/6_final.v,$(PNR_DIR)/$(1),syn/stages)
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call eq_pnr_rule,$(unit))))

define eq_synth_rule
eqcheck-synth-$(1):
	@test -f $(SYN_DIR)/$(1)/lbv_$(1).v || { echo "eqcheck: no netlist of $(1) (make synth-$(1))"; exit 1; }
	@rm -rf $(EQ_DIR)/synth-$(1)/stages
	@if [ -d $(SYN_DIR)/$(1)/stages ]; then mkdir -p $(EQ_DIR)/synth-$(1) && cp -r $(SYN_DIR)/$(1)/stages $(EQ_DIR)/synth-$(1)/stages; fi
	$$(call EQ_RUN,lbv_$(1),,$(SYN_DIR)/$(1)/lbv_$(1).v,$(EQ_DIR)/synth-$(1),$$(if $$(wildcard $(SYN_DIR)/$(1)/stages),stages))
endef
$(foreach unit,$(SYN_UNITS),$(eval $(call eq_synth_rule,$(unit))))

.DEFAULT_GOAL := $(eq_default_goal)
