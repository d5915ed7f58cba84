# Unbounded proof (k-induction: smtbmc yices, induction length 4; base case and induction step
# both pass) of apron_scoreboard's slot accounting at SB_SIZE 2, one task per BYPASS value,
# each at another SB_SPARE (0, 2 or 8: over the three files every SB_SIZE meets
# every SB_SPARE and every BYPASS), plus a cover task that reaches the spare slots, the gap,
# the fallback, overrun, underrun and the end of the RAW pause. read_slang reads the harness,
# whose lemmas tie the shadow model to the scoreboard state that the specification names for
# proofs (abc pdr does not close the gap's counts through the ports alone). Paths are
# relative to formal/.
[tasks]
bypass0 prove
bypass1 prove
bypass2 prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 18
timeout 300

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
bypass0: read_slang -I rtl -G SB_SIZE=2 -G SB_SPARE=2 -G BYPASS=0 apron_scoreboard.v apron_scoreboard_fv.sv --top apron_scoreboard_fv
bypass1: read_slang -I rtl -G SB_SIZE=2 -G SB_SPARE=0 -G BYPASS=1 apron_scoreboard.v apron_scoreboard_fv.sv --top apron_scoreboard_fv
bypass2: read_slang -I rtl -G SB_SIZE=2 -G SB_SPARE=8 -G BYPASS=2 apron_scoreboard.v apron_scoreboard_fv.sv --top apron_scoreboard_fv
cover: read_slang -I rtl -G SB_SIZE=2 -G SB_SPARE=2 -G BYPASS=1 apron_scoreboard.v apron_scoreboard_fv.sv --top apron_scoreboard_fv
prep -top apron_scoreboard_fv

[files]
../rtl/apron_scoreboard.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_scoreboard_fv.sv
