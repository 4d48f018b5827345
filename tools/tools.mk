# Commands of the team's own synthesis, simulation, equivalence and layout tools.

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

# Elaboration check: no latch, loop, undriven or multiply driven net.
# $(1): top-level parameters, $(2): log file
define SYN_ELAB
	$(GATESYN) lint --top lbv_top --rules chip --no-latches $(1) -f rtl/lbv.f > $(2) 2>&1 \
	  || { tail -40 $(2); exit 1; }
endef

# Top-level test in the simulator. $(1): parameters, $(2): plusargs, $(3): log file
define SIM_TOP
	$(POPPY) sim -f dv/tb/tb.f $(MODEL_C) --top tb_top $(1) $(2) > $(3) 2>&1 \
	  || { tail -40 $(3); exit 1; }
endef
