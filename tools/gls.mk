# gate-level simulation and equivalence of the synthesized netlist
# Both read the netlist and stages of make synth for SYN_TOP=TOP.
GLS_SYN_DIR ?= $(BUILD)/synth/$(TOP)
GLS_NETLIST ?= $(GLS_SYN_DIR)/$(TOP).v
GLS_STAGES ?= $(GLS_SYN_DIR)/stages
GLS_DIR ?= $(BUILD)/gls
GLS_THREADS ?= 3
GLS_TIMEOUT ?= 36000
GLS_TEST ?= first_call
GLS_TB_FILES ?= dv/tb/tb.f
GLS_RESET_FILES ?= dv/reset/reset_x.f
GLS_PROGRESS ?= 5000
GLS_DEFINE ?= LRP_GATE_LEVEL
# testbench files named *_mon.sv bind monitors into RTL modules
GLS_TB_SKIP ?= $(wildcard dv/tb/*_mon.sv dv/reset/*_mon.sv)
GLS_PACKAGES ?= $(filter %_pkg.sv,$(shell sed -e 's/\#.*//' $(SYN_FILES) 2> /dev/null))
GLS_CELL_DIR ?= $(SYN_PLATFORM)/verilog/stdcell
GLS_CELL_MODELS ?= $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(wildcard $(GLS_CELL_DIR)/empty.v)

EQUIV_DIR ?= $(BUILD)/equiv/$(TOP)
EQUIV_CLOCK ?= i_clk
EQUIV_BUDGET ?= 3600
EQUIV_THREADS ?= 3

TOOLS += eqcheck

# $(call gls_run,NAME,TOP,TB_LIST,PLUSARGS)
gls_run = bash tools/gls.sh $(1) $(2) $(3) $(SIM_FILES) $(GLS_NETLIST) $(GLS_DIR) $(GLS_TIMEOUT) $(GLS_THREADS) \
  $(GLS_DEFINE) '$(GLS_PACKAGES)' '$(MACRO_MODELS)' '$(GLS_CELL_MODELS)' '$(GLS_TB_SKIP)' $(4)

.PHONY: gls gls-reset equiv-synth

gls: $(GLS_TB_FILES)
	@[[ -n "$(FLOW_HOME)" || "$(origin SYN_PLATFORM)" != file ]] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@$(call gls_run,$(GLS_TEST),tb_top,$(GLS_TB_FILES),+test=$(GLS_TEST) +progress=$(GLS_PROGRESS))

gls-reset: $(GLS_RESET_FILES)
	@[[ -n "$(FLOW_HOME)" || "$(origin SYN_PLATFORM)" != file ]] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@$(call gls_run,reset_x,tb_reset_x,$(GLS_RESET_FILES),)

equiv-synth: $(SYN_FILES)
	@[[ -n "$(FLOW_HOME)" || "$(origin SYN_PLATFORM)" != file ]] || { echo "FLOW_HOME is not set" >&2; exit 1; }
	@bash tools/equiv.sh $(TOP) $(SYN_FILES) $(GLS_NETLIST) $(GLS_STAGES) $(EQUIV_DIR) $(EQUIV_CLOCK) \
	  $(EQUIV_BUDGET) $(EQUIV_THREADS) '$(MACROS)' $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
