# run from the repository root, the files are named from there
# the table with 8 words per copy and free loads, factory accesses, snapshots, read-backs, scrub settings and
# injections: a scrub write-back never overwrites a word written by a load or the factory after its read
# prove: k-induction over 8 cycles, every assertion, no bound
# cover: every cover point from reset within 24 cycles
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top lrp_cal_table_fv lrp_pkg.sv lrp_ecc_pkg.sv lrp_ram_sp.sv lrp_ram_ecc.sv lrp_cal_table.sv lrp_cal_table_fv.sv
prep -top lrp_cal_table_fv

[files]
rtl/lrp_pkg.sv
rtl/lrp_ecc_pkg.sv
rtl/lrp_ram_sp.sv
rtl/lrp_ram_ecc.sv
rtl/lrp_cal_table.sv
dv/formal/table/lrp_cal_table_fv.sv
