# Unbounded proofs (abc pdr) of apron_epoch_check at EPOCH_W 1 and 4 (the ends of its range): the
# epoch in force, path_resync, the monitor epoch register, its valid bit, undecided_reg,
# resynced_reg and the fetch epoch register, each exact; a cover task of each table row and of
# the resynchronised path. read_slang reads the harness's references to the unit's registers.
# Paths are relative to formal/, where formal.mk runs sby.
[tasks]
epoch1 prove
epoch4 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
epoch1: read_slang -I rtl -G EPOCH_W=1 apron_epoch_check.v apron_epoch_check_fv.sv --top apron_epoch_check_fv
epoch4: read_slang -I rtl -G EPOCH_W=4 apron_epoch_check.v apron_epoch_check_fv.sv --top apron_epoch_check_fv
cover: read_slang -I rtl -G EPOCH_W=1 apron_epoch_check.v apron_epoch_check_fv.sv --top apron_epoch_check_fv
prep -top apron_epoch_check_fv

[files]
../rtl/apron_epoch_check.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_epoch_check_fv.sv
