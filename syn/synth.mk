# Full-size synthesis on the OpenROAD flow, ASAP7, outside CI

SYNTH_DIR := $(BUILD)/synth
SYNTH_CORES ?= 4
SYNTH_TIMEOUT ?= 5400

SYNTH_FLOW = cd $(SYNTH_DIR) && timeout $(SYNTH_TIMEOUT) $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/$(SYNTH_DIR)/config.mk \
  WORK_HOME=$(CURDIR)/$(SYNTH_DIR)/flow \
  NUM_CORES=$(SYNTH_CORES)

SYNTH_SUMMARY := $(SYNTH_DIR)/flow/reports/asap7/ojv_lsu/base/synth_summary.rpt
SYNTH_SECTIONS := cells macros area 'WC wns' 'WC tns' 'WC failing endpoints' \
  'WC rst_n worst slack' 'worst 5 endpoints' \
  'worst register-to-register' 'port-to-port paths'

.PHONY: synth

# The flow runs on a copy of the sources and scripts in build/synth, so it
# writes nothing into the source tree or FLOW_HOME.
synth:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not name an OpenROAD flow" >&2; exit 1; }
	rm -rf $(SYNTH_DIR)/src $(SYNTH_DIR)/flow
	mkdir -p $(SYNTH_DIR)/src/rtl
	cp $(SYN_F) $(SYNTH_DIR)/src/
	cp $(filter %.v,$(shell cat $(SYN_F))) rtl/*.vh $(SYNTH_DIR)/src/rtl/
	cp syn/config.mk syn/constraints.sdc syn/hold_repair.tcl syn/synth_report.tcl $(SYNTH_DIR)/

	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/$(SYNTH_DIR)/synth_report.tcl RUN_LOG_NAME_STEM=synth_report

	@cat $(SYNTH_SUMMARY)
	@for section in $(SYNTH_SECTIONS); do \
	  grep -q "^synth: $$section" $(SYNTH_SUMMARY) || \
	    { echo "synth: no $$section in the report" >&2; exit 1; }; \
	done
	@test "$$(sed -n '/^Startpoint/,$$p' $(SYNTH_SUMMARY) | tail -n +3 | grep -c .)" -ge 5 || \
	  { echo "synth: fewer than 5 paths in the report" >&2; exit 1; }
	@grep -q '^synth: port-to-port paths 0$$' $(SYNTH_SUMMARY) || \
	  { echo "synth: a path from an input to an output, see the report" >&2; exit 1; }

# Gate-level checks of the make synth netlist in Icarus, outside CI: one
# directed top-level test and the reset exit from X
NETLIST := $(SYNTH_DIR)/flow/results/asap7/ojv_lsu/base/1_2_yosys.v
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v
NETLIST_DIR := $(BUILD)/netlist
NETLIST_TIMEOUT ?= 14400
GATE_RTL_TIMEOUT ?= 600
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: netlist netlist-input netlist-test netlist-reset gate-rtl

netlist: netlist-reset netlist-test

netlist-input:
	@test -f $(NETLIST) || \
	  { echo "netlist: $(NETLIST) is missing, run make synth first" >&2; exit 1; }
	@test $(words $(filter %RVT_TT_201020.v %RVT_TT_220101.v,$(CELL_MODELS))) -eq 5 && \
	  test -f $(CELL_DIR)/empty.v || \
	  { echo "netlist: no ASAP7 cell models in $(CELL_DIR)" >&2; exit 1; }

# Build dv/tb/ojv_tb_gate_test.sv on a design in Icarus, run it, and run it
# again with +corrupt, which flips one byte of one R beat and must fail.
# Arguments: build folder, design sources, time limit of each step.
define gate_test
	mkdir -p $(1)
	@start=$$(date +%s); \
	timeout $(3) $(IVERILOG) -g2012 -s ojv_tb_gate_test -I rtl -I dv/tb -o $(1)/tb.vvp \
	  $(2) dv/tb/ojv_tb_gate_test.sv > $(1)/compile.log 2>&1 || \
	  { tail -n 20 $(1)/compile.log; echo "gate_test: Icarus build failed" >&2; exit 1; }; \
	built=$$(date +%s); \
	timeout $(3) $(VVP) -n $(1)/tb.vvp > $(1)/run.log 2>&1; \
	status=$$?; \
	ran=$$(date +%s); \
	timeout $(3) $(VVP) -n $(1)/tb.vvp +corrupt > $(1)/corrupt.log 2>&1; \
	corrupt_status=$$?; \
	done=$$(date +%s); \
	grep -E '^(PASS|FAIL) gate_test' $(1)/run.log || tail -n 20 $(1)/run.log; \
	grep -E '^(PASS|FAIL) gate_test' $(1)/corrupt.log | sed 's/^/+corrupt: /'; \
	echo "gate_test: Icarus build $$((built - start)) s, run $$((ran - built)) s, +corrupt run $$((done - ran)) s"; \
	test $$status -eq 0 && grep -q '^PASS gate_test' $(1)/run.log || \
	  { echo "gate_test: failed (exit $$status)" >&2; exit 1; }; \
	test $$corrupt_status -eq 0 && grep -q '^FAIL gate_test' $(1)/corrupt.log && \
	  ! grep -q '^PASS gate_test' $(1)/corrupt.log || \
	  { echo "gate_test: the +corrupt run did not fail (exit $$corrupt_status)" >&2; exit 1; }
endef

netlist-test: netlist-input
	$(call gate_test,$(NETLIST_DIR)/test,$(NETLIST) $(CELL_MODELS) $(MACRO_MODELS),$(NETLIST_TIMEOUT))

# The same testbench on the RTL of the synthesis file list
gate-rtl:
	$(call gate_test,$(BUILD)/gate_rtl,-f $(SYN_F) $(MACRO_MODELS),$(GATE_RTL_TIMEOUT))

# Every flop starts at X in Icarus, so a control output that still depends on
# a flop without reset shows up as X after reset.
netlist-reset: netlist-input
	mkdir -p $(NETLIST_DIR)/reset
	@start=$$(date +%s); \
	timeout $(NETLIST_TIMEOUT) $(IVERILOG) -g2012 -s ojv_tb_gate_reset -I rtl -I dv/tb -o $(NETLIST_DIR)/reset/tb.vvp \
	  $(NETLIST) $(CELL_MODELS) $(MACRO_MODELS) dv/tb/ojv_tb_gate_reset.sv \
	  > $(NETLIST_DIR)/reset/compile.log 2>&1 || \
	  { tail -n 20 $(NETLIST_DIR)/reset/compile.log; echo "netlist: Icarus build failed" >&2; exit 1; }; \
	built=$$(date +%s); \
	timeout $(NETLIST_TIMEOUT) $(VVP) -n $(NETLIST_DIR)/reset/tb.vvp > $(NETLIST_DIR)/reset/run.log 2>&1; \
	status=$$?; \
	done=$$(date +%s); \
	tail -n 22 $(NETLIST_DIR)/reset/run.log; \
	echo "netlist: Icarus build $$((built - start)) s, run $$((done - built)) s"; \
	test $$status -eq 0 && grep -q '^PASS gate_reset' $(NETLIST_DIR)/reset/run.log || \
	  { echo "netlist: reset check failed (exit $$status)" >&2; exit 1; }
