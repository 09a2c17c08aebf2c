SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD ?= build

# design
TOP ?= lrp_top
SYN_FILES ?= rtl/lrp.f
SIM_FILES ?= rtl/lrp_sim.f
MACROS ?= fakeram7_2048x39 fakeram7_256x32 fakeregfile_64x64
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
	@echo "  synth        synthesis of SYN_TOP=$(SYN_TOP) at the slow corner, reports in $(BUILD)/synth/;"
	@echo "               fails on negative slack or a layout estimate that misses the clock"
	@echo "  pnr          layout of each unit of PNR_UNITS to GDS, its checks and equivalence, in $(PNR_DIR)/"
	@echo "  mutants      each fault of $(MUTANT_TABLE) on a copy of rtl/ against its test, or MUTANTS=\"ids\""
	@echo "  coverage     line and branch coverage of rtl/ and the cover points, top-level tests at SEED"
	@echo "  formal       every task of the proofs $(FORMAL_SBY) with sby, in $(FORMAL_DIR)/"
	@echo "  ci           lint, elab, then test, mutants, coverage and formal in one pool of JOBS jobs,"
	@echo "               the top-level tests of coverage run once, under coverage, and the CPU time it used"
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
GEN_TABLES ?= rtl/gen/lrp_log_table.py rtl/gen/lrp_code_table.py rtl/gen/lrp_ecc_gen.py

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
# test writes its verdict to a result file, and a missing verdict counts as a
# failure. An expectation of known:SEEDS marks a failure at those seeds only, and
# the test must pass at every other seed.
define select_tests
awk -v want='$(TEST)' ' \
  /^[[:space:]]*(#|$$)/ { next } \
  NF != 4 || $$1 !~ /^[A-Za-z0-9_]+$$/ || $$4 !~ /^(pass|known|known:[0-9]+(,[0-9]+)*)$$/ { \
    printf "%s:%d: expected name, top, file list, and pass, known or known:SEEDS\n", FILENAME, FNR > "/dev/stderr"; \
    bad = 1; next } \
  seen[$$1]++ { printf "%s:%d: %s is listed twice\n", FILENAME, FNR, $$1 > "/dev/stderr"; bad = 1; next } \
  want == "" || $$1 == want { print $$1, $$2, $$3, $$4; count++ } \
  END { \
    if (bad) exit 1; \
    if (count == 0 && want != "") { print "no test " want " in " FILENAME > "/dev/stderr"; exit 1 } \
    if (count == 0) { print "no tests in " FILENAME > "/dev/stderr"; exit 1 } }' $(TEST_LIST)
endef

# awk function: whether an expectation marks a failure at a seed
KNOWN_AT := function known_at(expect, seed, count, seeds, i) { \
  if (expect == "known") return 1; \
  if (expect !~ /^known:/) return 0; \
  count = split(substr(expect, 7), seeds, ","); \
  for (i = 1; i <= count; i++) if (seeds[i] == seed) return 1; \
  return 0 }

# Each line of the selection holds a test's four columns and the file its
# verdict is read from, which for a test run by the coverage build is that run's.
define summarize_tests
awk -v dir=$(BUILD)/test -v seed=$(SEED) '$(KNOWN_AT) \
  { file = $$5; verdict = ""; \
    if ((getline verdict < file) <= 0) verdict = "FAIL no verdict written"; close(file); \
    reason = verdict; sub(/^FAIL /, "", reason); \
    known = known_at($$4, seed); \
    where = (index(file, dir "/") == 1) ? "" : " (coverage build)"; \
    if (where != "") from_coverage++; \
    if (verdict == "PASS") { passed++; result = "pass" where (known ? ", a known failure at this seed now passes" : "") } \
    else if (known) { failed++; known_count++; result = "known failure" where ": " reason } \
    else { failed++; unexpected++; \
      result = "FAIL" where ": " reason ($$4 ~ /^known:/ ? " (known only at seeds " substr($$4, 7) ")" : "") } \
    rows[NR] = sprintf("%-32s %s", $$1, result) } \
  END { \
    printf "\n%-32s %s\n", "test (seed " seed ")", "result"; \
    for (i = 1; i <= NR; i++) print rows[i]; \
    printf "\ntests: %d passed, %d failed\n", passed, failed; \
    if (from_coverage) printf "verdicts of %d tests are those of their runs in the coverage build\n", from_coverage; \
    if (known_count) printf "known issues among the failures: %d\n", known_count; \
    exit (unexpected > 0) }' $(BUILD)/test/selected.$(SEED).txt
endef

# job pool
# Each stage lists its jobs, a line each: the test that orders the job, or - for
# a proof task and a mutant row with a proof to repeat, and the verdict file that
# make builds. One make runs the lists JOBS at a time, so no stage waits for the
# tail of another. Jobs under - start first, then those of LONG_TESTS in its
# order (coverage run, simulation, mutant rows), then the rest in list order.
# Every job writes a verdict and exits 0, and a missing verdict fails its report.
# LONG_TESTS holds the tests of 60 s or more in the simulator, longest first.
LONG_TESTS ?= cal_accuracy cal_temp_sweep code_accuracy code_cal accuracy_multi \
  code_interferer_coded_dark_256 code_interferer_coded_sun_256 code_interferer_dark_256 code_interferer_sun_256 \
  zoom_long_range win_store_stress accuracy xyz_accuracy \
  code_interferer_coded_dark_32 code_interferer_coded_sun_32 code_interferer_dark_32 code_interferer_sun_32 \
  zoom_first_photon zoom_close_surfaces zoom_cal ctx_pool_full health factory_ref_rows coinc_factory code_first_photon \
  zoom_enable_rule factory_ref_lost code_zoom track_drift latency xyz_factory_code xyz_latency zoom_short coinc_edges coates_bins axi_error bad_desc zoom_reset \
  coinc_latency axi_stall zoom_throughput coinc_backpressure reset_midtraffic coinc_accuracy table_snapshot_race \
  empty_ring coinc_burst coinc_cfg_change event_errors code_local_mask temp_corners

# $(call order_jobs,LISTS)
define order_jobs
awk -v first='$(LONG_TESTS)' ' \
  BEGIN { count = split(first, names, " "); for (i = count; i >= 1; i--) rank[names[i]] = i } \
  { print ($$1 == "-" ? 0 : ($$1 in rank) ? rank[$$1] : count + 1), NR, $$2 }' $(1) \
  | sort -n -k 1,1 -k 2,2 | cut -d ' ' -f 3
endef

# $(call run_pool,LISTS,MAKE_ARGUMENTS)
define run_pool
jobs=$$($(call order_jobs,$(1))) || true; \
if [[ -z $$jobs ]]; then echo "pool: no jobs in $(1)" >&2; \
else $(MAKE) -k $(2) $$jobs || echo "pool: make stopped with status $$?, so some verdicts may be missing" >&2; fi
endef

# $(call add_cpu,STAGE) ends a job's recipe: the user and system seconds of the
# recipe's finished children, and the job, as a line of BUILD/cpu/STAGE.txt
CPU_DIR ?= $(BUILD)/cpu
add_cpu = mkdir -p $(CPU_DIR); \
  awk -v tick=$$(getconf CLK_TCK) -v job=$@ '{ printf "%.2f %s\n", ($$16 + $$17) / tick, job }' /proc/$$$$/stat \
  >> $(CPU_DIR)/$(1).txt

FORCE:

.PHONY: FORCE test-jobs test-report

# With TEST_FROM_COVERAGE set, as in make ci, a test that the coverage build
# runs at SEED is not run again in the simulator, and its verdict is that of the
# coverage run. The *_rinit variants still run in the simulator, whose random
# start of lrp_top the coverage build does not have.
TEST_FROM_COVERAGE ?=

test-jobs: $(TEST_LIST)
	@[[ "$(SEED)" =~ ^[0-9]+$$ ]] || { echo "SEED must be a number, not '$(SEED)'" >& 2; exit 1; }
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/selected.$(SEED).txt $(BUILD)/test/jobs.$(SEED).txt $(BUILD)/test/covered.$(SEED).txt
	@$(select_tests) > $(BUILD)/test/selected.$(SEED).txt.tmp
	@if [[ -n "$(TEST_FROM_COVERAGE)" ]]; then \
	  $(call cov_select,quiet) | awk '$$1 !~ /_rinit$$/ { print $$1 }' > $(BUILD)/test/covered.$(SEED).txt; \
	else \
	  : > $(BUILD)/test/covered.$(SEED).txt; \
	fi
	@awk -v dir=$(BUILD)/test -v cov=$(COV_DIR)/run -v seed=$(SEED) ' \
	  FILENAME == ARGV[1] { covered[$$1] = 1; next } \
	  { print $$1, $$2, $$3, $$4, ($$1 in covered) ? cov "/" $$1 ".result" : dir "/" $$1 "." seed ".result" }' \
	  $(BUILD)/test/covered.$(SEED).txt $(BUILD)/test/selected.$(SEED).txt.tmp > $(BUILD)/test/selected.$(SEED).txt
	@rm -f $(BUILD)/test/selected.$(SEED).txt.tmp
	@while read -r name top files expect verdict; do \
	  if [[ $$verdict == $(BUILD)/test/* ]]; then \
	    rm -f $$verdict; \
	    echo "$$name $$verdict"; \
	  fi; \
	done < $(BUILD)/test/selected.$(SEED).txt > $(BUILD)/test/jobs.$(SEED).txt

# one test, with SIM_THREADS threads
SIM_THREADS ?= 1

$(BUILD)/test/%.$(SEED).result: FORCE
	@$(SIM_TEST) $(SEED) $(BUILD)/test $(TEST_TIMEOUT) $(SIM_THREADS) \
	  $$(awk -v name='$*' '$$1 == name { print $$1, $$2, $$3, $$4 }' $(BUILD)/test/selected.$(SEED).txt); \
	  $(call add_cpu,test)

test-report:
	@$(summarize_tests)

# a test run alone gets every thread
test: test-jobs
	@[[ -z "$(TEST_FROM_COVERAGE)" ]] || { echo "TEST_FROM_COVERAGE is set by make ci only" >&2; exit 1; }
	@count=$$(wc -l < $(BUILD)/test/jobs.$(SEED).txt); \
	parallel=$$(( count < $(JOBS) ? count : $(JOBS) )); \
	echo "running $$count test(s) at seed $(SEED), $$parallel at a time"; \
	$(call run_pool,$(BUILD)/test/jobs.$(SEED).txt,-j$$parallel SIM_THREADS=$$(( $(JOBS) / parallel )))
	@$(MAKE) test-report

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
	@SYN_KEEP='$(SYN_KEEP)' SYN_REQUIRE_MET=1 $(call syn_run,$(SYN_TOP),$(TOP),$(SYN_FILES),$(SYN_SEARCH),$(SYN_SDC),$(SYN_RESET),$(BUILD)/synth/$(SYN_TOP),$(SYN_TIMEOUT),$(SYN_THREADS),$(SYN_MEMORY_MAX_BITS),$(SYN_DONT_USE),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS))

# layout
# Synthesis, place and route under OpenROAD-flow-scripts with pnr/config.mk and
# pnr/lrp.sdc, the layout check of pnr/check_layout.py and the equivalence of
# each routed netlist with its RTL. Not part of CI.
# The whole design (PNR_UNITS=lrp_top) did not finish on a shared machine, so
# the default runs it unit by unit: the three modules of a processing lane, a
# receive bank with its macros, calibration, DMA, ingress and registers, the
# coincidence filter, the shot code unit, the transform, and the smaller units
# between them.
PNR_UNITS ?= lrp_pileup lrp_bg lrp_peak lrp_hist_bank lrp_cal lrp_dma lrp_ingress lrp_regs \
  lrp_merge lrp_interp lrp_ref lrp_health lrp_reset lrp_zoom lrp_coinc lrp_code lrp_xyz
include tools/pnr.mk

# mutation run
# Every row of MUTANT_TABLE is a deliberate fault, applied only to a copy of
# rtl/ under BUILD/mutants and run against the row's unit test.
# A surviving row passes only when it is waived or its equivalence proof
# (dv/mutants/prove.sh) holds, and the run repeats that proof.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_DIR ?= $(BUILD)/mutants
MUTANT_TIMEOUT ?= 2400
MUTANTS ?=

.PHONY: mutants mutants-jobs mutants-report

mutants-jobs: $(MUTANT_TABLE) $(TEST_LIST)
	@[[ "$(SEED)" =~ ^[0-9]+$$ ]] || { echo "SEED must be a number, not '$(SEED)'" >& 2; exit 1; }
	@bash dv/mutants/run.sh prepare $(MUTANT_TABLE) $(TEST_LIST) $(MUTANT_DIR) $(SEED) $(MUTANT_TIMEOUT) $(MUTANTS)

# one copy, and the proof of its row where the row claims equivalence and survives
$(MUTANT_DIR)/%.$(SEED).result: FORCE
	@SIM_TEST='$(SIM_TEST)' bash dv/mutants/run.sh job $(MUTANT_TABLE) $(TEST_LIST) $(@D); \
	  $(call add_cpu,mutants)

mutants-report:
	@bash dv/mutants/run.sh report $(MUTANT_TABLE) $(MUTANT_DIR) $(SEED)

mutants: mutants-jobs
	@$(call run_pool,$(MUTANT_DIR)/jobs.txt,-j$(JOBS))
	@$(MAKE) mutants-report

# coverage
# The top-level testbench is built once with line, branch and user coverage and
# the cover points of COV_BIND bound in. Every top-level test expected to pass
# runs at SEED, and the merged result must reach COV_MIN percent of the lines and
# branches of rtl/ and hit every cover point, except shortfalls listed in COV_KNOWN.
COV_DIR ?= $(BUILD)/cov
COV_TOP ?= tb_top
COV_FILES ?= dv/tb/tb.f
COV_BIND ?= dv/coverage/lrp_cover.sv
# the testbench is built without coverage points, which only slowed the runs
COV_CONFIG ?= dv/coverage/coverage.vlt
COV_EXCLUDE ?= dv/coverage/exclusions.txt
COV_KNOWN ?= dv/coverage/known.txt
COV_MIN ?= 90
# cal_accuracy, cal_temp_sweep and code_cal are left out. They run 306 and 406
# points of 256 shots, and 16 factory runs with 50 such points, which take long
# under coverage. factory and temp_corners reach the same calibration logic, and
# code_accuracy, code_first_photon and code_local_mask the shot coding and the
# local threshold. code_interferer_dark_256, _sun_256, _coded_dark_32 and
# _coded_dark_256 are left out as in release 1.4, whose coverage figures were
# reached without them; the four parts that run under coverage take each
# setting of the interferer's coding, the light and the shot count, and
# code_interferer_coded_sun_256 alone took 1,439 s under coverage.
# The tests of COV_RANKED_OUT add no line, branch or cover point at seed 1:
# make coverage-rank on the coverage files of a whole make ci put 26 other tests
# first, and the merge of those 26 alone gave the same figures as all 98 (6,626
# of 6,667 lines, 2,549 of 2,589 branches, 108 of 108 cover points). Each took
# 60 CPU s or more under coverage, several times its time in the simulator.
# Tests left out still run in the simulator.
COV_RANKED_OUT ?= zoom_cal code_interferer_coded_sun_256 code_accuracy accuracy accuracy_multi \
  zoom_first_photon code_first_photon coates_bins code_local_mask code_interferer_coded_sun_32 \
  code_interferer_dark_32 xyz_accuracy xyz_latency zoom_range_ends coinc_latency zoom_latency xyz_reset \
  zoom_close_surfaces coinc_zoom factory cal_err_start factory_ref_lost coinc_factory coinc_accuracy \
  coinc_burst factory_ref_rows xyz_zoom code_latency
COV_SKIP ?= cal_accuracy cal_temp_sweep code_cal \
  code_interferer_dark_256 code_interferer_sun_256 code_interferer_coded_dark_32 code_interferer_coded_dark_256 \
  $(COV_RANKED_OUT)
# tests run up to several times slower under coverage than in the simulator, and
# slower again while the pool of make ci keeps every core busy
COV_TIMEOUT ?= 3600

.PHONY: coverage coverage-jobs coverage-build coverage-report

# $(call cov_select,quiet or empty): the top-level tests expected to pass at SEED
define cov_select
$(select_tests) | awk -v seed=$(SEED) -v skip='$(COV_SKIP)' -v quiet='$(1)' '$(KNOWN_AT) \
  BEGIN { count = split(skip, names, " "); for (i = 1; i <= count; i++) left[names[i]] = 1 } \
  $$2 != "$(COV_TOP)" || $$3 != "$(COV_FILES)" || known_at($$4, seed) { next } \
  ($$1 in left) { if (quiet == "") print "coverage: " $$1 " left out (COV_SKIP)" > "/dev/stderr"; next } \
  { print }'
endef

coverage-jobs: $(TEST_LIST)
	@[[ "$(SEED)" =~ ^[0-9]+$$ ]] || { echo "SEED must be a number, not '$(SEED)'" >& 2; exit 1; }
	@mkdir -p $(COV_DIR)/run
	@rm -f $(COV_DIR)/selected.txt $(COV_DIR)/jobs.txt $(COV_DIR)/run/*.result $(COV_DIR)/run/*.dat
	@$(call cov_select,) > $(COV_DIR)/selected.txt.tmp
	@mv $(COV_DIR)/selected.txt.tmp $(COV_DIR)/selected.txt
	@awk '{ print $$1, "$(COV_DIR)/run/" $$1 ".result" }' $(COV_DIR)/selected.txt > $(COV_DIR)/jobs.txt

coverage-build: $(COV_FILES) $(COV_CONFIG) $(COV_BIND)
	@command -v $(VERILATOR) > /dev/null && command -v verilator_coverage > /dev/null && command -v python3 > /dev/null \
	  || { echo "coverage needs $(VERILATOR), verilator_coverage and python3 on PATH" >&2; exit 1; }
	@VERILATOR=$(VERILATOR) bash dv/coverage/run.sh build $(COV_DIR) $(JOBS) $(COV_TOP) $(COV_FILES) $(COV_CONFIG) $(COV_BIND)

$(COV_DIR)/run/%.result: FORCE
	@bash dv/coverage/run.sh test $(COV_DIR) $* $(SEED) $(COV_TIMEOUT) $(COV_TOP); \
	  $(call add_cpu,coverage)

coverage-report: $(COV_EXCLUDE) $(COV_KNOWN)
	@status=0; \
	bash dv/coverage/run.sh merge $(COV_DIR) || status=$$?; \
	if [[ -s $(COV_DIR)/merged.dat ]]; then \
	  python3 dv/coverage/summary.py $(COV_DIR)/merged.dat $(COV_BIND) $(COV_EXCLUDE) $(COV_KNOWN) $(COV_MIN) \
	    | tee $(COV_DIR)/summary.txt || status=1; \
	fi; \
	exit $$status

coverage: coverage-jobs coverage-build
	@$(call run_pool,$(COV_DIR)/jobs.txt,-j$(JOBS))
	@$(MAKE) coverage-report

# The coverage files of a run, ranked by the points each adds to those ranked
# before it, with the CPU seconds of each run where make ci measured them. A test
# that adds no point reaches nothing the others do not, at this seed, and may
# join COV_SKIP with that reason, to run in the simulator instead.
.PHONY: coverage-rank

coverage-rank:
	@files=$$(ls $(COV_DIR)/run/*.dat 2> /dev/null) || { echo "no coverage files in $(COV_DIR)/run" >&2; exit 1; }; \
	verilator_coverage --rank $$files > $(COV_DIR)/rank.txt; \
	awk ' \
	  FILENAME != ARGV[ARGC - 1] { name = $$2; sub(/.*\//, "", name); sub(/\.result$$/, "", name); cpu[name] = $$1; next } \
	  /\.dat"$$/ { name = $$4; gsub(/"/, "", name); sub(/.*\//, "", name); sub(/\.dat$$/, "", name); \
	    sub(/,$$/, "", $$1); sub(/,$$/, "", $$3); \
	    printf "%-32s %10s %10s %10s\n", name, $$1, $$3, (name in cpu) ? sprintf("%.0f", cpu[name]) : "-"; \
	    if ($$3 == 0) { idle++; idle_cpu += cpu[name] } } \
	  END { printf "tests adding no point: %d, %.0f CPU s under coverage\n", idle, idle_cpu }' \
	  $$(ls $(CPU_DIR)/coverage.txt 2> /dev/null) $(COV_DIR)/rank.txt \
	  | { printf "%-32s %10s %10s %10s\n" test points added "CPU s"; cat; }

# formal proof
# Each task of each proof of FORMAL_SBY is one job, run by sby in FORMAL_DIR. A
# task passes only if sby exits with 0 and the task ends with its PASS line.
# Note that the prove task of hist races two solvers, so that job holds two cores.
# Each task gets its own work folder with -d, and so its own status database:
# with a common prefix the tasks of one proof shared one database, and a task
# that started while another wrote to it once ended in a crash after its proof.
FORMAL_SBY ?= dv/formal/hist/hist.sby dv/formal/code/code.sby dv/formal/table/table.sby
FORMAL_DIR ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 3600

.PHONY: formal formal-jobs formal-report

# tasks listed as NAME.TASK, NAME being the file name of the proof
formal-jobs: $(FORMAL_SBY)
	@command -v sby > /dev/null && command -v yosys > /dev/null || { echo "formal needs sby and yosys on PATH" >&2; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/jobs.txt $(FORMAL_DIR)/*.status
	@for sby_file in $(FORMAL_SBY); do \
	  name=$$(basename $$sby_file .sby); \
	  tasks=$$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF && $$1 !~ /^#/ { print $$1 }' $$sby_file); \
	  if [[ -z "$$tasks" ]]; then echo "no tasks in $$sby_file" >&2; exit 1; fi; \
	  for task in $$tasks; do echo "- $(FORMAL_DIR)/$$name.$$task.status"; done; \
	done > $(FORMAL_DIR)/jobs.txt.tmp
	@mv $(FORMAL_DIR)/jobs.txt.tmp $(FORMAL_DIR)/jobs.txt

$(FORMAL_DIR)/%.status: FORCE
	@name=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); status=0; begin=$$SECONDS; \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$${name}_$${task} $(filter %/$(basename $*).sby,$(FORMAL_SBY)) $$task \
	  > $(FORMAL_DIR)/$*.log 2>&1 || status=$$?; \
	echo $$status > $@; \
	$(call add_cpu,formal); \
	echo "formal: $$name $$task ended with status $$status in $$((SECONDS - begin)) s"

formal-report:
	@[[ -s $(FORMAL_DIR)/jobs.txt ]] || { echo "no proof tasks listed in $(FORMAL_DIR)/jobs.txt" >&2; exit 1; }
	@status=0; \
	while read -r test file; do \
	  task=$$(basename $$file .status); \
	  logfile=$(FORMAL_DIR)/$${task/./_}/logfile.txt; \
	  if [[ $$(cat $$file 2> /dev/null) == 0 ]] && grep -q "\] DONE (PASS, rc=0)" $$logfile 2> /dev/null; then \
	    echo "$${task/./ }: PASS"; \
	  else \
	    echo "$${task/./ }: FAIL, see $$logfile and $(FORMAL_DIR)/$$task.log"; status=1; \
	  fi; \
	done < $(FORMAL_DIR)/jobs.txt; \
	exit $$status

formal: formal-jobs
	@$(call run_pool,$(FORMAL_DIR)/jobs.txt,-j$(JOBS))
	@$(MAKE) formal-report

# CI
# The test command of the README in one target. Lint, elab, the coverage build
# and the job lists come first, side by side. One pool then runs the tests, the
# mutant rows, the coverage runs and the proof tasks, and the reports of the four
# stages follow. Every step runs, and the run fails if any of them fails. A
# top-level test that the coverage build runs is not run again in the
# simulator, and the test stage takes its verdict from that run
# (TEST_FROM_COVERAGE). Each stage also gives the time its last verdict was
# written, counted from the start of the pool, and the CPU seconds of its jobs.
# The CPU figures are the user and system time of finished child processes, as
# the kernel counts them for the shell of this recipe and of each job.
.PHONY: ci

ci:
	@mkdir -p $(BUILD)
	@rm -rf $(CPU_DIR)
	@start=$$SECONDS; failed=""; tick=$$(getconf CLK_TCK); \
	load() { echo "load average $$(cut -d ' ' -f 1-3 /proc/loadavg)"; }; \
	cpu() { awk -v tick=$$tick '{ printf "%.0f", ($$16 + $$17) / tick }' /proc/$$$$/stat; }; \
	step() { \
	  local name=$$1 begin=$$SECONDS cpu_begin; shift; \
	  cpu_begin=$$(cpu); \
	  echo "ci: $$name, $$(load)"; \
	  if "$$@"; then echo "ci: $$name passed in $$((SECONDS - begin)) s, $$(( $$(cpu) - cpu_begin )) CPU s"; \
	  else echo "ci: $$name FAILED after $$((SECONDS - begin)) s, $$(( $$(cpu) - cpu_begin )) CPU s"; failed+=" $$name"; fi; }; \
	ended() { \
	  local name=$$1 list=$$2 newest; shift 2; \
	  newest=$$({ cut -d ' ' -f 2 $$list; printf '%s\n' "$$@"; } 2> /dev/null \
	    | xargs -r stat -c %Y 2> /dev/null | sort -n | tail -n 1) || true; \
	  if [[ -n $$newest ]]; then echo "ci: $$name jobs ended $$((newest - pool_start)) s into the pool"; fi; \
	  if [[ -s $(CPU_DIR)/$$name.txt ]]; then \
	    awk -v name=$$name '{ total += $$1 } END { printf "ci: %s jobs took %.0f CPU s in %d jobs\n", name, total, NR }' \
	      $(CPU_DIR)/$$name.txt; \
	  fi; }; \
	step "lint, elab, coverage build and job lists" $(MAKE) -k -j$(JOBS) --output-sync=target TEST_FROM_COVERAGE=1 \
	  lint elab coverage-build test-jobs mutants-jobs coverage-jobs formal-jobs; \
	lists=""; \
	for list in $(FORMAL_DIR)/jobs.txt $(COV_DIR)/jobs.txt $(BUILD)/test/jobs.$(SEED).txt $(MUTANT_DIR)/jobs.txt; do \
	  if [[ -s $$list ]]; then lists+=" $$list"; fi; \
	done; \
	pool_start=$$(date +%s); pool_cpu=$$(cpu); \
	echo "ci: pool of $$(cat $$lists /dev/null | wc -l) jobs, $(JOBS) at a time, $$(load)"; \
	$(call run_pool,$$lists,-j$(JOBS)); \
	echo "ci: pool ended after $$(( $$(date +%s) - pool_start )) s, $$(( $$(cpu) - pool_cpu )) CPU s, $$(load)"; \
	ended test $(BUILD)/test/jobs.$(SEED).txt; \
	ended mutants $(MUTANT_DIR)/jobs.txt $(MUTANT_DIR)/*/prove.status; \
	ended coverage $(COV_DIR)/jobs.txt; \
	ended formal $(FORMAL_DIR)/jobs.txt; \
	step test $(MAKE) test-report; \
	step mutants $(MAKE) mutants-report; \
	step coverage $(MAKE) coverage-report; \
	step formal $(MAKE) formal-report; \
	echo "ci: $$((SECONDS - start)) s in all, $$(cpu) CPU s (user and system), $$(nproc) cores, $$(load)"; \
	if [[ -n $$failed ]]; then echo "ci: failed:$$failed" >&2; exit 1; fi

# gate-level checks
# These read the netlist and stages of make synth for the whole design, so it
# runs first. They are not part of CI.
include tools/gls.mk
