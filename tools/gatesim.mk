# Gate-level simulation in Poppy: the netlist of make synth-test runs one
# top-level test from unknown register values, with the platform's cell models
# and the behavioural RAM macro models, and the control outputs are checked
# for unknowns from the end of reset on.

gatesim_default_goal := $(.DEFAULT_GOAL)

GATE_DIR = $(BUILD)/gatesim
GATE_NETLIST ?= $(SYN_DIR)/top_test/lbv_top.v
GATE_TEST ?= top_registers
GATE_TIMEOUT ?= 7200
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
gate_args = $(shell awk -v t=$(GATE_TEST) '$$1 == t { for (i = 3; i <= NF; i++) printf "%s ", $$i }' dv/tests/top_tests.txt)

.PHONY: gatesim

gatesim: $(MODEL_LIB)
	@test -f $(GATE_NETLIST) || { echo "gatesim: no netlist $(GATE_NETLIST) (make synth-test)"; exit 1; }
	@test -n "$(gate_args)" || { echo "gatesim: $(GATE_TEST) is not in dv/tests/top_tests.txt"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(POPPY) sim -nospecify -f dv/tb/tb_gate.f $(GATE_CELLS) $(GATE_NETLIST) \
	  $(MODEL_C) --top tb_top $(gate_args) > $(GATE_DIR)/$(GATE_TEST).log 2>&1; \
	status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, exit $$status"; \
	grep -h "control outputs after reset" $(GATE_DIR)/$(GATE_TEST).log; \
	test $$status -eq 0 || { tail -30 $(GATE_DIR)/$(GATE_TEST).log; echo "gatesim: $(GATE_TEST) failed"; exit 1; }
	@grep -q "^PASS" $(GATE_DIR)/$(GATE_TEST).log || { echo "gatesim: no PASS line"; exit 1; }
	@echo "PASS gatesim $(GATE_TEST)"

.DEFAULT_GOAL := $(gatesim_default_goal)
