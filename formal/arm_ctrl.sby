# Unbounded proofs of apron_arm_ctrl (the unit has no parameter). Task sessions (abc pdr, ports
# only): active only when ARMED or in the arming cycle, FROZEN left only by disable, exactly one
# session end per session. Task freeze adds the freeze point (the last active cycle is the
# trigger cycle plus POST_COUNT): abc pdr does not find the 16-bit count's invariant through
# the ports, so it is k-induction (smtbmc yices, induction length 4) with lemmas that tie the
# shadow count to the unit's count register; both the base case and the induction step must
# pass, so the proof is unbounded. Paths are relative to formal/, where formal.mk runs sby.
[tasks]
sessions prove
freeze prove
cover

[options]
prove: mode prove
freeze: depth 4
cover: mode cover
cover: depth 12
timeout 300

[engines]
sessions: abc pdr
freeze: smtbmc yices
cover: smtbmc yices

[script]
sessions: read_verilog -formal -Irtl apron_arm_ctrl.v
sessions: read_verilog -formal -sv -Irtl apron_arm_ctrl_fv.sv
freeze: read_slang -D FV_FREEZE -I rtl apron_arm_ctrl.v apron_arm_ctrl_fv.sv --top apron_arm_ctrl_fv
cover: read_verilog -formal -Irtl apron_arm_ctrl.v
cover: read_verilog -formal -sv -Irtl apron_arm_ctrl_fv.sv
prep -top apron_arm_ctrl_fv

[files]
../rtl/apron_arm_ctrl.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_arm_ctrl_fv.sv
