# Unbounded proof of apron_scoreboard's 8-bit in-flight count at saturation, started in any state
# (no reset at the start, so the count starts anywhere, 255 included): an issue adds one, a
# completion removes one, both leave it unchanged, an underrun removes nothing, 255 held, never a
# wrap, zero after an inactive cycle. One-cycle steps: k-induction (smtbmc yices, length 2), base
# case and induction step both pass. The count counts stored and untracked instructions alike,
# so SB_SIZE and SB_SPARE touch only the slots: SB_SIZE 1 with SB_SPARE 0 and SB_SIZE 8 with
# SB_SPARE 8, the two ends. BYPASS and the data widths reach only the RAW search and the
# entries. Plus a cover task. Paths are relative to formal/.
[tasks]
sb1 prove
sb8 prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4
timeout 300

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
sb1: read_slang -I rtl -G SB_SIZE=1 -G SB_SPARE=0 apron_scoreboard.v apron_scoreboard_sat_fv.sv --top apron_scoreboard_sat_fv
sb8: read_slang -I rtl -G SB_SIZE=8 -G SB_SPARE=8 apron_scoreboard.v apron_scoreboard_sat_fv.sv --top apron_scoreboard_sat_fv
cover: read_slang -I rtl -G SB_SIZE=1 apron_scoreboard.v apron_scoreboard_sat_fv.sv --top apron_scoreboard_sat_fv
prep -top apron_scoreboard_sat_fv

[files]
../rtl/apron_scoreboard.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_scoreboard_sat_fv.sv
