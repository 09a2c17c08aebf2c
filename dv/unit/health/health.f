rtl/lrp_pkg.sv
rtl/lrp_health.sv
dv/unit/health/tb_lrp_health.sv
