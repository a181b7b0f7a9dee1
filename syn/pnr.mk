# Layout of the block on the OpenROAD flow, ASAP7, outside CI
#
# Each run of PNR_RUNS is a file syn/pnr/RUN.mk that names the design, its
# file list and its parameters, then reads syn/config.mk. The runs go one
# after another, because one layout takes most of the machine's memory.

PNR_DIR := $(BUILD)/pnr
PNR_RUNS ?= $(basename $(notdir $(wildcard syn/pnr/*.mk)))
PNR_CORES ?= $(shell nproc)
PNR_TIMEOUT ?= 14400

.PHONY: pnr $(addprefix pnr-,$(PNR_RUNS))

# Every run goes ahead even when an earlier one fails, and the target fails
# at the end if any run did not pass its check
pnr:
	@failed=""; \
	for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-$$run || failed="$$failed $$run"; \
	done; \
	echo "pnr: results"; \
	for run in $(PNR_RUNS); do \
	  cat $(PNR_DIR)/$$run/check.log 2>/dev/null || echo "pnr $$run: FAIL no check result"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL$$failed"; exit 1; fi; \
	echo "pnr: PASS, $(words $(PNR_RUNS)) runs"

# One run: its own copy of the sources, config and scripts under build/pnr/RUN
$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "pnr: FLOW_HOME does not name an OpenROAD flow" >&2; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*/src/rtl
	cp rtl/*.f $(PNR_DIR)/$*/src/
	cp rtl/*.v rtl/*.vh $(PNR_DIR)/$*/src/rtl/
	cp syn/config.mk syn/constraints.sdc syn/hold_repair.tcl syn/macro_grid.tcl syn/pnr_report.tcl syn/pnr_check.py $(PNR_DIR)/$*/
	cp syn/pnr/$*.mk $(PNR_DIR)/$*/run.mk
	cd $(PNR_DIR)/$* && timeout $(PNR_TIMEOUT) $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_DIR)/$*/run.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$*/flow NUM_CORES=$(PNR_CORES) finish
	cd $(PNR_DIR)/$* && $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_DIR)/$*/run.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$*/flow \
	  run RUN_SCRIPT=$(CURDIR)/$(PNR_DIR)/$*/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report
	python3 syn/pnr_check.py $* \
	  $$(ls -d $(PNR_DIR)/$*/flow/reports/asap7/*/base) \
	  $$(ls -d $(PNR_DIR)/$*/flow/logs/asap7/*/base) > $(PNR_DIR)/$*/check.log; \
	  status=$$?; cat $(PNR_DIR)/$*/check.log; exit $$status
