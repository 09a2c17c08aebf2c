# simulator and synthesis behind the generic targets
SIM_TOOLS := poppy
SYN_TOOLS := gatesyn
TOOLS += $(SIM_TOOLS) $(SYN_TOOLS)

# one test: SEED OUT_DIR TIMEOUT_S THREADS NAME TOP FILE_LIST EXPECT
SIM_TEST := bash tools/sim_test.sh

# synthesis read of the whole design
# $(call syn_check,TOP,FILE_LIST,MACRO_MODELS,MACROS,LOG)
# macro models are read as trusted declarations, and the macros stay black boxes
SYN_CHECK_RULES := --rules chip --portable --no-latches --no-async --rising-only --no-three-state

syn_check = gatesyn lint --top $(1) $(SYN_CHECK_RULES) \
  $(foreach model,$(3),--ours $(model)) \
  $(foreach macro,$(4),--blackbox $(macro)) \
  -f $(2) 2>&1 | tee $(5)

# synthesis at the slow corner, with reports
# $(call syn_run,TOP,DESIGN_TOP,FILE_LIST,SEARCH_DIR,SDC,RESET,OUT_DIR,TIMEOUT_S,THREADS,MEMORY_MAX_BITS,DONT_USE,LIBS)
SYN_RUN := bash tools/synth.sh

syn_run = $(SYN_RUN) $(1) $(2) $(3) $(4) $(5) $(6) $(7) $(8) $(9) $(10) '$(11)' $(12)
