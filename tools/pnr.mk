# layout
# Each unit of PNR_UNITS is synthesized with its inner stages kept, placed and
# routed by laypnr under OpenROAD-flow-scripts, checked from the flow's
# reports and proved equal to its RTL by eqcheck. A unit's verdict goes to
# PNR_DIR/<unit>/result, and the run fails if any unit fails. The router and
# the checker are left out of make check-tools, because CI does not lay out.
PNR_CONFIG ?= pnr/config.mk
PNR_CHECK ?= pnr/check_layout.py
PNR_DIR ?= $(BUILD)/pnr
PNR_UNITS ?= $(TOP)
PNR_CORES ?= 4
PNR_TIMEOUT ?= 6000
PNR_PERIOD ?= 1876
PNR_EQ_BUDGET ?= 3600
PNR_EQ_THREADS ?= $(PNR_CORES)
PNR_FLOW_RESULTS = $(PNR_DIR)/$(1)/layout/flow/results/asap7/$(1)/base
PNR_FLOW_REPORTS = $(PNR_DIR)/$(1)/layout/flow/reports/asap7/$(1)/base

.PHONY: pnr

pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do $(MAKE) pnr-$$unit || status=1; done; \
	echo; \
	for unit in $(PNR_UNITS); do \
	  printf '%-16s %s\n' $$unit "$$(cat $(PNR_DIR)/$$unit/result 2> /dev/null || echo 'FAIL no verdict written')"; \
	done; \
	exit $$status

pnr-%: $(SYN_FILES) $(SYN_SDC) $(PNR_CONFIG) $(PNR_CHECK)
	@[[ -n "$(FLOW_HOME)" ]] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(PNR_DIR)/$*
	@echo "FAIL synthesis or layout did not finish" > $(PNR_DIR)/$*/result
	@SYN_KEEP='$(SYN_KEEP)' \
	  $(call syn_run,$*,$(TOP),$(SYN_FILES),$(SYN_SEARCH),$(SYN_SDC),$(SYN_RESET),$(PNR_DIR)/$*/synth,$(SYN_TIMEOUT),$(PNR_CORES),$(SYN_MEMORY_MAX_BITS),$(SYN_DONT_USE),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS))
	@bash tools/pnr.sh $* $(PNR_DIR)/$*/synth/$*.v $(PNR_CONFIG) $(PNR_DIR)/$*/layout $(PNR_CORES) $(PNR_TIMEOUT)
	@failed=""; \
	python3 $(PNR_CHECK) $(call PNR_FLOW_REPORTS,$*) $(call PNR_FLOW_RESULTS,$*) $(PNR_PERIOD) \
	  2>&1 | tee $(PNR_DIR)/$*/check.txt || failed="$$failed layout-check"; \
	bash tools/eqcheck.sh $* $(PNR_DIR)/$*/synth/sources.txt $(SYN_SEARCH) $(call PNR_FLOW_RESULTS,$*)/6_final.v \
	  $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eqcheck $(PNR_EQ_BUDGET) $(PNR_EQ_THREADS) $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
	  || failed="$$failed equivalence"; \
	if [[ -n $$failed ]]; then echo "FAIL$$failed" > $(PNR_DIR)/$*/result; exit 1; fi; \
	echo "PASS$$(sed -n 's/^PASS//p' $(PNR_DIR)/$*/eqcheck/result)" > $(PNR_DIR)/$*/result
