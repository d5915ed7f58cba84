rtl/apron_scoreboard.v
sva/apron_scoreboard_sva.sv
sva/apron_scoreboard_props_sva.sv
sva/apron_scoreboard_sat_props_sva.sv
tests/unit/scoreboard/scoreboard_ref_pkg.sv
tests/unit/scoreboard/tb_scoreboard.sv
--top-module tb_scoreboard
-GXLEN=32
-GSB_SIZE=2
-GSB_SPARE=2
-GBYPASS=0
-GEPOCH_W=1
