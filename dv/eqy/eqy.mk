# Equivalence of the module splits with eqy, outside make ci

EQY ?= eqy
EQY_JOBS ?= 2
EQY_TIME ?= 1800
EQY_DIR := $(BUILD)/eqy

# Commits whose RTL the configurations read, extracted with git. The gate of
# every split but xlat_pend and agu_link is the RTL of d95127f, the first
# release with all the splits, so later logic changes to these modules do not
# show up here as differences of the split.
EQY_COMMITS := 8ba3e49 eb64a99 219149e d95127f 9aca61d b5de7b2

# Run name and configuration
EQY_CONFIGS := \
	wb:formal/eqy/ojv_wb_split.eqy \
	ord:formal/eqy/ojv_ord_split.eqy \
	xlat:dv/eqy/xlat.eqy \
	xlat_pend:dv/eqy/xlat_pend.eqy \
	st_cap:dv/eqy/st_cap.eqy \
	agu_contig:dv/eqy/agu_contig.eqy \
	agu_elem_pipe:dv/eqy/agu_elem_pipe.eqy \
	agu_link:dv/eqy/agu_link.eqy \
	wtrk_tick:formal/eqy/ojv_st_wtrk_tick.eqy \
	rtrk_tick:formal/eqy/ojv_rtrk_tick.eqy

EQY_RUNS ?= $(foreach c,$(EQY_CONFIGS),$(firstword $(subst :, ,$(c))))

.PHONY: eqy-splits eqy-gold

eqy-gold:
	@for c in $(EQY_COMMITS); do \
	  rm -rf $(EQY_DIR)/gold/$$c && mkdir -p $(EQY_DIR)/gold/$$c && \
	  git archive $$c rtl | tar -x -C $(EQY_DIR)/gold/$$c || exit 1; \
	done

# One run at a time, each with EQY_JOBS jobs and stopped after EQY_TIME
# seconds. A run passes only when eqy proves the designs equivalent. The
# count of proved partitions comes from the status of each one, so a run that
# was stopped still reports how far it got.
eqy-splits: eqy-gold
	@rc=0; \
	for c in $(EQY_CONFIGS); do \
	  n=$${c%%:*}; f=$${c#*:}; d=$(EQY_DIR)/$$n; \
	  case " $(EQY_RUNS) " in *" $$n "*) ;; *) continue ;; esac; \
	  rm -rf $$d $$d.log; start=$$(date +%s); \
	  nice -n 10 timeout $(EQY_TIME) $(EQY) -f -j $(EQY_JOBS) -d $$d $$f > $$d.log 2>&1; \
	  status=$$?; secs=$$(( $$(date +%s) - start )); \
	  total=$$(cat $$d/partition.list 2>/dev/null | wc -l); \
	  proved=0; failed=0; \
	  if [ -f $$d/summary_targets.list ]; then \
	    proved=$$(cd $$d && cat $$(cat summary_targets.list) 2>/dev/null | grep -c PASS); \
	    failed=$$(cd $$d && cat $$(cat summary_targets.list) 2>/dev/null | grep -c FAIL); \
	  fi; \
	  if [ $$status -eq 0 ] && [ $$total -gt 0 ] && grep -q 'Successfully proved designs equivalent' $$d.log; then \
	    result=PASS; \
	  elif [ $$status -eq 124 ]; then \
	    result=TIMEOUT; rc=1; \
	  else \
	    result=FAIL; rc=1; \
	  fi; \
	  echo "eqy $$n: $$proved of $$total partitions proved, $$failed not equivalent, $$secs s, $$result"; \
	done; \
	exit $$rc
