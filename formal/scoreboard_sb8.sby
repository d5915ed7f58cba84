# Unbounded proof of apron_scoreboard's slot accounting at SB_SIZE 8 (abc pdr), one task per
# BYPASS value, plus a cover task that reaches overrun, underrun and the untracked mode.
# Paths are relative to formal/, where formal.mk runs sby.
[tasks]
bypass0 prove
bypass1 prove
bypass2 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -Irtl apron_scoreboard.v
read_verilog -formal -sv -Irtl apron_scoreboard_fv.sv
bypass0: chparam -set SB_SIZE 8 -set BYPASS 0 apron_scoreboard_fv
bypass1: chparam -set SB_SIZE 8 -set BYPASS 1 apron_scoreboard_fv
bypass2: chparam -set SB_SIZE 8 -set BYPASS 2 apron_scoreboard_fv
cover: chparam -set SB_SIZE 8 -set BYPASS 1 apron_scoreboard_fv
prep -top apron_scoreboard_fv

[files]
../rtl/apron_scoreboard.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_scoreboard_fv.sv
