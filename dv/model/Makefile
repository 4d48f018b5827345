BUILD ?= ../../build/model
CC ?= gcc
CFLAGS ?= -std=c99 -O2 -Wall -Wextra
LIBRARY = lbvm_arith.c lbvm_case.c lbvm_commit.c lbvm_decode.c lbvm_double.c lbvm_graph.c lbvm_ingest.c \
          lbvm_host.c lbvm_osd.c lbvm_parity.c lbvm_regs.c lbvm_result.c lbvm_tables.c
HEADERS = lbv_model.h lbvm_internal.h lbvm_case.h
PROGRAMS = $(BUILD)/lbvm_run $(BUILD)/bp_double $(BUILD)/selftest

.PHONY: all test cxx clean

all: $(PROGRAMS)

$(BUILD)/%: %.c $(LIBRARY) $(HEADERS)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -DLBVM_MAIN -o $@ $< $(LIBRARY) -lm

test: $(BUILD)/selftest
	$(BUILD)/selftest

# The testbench compiles these sources as C++.
cxx:
	@mkdir -p $(BUILD)
	g++ -x c++ -std=c++17 -O2 -Wall -Wextra -fsyntax-only $(LIBRARY) lbvm_run.c bp_double.c selftest.c

clean:
	rm -f $(PROGRAMS)
