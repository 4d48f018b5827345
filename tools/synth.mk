syn_default_goal := $(.DEFAULT_GOAL)

# ASAP7 SLOW CORNER
SYN_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(SYN_PLATFORM)/lib/NLDM
SYN_LIBS := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_,\
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# RAM macros of the platform that the tiling wrappers instantiate. Their
# libraries come after the cells', because the first library sets the units.
SYN_MACROS := fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYN_MACRO_LIBS := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))

# RUNS
SYN_SDC := syn/lbv.sdc
SYN_DIR = $(BUILD)/synth
SYN_THREADS ?= $(JOBS)

# Every run reads the RAM wrappers with the macro mapping. An array over this
# size that is left as flops stops the run.
SYN_MEM_BITS := 4096
SYN_DEFINES := LBV_ASAP7_MACROS
SYN_MACRO_FILES := $(shell sed -e 's|//.*||' rtl/lbv_asap7.f)

# A macro address reaches every tile of its array, up to several dozen pins of
# 5 fF each. Synthesis builds buffer trees for a net to this many register or
# macro data pins, so that the netlist timing does not see those nets bare.
SYN_PIN_TREES := 16

SYN_TEST_PARAMS := NumCtx=4 SlotWords=24 CsWords=64 NumRecords=128 \
  MechEntries=4096 ObsEntries=1024 BndEntries=1024

# Units synthesized alone, at their default sizes
SYN_UNITS := cnp benes hazard_sb post_mem vnu graph_store dma sched ingest osd osd_rows
SYN_FILES_osd := lbv_osd
SYN_FILES_osd_rows := lbv_osd_rows
SYN_FILES_cnp := lbv_ram_1r1w lbv_cnp
SYN_FILES_benes := lbv_benes
SYN_FILES_dma := lbv_dma
SYN_FILES_hazard_sb := lbv_ram_1r1w lbv_hazard_sb
SYN_FILES_post_mem := lbv_ram_1r1w lbv_post_mem
SYN_FILES_vnu := lbv_ram_1r1w lbv_vnu_legs lbv_vnu_sweep lbv_vnu
SYN_FILES_graph_store := lbv_ram_1r1w lbv_ram_1rw lbv_hazard_sb lbv_graph_store_pool \
  lbv_graph_store_load lbv_graph_store_seq lbv_graph_store_issue lbv_graph_store
SYN_FILES_sched := lbv_ram_1r1w lbv_sched
SYN_FILES_ingest := lbv_ram_1r1w lbv_ingest_parse lbv_ingest_ring lbv_ingest_window \
  lbv_ingest_issue lbv_ingest

# Shipped file list and the macro tiling, without comments
syn_top_files = $(shell sed -e 's|//.*||' rtl/lbv.f) $(SYN_MACRO_FILES)

# Worst setup path of one group, as slack, start, end and cells on the path.
# $(1): from, $(2): to, $(3): group name, $(4): run folder
syn_group = "report_checks -path_delay max -from $(1) -to $(2) -format full > $(4)/path_$(3).rpt"

# Cells, area, macros and the worst path of each group, with its logic depth in cells
syn_summary = { cat $(1)/results.rpt && grep -h "FLOW-040" $(1)/synth.log && \
  awk '$$3 ~ /^fake/ { count += $$1; area += $$2 } END { printf "macros %d, area %.1f\n", count, area }' $(1)/cells.rpt && \
  awk 'FNR == 1 { group = FILENAME; sub(/.*path_/, "", group); sub(/\.rpt$$/, "", group) } \
       /^Startpoint/ { start = $$2; sub(/,$$/, "", start); from[group] = start } \
       /^Endpoint/ { end = $$2; sub(/,$$/, "", end); to[group] = end; slack[group] = $$4 } \
       / -> / { depth[group]++ } \
       END { split("reg2reg in2reg reg2out in2out", groups, " "); \
             for (i = 1; i <= 4; i++) { g = groups[i]; \
               if (g in slack) printf "%-8s slack %10s  depth %3d  %s -> %s\n", g, slack[g], depth[g], from[g], to[g]; \
               else printf "%-8s no path\n", g } }' \
      $(1)/path_reg2reg.rpt $(1)/path_in2reg.rpt $(1)/path_reg2out.rpt $(1)/path_in2out.rpt && \
  echo "failing endpoints $$(grep -c '^Endpoint' $(1)/failing.rpt)"; }

# Watched paths of the whole block, one report each, and the full path beside it
# (watch_NAME_path.rpt). A path fails the run
# when it keeps less than SYN_WATCH_SLACK (ps), when its report gives no
# slack, or when a pattern names no register of the netlist.
# $(1): run folder
SYN_WATCH := syn/watched_paths.txt
SYN_WATCH_SLACK ?= 100
# Every endpoint with less than this (ps) is listed in near.rpt, to find the
# paths that a later run may push past the clock
SYN_NEAR_SLACK ?= 250
syn_watch_script = awk -v dir=$(abspath $(1)) '!/^\#/ && NF == 3 { \
	  from = ($$2 == "-") ? "" : $$2; to = ($$3 == "-") ? "" : $$3; \
	  gsub(",", " ", from); gsub(",", " ", to); \
	  printf "set missing {}\nforeach pattern {%s %s} { if {[llength [get_cells $$pattern]] == 0} { lappend missing $$pattern } }\n", from, to; \
	  printf "if {[llength $$missing]} { set file [open %s/watch_%s.rpt w]; puts $$file \"nothing named $$missing\"; close $$file } else {\n", dir, $$1; \
	  printf "  report_checks -path_delay max%s%s -format end > %s/watch_%s.rpt\n", \
	    (from == "") ? "" : " -from [get_cells {" from "}]", (to == "") ? "" : " -to [get_cells {" to "}]", dir, $$1; \
	  printf "  report_checks -path_delay max%s%s -format full > %s/watch_%s_path.rpt\n}\n", \
	    (from == "") ? "" : " -from [get_cells {" from "}]", (to == "") ? "" : " -to [get_cells {" to "}]", dir, $$1 }' \
	  $(SYN_WATCH) > $(1)/watch.tcl
syn_watch_summary = names=$$(awk '!/^\#/ && NF == 3 { print $$1 }' $(SYN_WATCH)); \
	test -n "$$names" || { echo "watch: no path in $(SYN_WATCH)"; exit 1; }; \
	failed=""; \
	for name in $$names; do \
	  awk -v name=$$name -v least=$(SYN_WATCH_SLACK) ' \
	    /^Endpoint/ { end = $$2; sub(/,$$/, "", end); slack = $$4; sub(/,$$/, "", slack); \
	      if ($$3 != "slack" || slack !~ /^[-+]?[0-9]+(\.[0-9]+)?$$/) { \
	        printf "watch %-18s no slack  %s\n", name, $$0; bad = 1; next } \
	      printf "watch %-18s slack %10s  %s -> %s\n", name, slack, $$NF, end; found = 1; \
	      if (slack + 0 < least) { printf "watch %-18s below %d ps\n", name, least; bad = 1 } } \
	    /^nothing named/ { print "watch " name ": " $$0; bad = 1 } \
	    END { if (!found && !bad) printf "watch %-18s no path\n", name; exit (bad || !found) }' \
	    $(1)/watch_$$name.rpt || failed="$$failed $$name"; \
	done; \
	test -z "$$failed" || { echo "watch: failed:$$failed"; exit 1; }

# One synthesis run. $(1): top module, $(2): sources, $(3): parameters, $(4): run folder,
# $(5): stages folder that guides the equivalence check, or empty, $(6): watch the
# paths of SYN_WATCH when not empty.
# The layout estimate passes only on note FLOW-040 saying that the clock is
# met, so a missing note or any other wording fails the run.
define SYN_RUN
	@mkdir -p $(4)
	$(if $(5),@rm -rf $(5))
	printf '%s\n' $(2) > $(4)/files.f
	$(if $(6),$(call syn_watch_script,$(4)))
	$(GATESYN) -e "set_thread_count $(SYN_THREADS)" \
	  "read_liberty {$(SYN_LIBS) $(SYN_MACRO_LIBS)}" \
	  "set_dont_use {$(SYN_DONT_USE)}" \
	  "set_memory_limit $(SYN_MEM_BITS)" \
	  "set_design_rules -same_polarity" \
	  "set_reset_inputs rst_n" \
	  "read_rtl -top $(1) $(addprefix -define ,$(SYN_DEFINES)) $(addprefix -parameter ,$(3)) $(2)" \
	  "read_sdc $(SYN_SDC)" \
	  "set_layout_estimate -figures {pin_trees $(SYN_PIN_TREES)}" \
	  "synthesize$(if $(5), -stages $(abspath $(5)))" \
	  "write_netlist $(4)/$(1).v" \
	  "report_results > $(4)/results.rpt" \
	  "report_cell_usage -flat > $(4)/cells.rpt" \
	  "report_checks -path_delay max -group_count 5 -format full > $(4)/setup.rpt" \
	  "report_checks -path_delay min -format full > $(4)/hold.rpt" \
	  "report_checks -path_delay max -group_count 100000 -slack_max 0 -format end > $(4)/failing.rpt" \
	  "report_checks -path_delay max -group_count 100000 -slack_max $(SYN_NEAR_SLACK) -format end > $(4)/near.rpt" \
	  $(call syn_group,[all_registers],[all_registers],reg2reg,$(4)) \
	  $(call syn_group,[all_inputs -no_clocks],[all_registers],in2reg,$(4)) \
	  $(call syn_group,[all_registers],[all_outputs],reg2out,$(4)) \
	  $(call syn_group,[all_inputs -no_clocks],[all_outputs],in2out,$(4)) \
	  $(if $(6),"source $(abspath $(4))/watch.tcl") \
	  "puts \"worst setup slack [worst_slack -max] ps\"" \
	  "if {[worst_slack -max] < 0} { puts {negative setup slack}; exit 1 }" \
	  > $(4)/synth.log 2>&1; \
	status=$$?; \
	$(call syn_summary,$(4)) > $(4)/timing.txt || status=1; \
	$(if $(6),( $(call syn_watch_summary,$(4)) ) >> $(4)/timing.txt || status=1;) \
	cat $(4)/timing.txt; \
	estimate=$$(grep -h "\[FLOW-040\]" $(4)/synth.log); \
	if test -z "$$estimate" || echo "$$estimate" | grep -vq "the clock of [0-9.]* ps is met with [0-9.]* ps to spare"; then \
	  echo "setup not met by the layout estimate"; status=1; fi; \
	test $$status -eq 0 || { grep -h "ERROR\|negative setup" $(4)/synth.log | head -20; exit 1; }
endef

.PHONY: synth synth-test synth-units $(addprefix synth-,$(SYN_UNITS))

# Full-size block
synth:
	@test -f rtl/lbv.f || { echo "synth: rtl/lbv.f is missing"; exit 1; }
	$(call SYN_RUN,lbv_top,$(syn_top_files),,$(SYN_DIR)/top,,watch)

# Block at the test build sizes
synth-test:
	@test -f rtl/lbv.f || { echo "synth-test: rtl/lbv.f is missing"; exit 1; }
	$(call SYN_RUN,lbv_top,$(syn_top_files),$(SYN_TEST_PARAMS),$(SYN_DIR)/top_test,,watch)

# Engine units alone. Every unit runs, and the target fails if any of them failed.
synth-units:
	@failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "synth-units: failed:$$failed"; exit 1; }

define syn_unit_rule
synth-$(1):
	$$(call SYN_RUN,lbv_$(1),rtl/lbv_pkg.sv $(addprefix rtl/,$(addsuffix .sv,$(SYN_FILES_$(1)))) $(SYN_MACRO_FILES),,$(SYN_DIR)/$(1),$(SYN_DIR)/$(1)/stages)
endef
$(foreach unit,$(SYN_UNITS),$(eval $(call syn_unit_rule,$(unit))))

# Including this file leaves the default goal as it was
.DEFAULT_GOAL := $(syn_default_goal)
