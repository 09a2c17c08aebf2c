`verilator_config

// every waiver has its reason in a comment above it

// testbench arithmetic is done in int and longint and narrowed to field
// widths on purpose, as the specification's formulas are written
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// task and function locals that a test keeps for its messages, and class
// members that other classes read, look unused to the linter
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*"

// the model's cycle count is written by the environment, which the linter
// does not follow through the class handle
lint_off -rule UNDRIVEN -file "*dv/tb/lrp_model.sv" -match "*'now'*"

// test locals reuse the names of environment members in their own scope
lint_off -rule VARHIDDEN -file "*dv/tb/*"

// testbench packages are named *_pkg in files without the suffix
lint_off -rule DECLFILENAME -file "*dv/tb/*"

// the testbench clock starts low at time 0 and toggles from there
lint_off -rule PROCASSINIT -file "*dv/tb/tb_top.sv"
