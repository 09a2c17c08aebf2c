`verilator_config

// every waiver has its reason in a comment above it

// the package also carries the register map and record layout for software
// and the testbench, so the rtl leaves some of its constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/lrp_pkg.sv"

// each width of the wrapper reads only its own code tables
lint_off -rule UNUSEDPARAM -file "*rtl/lrp_ecc_pkg.sv"
