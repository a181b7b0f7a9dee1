# SymbiYosys proofs of the read tracker and writeback, the store side,
# completion and the setup IDs of the AGU element engine

FORMAL_DIR := build/formal
FORMAL_SBY := ojv_rtrk_wb.sby
FORMAL_TASKS := life kill cpl bytes progress dbe
FORMAL_CPL_SBY := ojv_cpl.sby
FORMAL_CPL_TASKS := once
FORMAL_ST_SBY := ojv_st.sby
FORMAL_ST_TASKS := st_commit st_wid st_once
FORMAL_SETUP_SBY := ojv_agu_setup.sby
FORMAL_SETUP_TASKS := setup_landing setup_distinct
SBY ?= sby
FORMAL_PAR ?= $(shell nproc)

# Each job is a .sby file and one of its tasks, the longest first
FORMAL_JOBS := $(addprefix $(FORMAL_ST_SBY):,$(FORMAL_ST_TASKS)) \
	$(addprefix $(FORMAL_CPL_SBY):,$(FORMAL_CPL_TASKS)) \
	$(addprefix $(FORMAL_SETUP_SBY):,$(FORMAL_SETUP_TASKS)) \
	$(addprefix $(FORMAL_SBY):,$(FORMAL_TASKS))

.PHONY: formal

# The tasks run in parallel, at most FORMAL_PAR at a time, because each task's
# time limit counts wall-clock time. A failed, undecided or timed-out proof
# fails the target, and so does a task that leaves no PASS status behind. sby
# runs on a copy of the .sby file so that its status database lands in the
# build folder.
formal:
	@mkdir -p $(FORMAL_DIR)
	@cp formal/$(FORMAL_SBY) formal/$(FORMAL_CPL_SBY) formal/$(FORMAL_ST_SBY) \
	  formal/$(FORMAL_SETUP_SBY) $(FORMAL_DIR)/
	@for j in $(FORMAL_JOBS); do rm -rf $(FORMAL_DIR)/$${j#*:}; done
	@printf '%s\n' $(FORMAL_JOBS) | xargs -P $(FORMAL_PAR) -I{} bash -c \
	  'j={}; f=$${j%%:*}; t=$${j#*:}; \
	   timeout 600 $(SBY) -f -d $(FORMAL_DIR)/$$t $(FORMAL_DIR)/$$f $$t > $(FORMAL_DIR)/$$t.log 2>&1' \
	  || true
	@rc=0; \
	for j in $(FORMAL_JOBS); do \
	  t=$${j#*:}; \
	  status=$$(cat $(FORMAL_DIR)/$$t/status 2>/dev/null || echo "NO STATUS"); \
	  echo "formal $$t: $$(grep -h 'summary: Elapsed clock' $(FORMAL_DIR)/$$t.log | sed 's/.*secs)\]: //') $$status"; \
	  case "$$status" in PASS*) ;; *) rc=1 ;; esac; \
	done; \
	exit $$rc
