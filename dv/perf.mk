.PHONY: perf perf-full

# FULL-SIZE TESTBENCH
# The block at its default sizes, all options built in.
TB_FULL := $(BUILD)/tb/full/Vtb_top

$(TB_FULL): $(MODEL_LIB) FORCE
	@mkdir -p $(BUILD)/tb/full
	$(VERILATOR) $(VFLAGS_SIM) +define+TB_FULL_SIZE -f dv/tb/tb.f $(CURDIR)/$(MODEL_LIB) \
	  --top-module tb_top -Mdir $(BUILD)/tb/full > $(BUILD)/tb/full/build.log 2>&1 \
	  || { tail -30 $(BUILD)/tb/full/build.log; exit 1; }

# THROUGHPUT TARGETS
# Both runs check every result against the reference model, then read the
# counters over AXI4-Lite. A missed target fails the make target.
PERF_DIR := $(BUILD)/perf

# Engine idle cycles over 32 back-to-back 2,048-column windows from 4 contexts
perf: $(BUILD)/tb/111/Vtb_top
	@mkdir -p $(PERF_DIR)
	$(BUILD)/tb/111/Vtb_top +test=case +case=dv/tests/cases/cols2048 +seed=3 +perf > $(PERF_DIR)/cols2048.log 2>&1 \
	  || { tail -30 $(PERF_DIR)/cols2048.log; exit 1; }
	@grep -E "^perf|^PASS" $(PERF_DIR)/cols2048.log
	@awk '/^perf idle_prior/ { found = 1; \
	    printf "engine idle: %d waiting for priors, %d for detectors, %d for carries (target 0); first prior %d cycles\n", \
	      $$3, $$5, $$7, $$9; \
	    exit ($$3 + $$5 + $$7 != 0) } END { if (!found) exit 1 }' $(PERF_DIR)/cols2048.log

# Edge utilization and cycles per iteration on the full-size graph, written
# from fixed seeds into the build folder
$(PERF_DIR)/cases/full_size/stream.txt: dv/gen/perf_cases.py dv/gen/compiler.py dv/gen/tables.py
	$(PYTHON) dv/gen/perf_cases.py --out $(PERF_DIR)/cases --only full_size

perf-full: $(TB_FULL) $(PERF_DIR)/cases/full_size/stream.txt
	$(TB_FULL) +test=case +case=$(PERF_DIR)/cases/full_size +seed=1 +perf +max_cycles=50000000 \
	  > $(PERF_DIR)/full_size.log 2>&1 || { tail -30 $(PERF_DIR)/full_size.log; exit 1; }
	@grep -E "^perf|^PASS" $(PERF_DIR)/full_size.log
	@awk '/^perf edge_utilization/ { u = $$3 } /^perf cycles_per_iteration/ { c = $$3 } \
	  END { if (u == "" || c == "") exit 1; \
	    printf "edge utilization %.1f%% (target at least 85%%), %.0f cycles per iteration (target about 1,100)\n", u, c; \
	    exit (u < 85) }' $(PERF_DIR)/full_size.log
