# Oujda-VLSU build and test targets

SHELL := /bin/bash
BUILD := build
RTL_F := rtl/ojv_lsu.f
SYN_F := rtl/ojv_lsu_syn.f
MACRO_MODELS := syn/fakeregfile_64x64.v syn/fakeregfile_128x64.v
TOP := ojv_lsu
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Longest build first, because the builds share the cores
UNIT_TESTS := rtrk st agu agu_elem coal secded

.PHONY: all ci lint elab test test-review test-unit test-top test-rtl test-macros mutants clean

all: lint elab test

# What CI runs
ci: lint elab test formal coverage

# Verilator -Wall and slang on both shipped builds: simulation RAMs and
# register-file macros; the C register header compiles on its own
lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -q -f $(RTL_F) --top $(TOP)
	$(VERILATOR) --lint-only -Wall -f $(SYN_F) $(MACRO_MODELS) --top-module $(TOP)
	$(SLANG) -q -f $(SYN_F) $(MACRO_MODELS) --top $(TOP)
	$(CC) -fsyntax-only -std=c11 -Wall -Wextra -pedantic -Werror sw/ojv_regs_check.c

# Yosys elaboration: no latch, no combinational loop, no undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

test: test-review test-unit test-top cosim gate-rtl

# Every test or run that the design review cites must exist
test-review:
	python3 dv/tests/check_review.py

test-unit:
	bash dv/unit/run_unit.sh $(UNIT_TESTS)

test-top: test-rtl test-macros

test-rtl:
	bash dv/run_tests.sh

test-macros:
	bash dv/run_tests.sh --macros

-include model/model.mk
-include formal/formal.mk
-include dv/coverage.mk
-include dv/cosim/cosim.mk
-include dv/mutants/mutants.mk
-include dv/soak.mk
-include dv/eqy/eqy.mk
-include syn/synth.mk
-include syn/pnr.mk

clean:
	rm -rf $(BUILD)
