`verilator_config

// every waiver has its reason in a comment above it

// the package also carries the register map and record layout for software
// and the testbench, so the rtl leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/lrp_pkg.sv"

// the read value of CAL_CTRL.FACTORY is exported for the dma's CAL_BUSY check, which does not
// take it yet
lint_off -rule PINCONNECTEMPTY -file "*rtl/lrp_top.sv" -match "*o_factory_reads*"
