`verilator_config

// only rtl/ and the bound cover points are counted
coverage_off -file "*dv/tb/*"
