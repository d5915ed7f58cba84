rtl/apron_axi_check_lanes.v
rtl/apron_axi_check_addr.v
rtl/apron_axi_check_hs.v
rtl/apron_axi_check_stats.v
tests/axi_check/axi_rules_pkg.sv
tests/axi_check/axi_traffic_pkg.sv
tests/axi_check/axi_check_ref_pkg.sv
tests/unit/axi_check_units/tb_axi_check_units.sv
--top-module tb_axi_check_units
-Irtl
