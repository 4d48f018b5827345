.PHONY: perf perf-one perf-full perf-relay perf-cases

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

# Engine idle cycles over 32 back-to-back 2,048-column windows from 4
# contexts, with the case's own noise and with every detector cleared, so
# that each window converges in one iteration.
perf: $(BUILD)/tb/111/Vtb_top
	@mkdir -p $(PERF_DIR)
	@failed=0; \
	for test in case zero_syndrome; do \
	  log=$(PERF_DIR)/cols2048_$$test.log; \
	  echo "$(BUILD)/tb/111/Vtb_top +test=$$test +case=dv/tests/cases/cols2048 +seed=3 +perf"; \
	  $(BUILD)/tb/111/Vtb_top +test=$$test +case=dv/tests/cases/cols2048 +seed=3 +perf > $$log 2>&1 \
	    || { tail -30 $$log; exit 1; }; \
	  grep -E "^perf|^PASS" $$log; \
	  awk -v name=$$test '/^perf idle_prior/ { found = 1; \
	      printf "%s: engine idle %d cycles for priors, %d for detectors, %d for carries (target 0), first prior %d cycles\n", \
	        name, $$3, $$5, $$7, $$9; \
	      bad = $$3 + $$5 + $$7 != 0 } END { exit (!found || bad) }' $$log || failed=1; \
	done; \
	exit $$failed

# The same graph on one context, 16 windows of several iterations each, where
# every window's priors and detectors wait on the decode before it. The case
# is written from a fixed seed into the build folder.
perf-one: $(BUILD)/tb/111/Vtb_top $(PERF_DIR)/cases/cols2048_one/stream.txt
	$(BUILD)/tb/111/Vtb_top +test=case +case=$(PERF_DIR)/cases/cols2048_one +seed=3 +perf \
	  > $(PERF_DIR)/cols2048_one.log 2>&1 || { tail -30 $(PERF_DIR)/cols2048_one.log; exit 1; }
	@grep -E "^perf|^PASS" $(PERF_DIR)/cols2048_one.log
	@awk '/^perf idle_prior/ { found = 1; \
	    printf "cols2048_one: engine idle %d cycles for priors, %d for detectors (target 0), %d for carries\n", \
	      $$3, $$5, $$7; \
	    bad = $$3 + $$5 != 0 } END { exit (!found || bad) }' $(PERF_DIR)/cols2048_one.log

# Edge utilization and cycles per iteration on the full-size graph, as the
# compiler packs it (full groups of translates, which it finds in the rows).
# The cases are written from fixed seeds into the build folder.
PERF_FULL_CASES := full_size full_size_tiles

# Extra plusargs of the full-size runs, such as +osd=3 for the post-processor
# with growth (make perf-full PERF_ARGS=+osd=3 PERF_DIR=build/perf_osd).
PERF_ARGS ?=

# The post-processor at full size: a case where BP leaves a quarter or more
# of the windows unconverged, run without growth (OSD 1) and with it (OSD 3).
# The run fails if fewer windows ran the post-processor. Its utilization is
# reported and not judged, because leg 0 is cut to six iterations.
PERF_OSD_CASES := full_size_osd
PERF_OSD_RUNS := nogrow grow

perf-full: $(PERF_FULL_CASES:%=$(PERF_DIR)/%.log) \
    $(foreach run,$(PERF_OSD_RUNS),$(PERF_OSD_CASES:%=$(PERF_DIR)/%.$(run).log))
	@failed=0; \
	for name in $(PERF_FULL_CASES); do \
	  grep -E "^perf|^PASS" $(PERF_DIR)/$$name.log; \
	  awk -v name=$$name '/^perf edge_utilization/ { u = $$3 } /^perf cycles_per_iteration/ { c = $$3 } \
	    END { if (u == "" || c == "") { print name ": no figures"; exit 1 } \
	      printf "%s: edge utilization %.1f%% (target at least 85%%), %.0f cycles per iteration (target about 1,100)\n", \
	        name, u, c; \
	      exit (u < 85) }' $(PERF_DIR)/$$name.log || failed=1; \
	done; \
	for name in $(PERF_OSD_CASES); do \
	  for run in $(PERF_OSD_RUNS); do \
	    log=$(PERF_DIR)/$$name.$$run.log; \
	    grep -E "^perf|^PASS|^counter OSD" $$log; \
	    if test $$run = grow; then label="with growth"; plan=6,000; else label="without growth"; plan=3,000; fi; \
	    awk -v name=$$name -v run="$$label" -v plan=$$plan \
	      '/^perf windows/ { w = $$3 } /^perf edge_utilization/ { u = $$3 } /^perf cycles_per_iteration/ { c = $$3 } \
	      /^counter OSD_WINDOWS/ { o = $$3; s = $$5; v = $$7; f = $$9; k = $$11 } \
	      END { if (w == "" || u == "" || c == "" || o == "") { print name " " run ": no figures"; exit 1 } \
	        if (o == 0) { print name " " run ": no window ran the post-processor"; exit 1 } \
	        printf "%s, post-processor %s: %d of %d windows ran it (%d solved, %d overflow, %d failed), %.0f cycles per window (plan about %s), edge utilization %.1f%%, %.0f cycles per iteration\n", \
	          name, run, o, w, s, v, f, k / o, plan, u, c; \
	        if (4 * o < w) { print name " " run ": fewer than a quarter of the windows ran the post-processor"; exit 1 } }' \
	      $$log || failed=1; \
	  done; \
	done; \
	exit $$failed

$(PERF_DIR)/%.log: $(TB_FULL) $(PERF_DIR)/cases/%/stream.txt
	$(TB_FULL) +test=case +case=$(PERF_DIR)/cases/$* +seed=1 +perf +max_cycles=50000000 $(PERF_ARGS) \
	  > $@.run 2>&1 || { tail -30 $@.run; exit 1; }
	@mv $@.run $@

$(PERF_DIR)/%.nogrow.log: $(TB_FULL) $(PERF_DIR)/cases/%/stream.txt
	$(TB_FULL) +test=case +case=$(PERF_DIR)/cases/$* +seed=1 +perf +max_cycles=50000000 +osd=1 \
	  > $@.run 2>&1 || { tail -30 $@.run; exit 1; }
	@mv $@.run $@

$(PERF_DIR)/%.grow.log: $(TB_FULL) $(PERF_DIR)/cases/%/stream.txt
	$(TB_FULL) +test=case +case=$(PERF_DIR)/cases/$* +seed=1 +perf +max_cycles=50000000 +osd=3 \
	  > $@.run 2>&1 || { tail -30 $@.run; exit 1; }
	@mv $@.run $@

# Relay legs at full size: the full-size graph with leg 0 cut to three
# iterations, and windows of 20 rounds that use all 160 slot words. Every
# result, LEGS and UNCONVERGED are checked against the model. The gap from a
# leg's last issue to the next leg's first issue must stay within the window's
# words plus LatPipe.
PERF_RELAY_CASES := relay_full long_window_full

perf-relay: $(PERF_RELAY_CASES:%=$(PERF_DIR)/%.relay.log)
	@failed=0; \
	for name in $(PERF_RELAY_CASES); do \
	  grep -E "^perf|^PASS|^relay leg gap|^counter" $(PERF_DIR)/$$name.relay.log; \
	  awk -v name=$$name '/^perf edge_utilization/ { u = $$3 } /^perf cycles_per_iteration/ { c = $$3 } \
	    /^relay leg gap:/ { legs = $$4; gap = $$7; words = $$10; lat = $$13 + 0 } \
	    END { if (u == "" || legs == "") { print name ": no figures or no relay leg ran"; exit 1 } \
	      printf "%s: %d relay legs, largest leg gap %d cycles at %d words (bound %d), edge utilization %.1f%%, %.0f cycles per iteration\n", \
	        name, legs, gap, words, words + lat, u, c; \
	      exit (gap > words + lat) }' $(PERF_DIR)/$$name.relay.log || failed=1; \
	done; \
	exit $$failed

$(PERF_DIR)/%.relay.log: $(TB_FULL) $(PERF_DIR)/cases/%/stream.txt
	$(TB_FULL) +test=relay +case=$(PERF_DIR)/cases/$* +seed=1 +perf +max_cycles=50000000 \
	  > $@.run 2>&1 || { tail -30 $@.run; exit 1; }
	@mv $@.run $@

$(PERF_DIR)/cases/%/stream.txt: dv/gen/perf_cases.py dv/gen/compiler.py dv/gen/tables.py | $(GEN_ENV)
	$(GEN_PYTHON) dv/gen/perf_cases.py --out $(PERF_DIR)/cases --only $*
.PRECIOUS: $(PERF_DIR)/cases/%/stream.txt

$(PERF_DIR)/cases/long_window_full/stream.txt: dv/gen/make_cases.py dv/gen/compiler.py dv/gen/tables.py | $(GEN_ENV)
	$(GEN_PYTHON) dv/gen/make_cases.py --full --out $(PERF_DIR)/cases --only long_window_full

# The full-size cases come from the compiler alone, and make cases writes them too.
perf-cases: | $(GEN_ENV)
	$(GEN_PYTHON) dv/gen/perf_cases.py --out $(PERF_DIR)/cases --only $(PERF_FULL_CASES) $(PERF_OSD_CASES) relay_full
	$(GEN_PYTHON) dv/gen/make_cases.py --full --out $(PERF_DIR)/cases

cases: perf-cases
