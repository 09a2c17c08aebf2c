SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD ?= build

# design
TOP ?= lrp_top
SYN_FILES ?= rtl/lrp.f
SIM_FILES ?= rtl/lrp_sim.f
MACROS ?= fakeram7_2048x39 fakeram7_256x32
MACRO_MODELS ?= $(MACROS:%=rtl/model/%.sv)

# lint
LINT_WAIVERS ?= rtl/lint.vlt
TB_TOP ?= tb_top
TB_FILES ?= dv/tb/tb.f
TB_LINT_WAIVERS ?= dv/tb/lint.vlt
TB_TIMESCALE ?= 1ns/1ps
VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_FLAGS ?= --lint-only -Wall --quiet
# unused signals and parameters are left to verilator, whose waivers are in LINT_WAIVERS
SLANG_FLAGS ?= -q -Wextra -Werror --error-limit 0

# tests
TEST_LIST ?= dv/tests.txt
TEST ?=
SEED ?= 1
TEST_TIMEOUT ?= 1200
JOBS ?= $(shell nproc)

# a test is chosen on the command line, never by a stray variable of the environment
ifeq ($(origin TEST),environment)
TEST :=
endif
ifeq ($(origin SEED),environment)
SEED := 1
endif

TOOLS := $(VERILATOR) $(SLANG) bash awk grep xargs timeout nproc tee wc
include tools/tools.mk

.PHONY: help lint lint-syn lint-sim lint-tb lint-gen test elab check-tools clean

help:
	@echo "targets:"
	@echo "  lint         verilator -Wall and slang on $(SYN_FILES), $(SIM_FILES) and the testbench $(TB_FILES), and the generated tables"
	@echo "  test         every test of $(TEST_LIST) at SEED, or TEST=name alone"
	@echo "  elab         synthesis reads $(SYN_FILES): no latch, loop, undriven or multiply driven net"
	@echo "  check-tools  every tool the targets call is on PATH"
	@echo "  clean        remove $(BUILD)/"
	@echo "  synth        synthesis of SYN_TOP=$(SYN_TOP) at the slow corner, reports in $(BUILD)/synth/"
	@echo "  pnr          layout of each unit of PNR_UNITS to GDS, its checks and equivalence, in $(PNR_DIR)/"
	@echo "  mutants      each fault of $(MUTANT_TABLE) on a copy of rtl/ against its test, or MUTANTS=\"ids\""
	@echo "  coverage     line and branch coverage of rtl/ and the cover points, top-level tests at SEED"
	@echo "  formal       every task of the proofs $(FORMAL_SBY) with sby, in $(FORMAL_DIR)/"
	@echo "  ci           lint, test, elab, coverage, formal and mutants, with formal beside the others"
	@echo "  gls          GLS_TEST=$(GLS_TEST) of tb_top on the netlist of make synth, from x"
	@echo "  gls-reset    control outputs known after reset, on the netlist of make synth"
	@echo "  equiv-synth  netlist of make synth proved equal to $(SYN_FILES)"
	@echo "variables:"
	@echo "  TEST=$(TEST) SEED=$(SEED) TEST_TIMEOUT=$(TEST_TIMEOUT) s JOBS=$(JOBS)"
	@echo "example: make test TEST=bank_storm SEED=3"

check-tools:
	@missing=""; \
	for tool in $(TOOLS); do \
	  command -v $$tool > /dev/null 2>&1 || missing="$$missing $$tool"; \
	done; \
	if [[ -n $$missing ]]; then echo "not on PATH:$$missing" >&2; exit 1; fi; \
	echo "tools found: $(TOOLS)"

# lint
# The synthesis build leaves the macros undefined. The models resolve them as
# library files, so a module missing from the build is still reported.
lint: lint-syn lint-sim lint-tb lint-gen

lint-syn: $(SYN_FILES) $(MACRO_MODELS) $(LINT_WAIVERS)
	@echo "lint $(SYN_FILES) (top $(TOP), macros from $(MACRO_MODELS))"
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module $(TOP) $(LINT_WAIVERS) -f $(SYN_FILES) $(MACRO_MODELS:%=-v %)
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) -f $(SYN_FILES) $(MACRO_MODELS:%=-v %)

lint-sim: $(SIM_FILES) $(LINT_WAIVERS)
	@echo "lint $(SIM_FILES) (top $(TOP))"
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module $(TOP) $(LINT_WAIVERS) -f $(SIM_FILES)
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) -f $(SIM_FILES)

# The constant tables of rtl/ must be those their generators write.
GEN_TABLES ?= rtl/gen/lrp_log_table.py rtl/gen/lrp_code_table.py

lint-gen: $(GEN_TABLES)
	@for generator in $(GEN_TABLES); do \
	  echo "check of the table of $$generator"; \
	  python3 $$generator --check || exit 1; \
	done

# The testbench is linted with its own waivers, and with the default warnings
# of slang, whose extra width warnings would flag the model's int arithmetic.
lint-tb: $(TB_FILES) $(LINT_WAIVERS) $(TB_LINT_WAIVERS)
	@echo "lint $(TB_FILES) (top $(TB_TOP))"
	$(VERILATOR) $(VERILATOR_FLAGS) --timing --timescale $(TB_TIMESCALE) --top-module $(TB_TOP) \
	  $(LINT_WAIVERS) $(TB_LINT_WAIVERS) -f $(TB_FILES)
	$(SLANG) -q -Werror --error-limit 0 --timescale $(TB_TIMESCALE) --top $(TB_TOP) -f $(TB_FILES)

# elaboration check
elab: $(SYN_FILES) $(MACRO_MODELS)
	@mkdir -p $(BUILD)/elab
	@echo "synthesis check of $(SYN_FILES) (top $(TOP), black boxes $(MACROS))"
	$(call syn_check,$(TOP),$(SYN_FILES),$(MACRO_MODELS),$(MACROS),$(BUILD)/elab/$(TOP).log)

# tests
# Lines of TEST_LIST are checked first, and a malformed one stops the run. Each
# test writes its verdict to BUILD/test/NAME.SEED.result, and a missing verdict
# counts as a failure.
define select_tests
awk -v want='$(TEST)' ' \
  /^[[:space:]]*(#|$$)/ { next } \
  NF != 4 || $$1 !~ /^[A-Za-z0-9_]+$$/ || ($$4 != "pass" && $$4 != "known") { \
    printf "%s:%d: expected name, top, file list, pass or known\n", FILENAME, FNR > "/dev/stderr"; bad = 1; next } \
  seen[$$1]++ { printf "%s:%d: %s is listed twice\n", FILENAME, FNR, $$1 > "/dev/stderr"; bad = 1; next } \
  want == "" || $$1 == want { print $$1, $$2, $$3, $$4; count++ } \
  END { \
    if (bad) exit 1; \
    if (count == 0 && want != "") { print "no test " want " in " FILENAME > "/dev/stderr"; exit 1 } \
    if (count == 0) { print "no tests in " FILENAME > "/dev/stderr"; exit 1 } }' $(TEST_LIST)
endef

define summarize_tests
awk -v dir=$(BUILD)/test -v seed=$(SEED) ' \
  { file = dir "/" $$1 "." seed ".result"; verdict = ""; \
    if ((getline verdict < file) <= 0) verdict = "FAIL no verdict written"; close(file); \
    reason = verdict; sub(/^FAIL /, "", reason); \
    if (verdict == "PASS") { passed++; result = ($$4 == "known") ? "pass (known test now passes)" : "pass" } \
    else if ($$4 == "known") { failed++; known++; result = "known failure: " reason } \
    else { failed++; unexpected++; result = "FAIL: " reason } \
    rows[NR] = sprintf("%-32s %s", $$1, result) } \
  END { \
    printf "\n%-32s %s\n", "test (seed " seed ")", "result"; \
    for (i = 1; i <= NR; i++) print rows[i]; \
    printf "\ntests: %d passed, %d failed\n", passed, failed; \
    if (known) printf "known issues among the failures: %d\n", known; \
    exit (unexpected > 0) }' $(BUILD)/test/selected.$(SEED).txt
endef

# The tests of LONG_TESTS start first, in that order, so that no long test is
# left to run alone at the end. The summary keeps the order of TEST_LIST.
LONG_TESTS ?= code_interferer_coded_dark_256 code_interferer_coded_sun_256 code_interferer_dark_256 code_interferer_sun_256 code_interferer_coded_dark_32 code_interferer_coded_sun_32 code_interferer_dark_32 code_interferer_sun_32 \
  zoom_cal code_cal accuracy code_accuracy zoom_first_photon win_store_stress cal_temp_sweep accuracy_multi \
  zoom_long_range cal_accuracy coates_bins stuck_all_channels factory_withdraw zoom_range_ends zoom_latency \
  flush_after_halt factory cal_err_start

define order_tests
awk -v first='$(LONG_TESTS)' ' \
  { line[NR] = $$0; name[NR] = $$1; at[$$1] = NR } \
  END { \
    n = split(first, names, " "); \
    for (i = 1; i <= n; i++) if (names[i] in at && !(names[i] in done)) { print line[at[names[i]]]; done[names[i]] = 1 } \
    for (i = 1; i <= NR; i++) if (!(name[i] in done)) print line[i] }'
endef

test: $(TEST_LIST)
	@[[ "$(SEED)" =~ ^[0-9]+$$ ]] || { echo "SEED must be a number, not '$(SEED)'" >& 2; exit 1; }
	@mkdir -p $(BUILD)/test
	@$(select_tests) > $(BUILD)/test/selected.$(SEED).txt
	@while read -r name rest; do rm -f $(BUILD)/test/$$name.$(SEED).result; done < $(BUILD)/test/selected.$(SEED).txt
	@$(order_tests) < $(BUILD)/test/selected.$(SEED).txt > $(BUILD)/test/order.$(SEED).txt
	@count=$$(wc -l < $(BUILD)/test/selected.$(SEED).txt); \
	parallel=$$(( count < $(JOBS) ? count : $(JOBS) )); \
	threads=$$(( $(JOBS) / parallel )); \
	echo "running $$count test(s) at seed $(SEED), $$parallel at a time"; \
	xargs -P $$parallel -L 1 $(SIM_TEST) $(SEED) $(BUILD)/test $(TEST_TIMEOUT) $$threads \
	  < $(BUILD)/test/order.$(SEED).txt || true
	@$(summarize_tests)

clean:
	rm -rf $(BUILD)

# inputs that must already exist
$(sort $(SYN_FILES) $(SIM_FILES) $(MACRO_MODELS) $(LINT_WAIVERS) $(TB_FILES) $(TB_LINT_WAIVERS) $(TEST_LIST)):
	@echo "missing input: $@" >&2
	@exit 1

# synthesis
# The slow corner of the ASAP7 platform, regular threshold cells, with the
# SRAM macros last so that the cell libraries set the units.
SYN_TOP ?= $(TOP)
SYN_SDC ?= syn/lrp.sdc
SYN_SEARCH ?= rtl
SYN_RESET ?= i_rst_n
SYN_TIMEOUT ?= 1200
SYN_THREADS ?= $(shell nproc)
# arrays above this size must be macros, as in the layout flow
SYN_MEMORY_MAX_BITS ?= 4096
SYN_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR ?= $(SYN_PLATFORM)/lib/NLDM
SYN_CELL_LIBS ?= $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS ?= $(MACROS:%=$(SYN_LIB_DIR)/%.lib)
SYN_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# units built in place in a run of the whole design
SYN_KEEP ?= lrp_pileup lrp_bg lrp_peak lrp_merge lrp_interp lrp_cal lrp_hist_bank

.PHONY: synth

synth: $(SYN_FILES) $(SYN_SDC)
	@[[ -n "$(FLOW_HOME)" || "$(origin SYN_PLATFORM)" != file ]] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@SYN_KEEP='$(SYN_KEEP)' $(call syn_run,$(SYN_TOP),$(TOP),$(SYN_FILES),$(SYN_SEARCH),$(SYN_SDC),$(SYN_RESET),$(BUILD)/synth/$(SYN_TOP),$(SYN_TIMEOUT),$(SYN_THREADS),$(SYN_MEMORY_MAX_BITS),$(SYN_DONT_USE),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS))

# layout
# Synthesis, place and route under OpenROAD-flow-scripts with pnr/config.mk and
# pnr/lrp.sdc, the layout check of pnr/check_layout.py and the equivalence of
# each routed netlist with its RTL. Not part of CI.
# The whole design (PNR_UNITS=lrp_top) did not finish on a shared machine, so
# the default runs it unit by unit: the three modules of a processing lane, a
# receive bank with its macros, calibration, DMA, ingress and registers, the
# coincidence filter, the shot code unit, and the smaller units between them.
PNR_UNITS ?= lrp_pileup lrp_bg lrp_peak lrp_hist_bank lrp_cal lrp_dma lrp_ingress lrp_regs \
  lrp_merge lrp_interp lrp_ref lrp_health lrp_reset lrp_zoom lrp_coinc lrp_code
include tools/pnr.mk

# mutation run
# Every row of MUTANT_TABLE is a deliberate fault, applied only to a copy of
# rtl/ under BUILD/mutants and run against the row's unit test.
# A surviving row passes only when it is waived or its equivalence proof
# (dv/mutants/prove.sh) holds, and the run repeats that proof.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_TIMEOUT ?= 600
MUTANTS ?=

.PHONY: mutants

mutants: $(MUTANT_TABLE) $(TEST_LIST)
	@[[ "$(SEED)" =~ ^[0-9]+$$ ]] || { echo "SEED must be a number, not '$(SEED)'" >& 2; exit 1; }
	@SIM_TEST='$(SIM_TEST)' bash dv/mutants/run.sh $(MUTANT_TABLE) $(TEST_LIST) $(BUILD)/mutants \
	  $(SEED) $(MUTANT_TIMEOUT) $(JOBS) $(MUTANTS)

# coverage
# The top-level testbench is built once with line, branch and user coverage and
# the cover points of COV_BIND bound in. Every top-level test expected to pass
# runs at SEED, and the merged result must reach COV_MIN percent of the lines and
# branches of rtl/ and hit every cover point, except shortfalls listed in COV_KNOWN.
COV_DIR ?= $(BUILD)/cov
COV_TOP ?= tb_top
COV_FILES ?= dv/tb/tb.f
COV_BIND ?= dv/coverage/lrp_cover.sv
COV_EXCLUDE ?= dv/coverage/exclusions.txt
COV_KNOWN ?= dv/coverage/known.txt
COV_MIN ?= 90
# cal_accuracy, cal_temp_sweep and code_cal are left out. They run 306 and 406
# points of 256 shots, and 16 factory runs with 50 such points, which take long
# under coverage. factory, temp_corners and track_drift reach the same
# calibration logic, and code_accuracy, code_zoom and code_local_mask the shot
# coding and the local threshold.
COV_SKIP ?= cal_accuracy cal_temp_sweep code_cal
# tests run up to several times slower under coverage than in the simulator
COV_TIMEOUT ?= 1800

.PHONY: coverage

coverage: $(TEST_LIST) $(COV_FILES) $(COV_BIND) $(COV_EXCLUDE) $(COV_KNOWN)
	@[[ "$(SEED)" =~ ^[0-9]+$$ ]] || { echo "SEED must be a number, not '$(SEED)'" >& 2; exit 1; }
	@command -v $(VERILATOR) > /dev/null && command -v verilator_coverage > /dev/null && command -v python3 > /dev/null \
	  || { echo "coverage needs $(VERILATOR), verilator_coverage and python3 on PATH" >&2; exit 1; }
	@mkdir -p $(COV_DIR)
	@$(select_tests) | awk '$$2 == "$(COV_TOP)" && $$3 == "$(COV_FILES)" && $$4 == "pass"' \
	  | awk -v skip='$(COV_SKIP)' 'BEGIN { n = split(skip, names, " "); for (i = 1; i <= n; i++) left[names[i]] = 1 } \
	    ($$1 in left) { print "coverage: " $$1 " left out (COV_SKIP)" > "/dev/stderr"; next } { print }' \
	  | $(order_tests) > $(COV_DIR)/selected.txt
	@status=0; \
	VERILATOR=$(VERILATOR) bash dv/coverage/run.sh $(COV_DIR)/selected.txt $(COV_DIR) $(SEED) $(COV_TIMEOUT) \
	  $(JOBS) $(COV_TOP) $(COV_FILES) $(COV_BIND) || status=$$?; \
	if [[ -s $(COV_DIR)/merged.dat ]]; then \
	  python3 dv/coverage/summary.py $(COV_DIR)/merged.dat $(COV_BIND) $(COV_EXCLUDE) $(COV_KNOWN) $(COV_MIN) \
	    | tee $(COV_DIR)/summary.txt || status=1; \
	fi; \
	exit $$status

# formal proof
# Every task of each proof of FORMAL_SBY runs in FORMAL_DIR, one proof after the
# other. The run passes only if sby exits with 0 for every proof and each task
# ends with its PASS line.
FORMAL_SBY ?= dv/formal/hist/hist.sby dv/formal/code/code.sby
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 3600

.PHONY: formal

formal: $(FORMAL_SBY)
	@command -v sby > /dev/null && command -v yosys > /dev/null || { echo "formal needs sby and yosys on PATH" >&2; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for sby_file in $(FORMAL_SBY); do \
	  name=$$(basename $$sby_file .sby); \
	  tasks=$$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF && $$1 !~ /^#/ { print $$1 }' $$sby_file); \
	  if [[ -z "$$tasks" ]]; then echo "no tasks in $$sby_file" >&2; status=1; continue; fi; \
	  proof=0; \
	  timeout $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_DIR)/$$name $$sby_file > $(FORMAL_DIR)/$$name.log 2>&1 || proof=$$?; \
	  for task in $$tasks; do \
	    if grep -q "\] DONE (PASS, rc=0)" $(FORMAL_DIR)/$${name}_$$task/logfile.txt 2> /dev/null; then \
	      echo "$$name $$task: PASS"; \
	    else \
	      echo "$$name $$task: FAIL, see $(FORMAL_DIR)/$${name}_$$task/logfile.txt"; proof=1; \
	    fi; \
	  done; \
	  if [[ $$proof -ne 0 ]]; then echo "formal proof $$name failed (sby log $(FORMAL_DIR)/$$name.log)" >&2; status=1; fi; \
	done; \
	exit $$status

# CI
# The test command of the README in one target. The proof keeps one or two
# cores busy for most of its run, so it runs beside the other targets, and a
# target that starts while it runs gets CI_FORMAL_JOBS fewer jobs. On a machine
# of no more than CI_FORMAL_JOBS cores it runs after them instead. Coverage, the
# largest target, runs last and so mostly after the proof has ended. lint and
# elab run side by side. Every target runs, and the run fails if any of them
# fails.
CI_FORMAL_JOBS ?= 2

.PHONY: ci

ci:
	@mkdir -p $(BUILD)
	@start=$$SECONDS; failed=""; formal_pid=""; \
	rm -f $(BUILD)/ci_formal.status; \
	if (( $(JOBS) > $(CI_FORMAL_JOBS) )); then \
	  ( begin=$$SECONDS; status=0; $(MAKE) formal > $(BUILD)/ci_formal.log 2>&1 || status=$$?; \
	    echo "$$status $$((SECONDS - begin))" > $(BUILD)/ci_formal.status ) & \
	  formal_pid=$$!; \
	  echo "ci: formal started beside the other targets"; \
	fi; \
	share() { \
	  if [[ -n $$formal_pid ]] && kill -0 $$formal_pid 2> /dev/null; then \
	    echo $$(( $(JOBS) - $(CI_FORMAL_JOBS) )); else echo $(JOBS); fi; }; \
	stage() { \
	  local name=$$1 jobs begin=$$SECONDS; shift; jobs=$$(share); \
	  echo "ci: $$name with $$jobs jobs, load average $$(cut -d ' ' -f 1-3 /proc/loadavg)"; \
	  if $(MAKE) JOBS=$$jobs "$$@"; then echo "ci: $$name passed in $$((SECONDS - begin)) s"; \
	  else echo "ci: $$name FAILED after $$((SECONDS - begin)) s"; failed+=" $$name"; fi; }; \
	stage "lint and elab" -j$$(share) --output-sync=target lint elab; \
	stage test test; \
	stage mutants mutants; \
	stage coverage coverage; \
	if [[ -n $$formal_pid ]]; then \
	  wait $$formal_pid || true; \
	  cat $(BUILD)/ci_formal.log; \
	  status=1; seconds=0; \
	  if [[ -s $(BUILD)/ci_formal.status ]]; then read -r status seconds < $(BUILD)/ci_formal.status; fi; \
	  if (( status == 0 )); then echo "ci: formal passed in $$seconds s"; \
	  else echo "ci: formal FAILED after $$seconds s"; failed+=" formal"; fi; \
	else \
	  stage formal formal; \
	fi; \
	echo "ci: $$((SECONDS - start)) s in all, load average $$(cut -d ' ' -f 1-3 /proc/loadavg)"; \
	if [[ -n $$failed ]]; then echo "ci: failed:$$failed" >&2; exit 1; fi

# gate-level checks
# These read the netlist and stages of make synth for the whole design, so it
# runs first. They are not part of CI.
include tools/gls.mk
