# Unbounded proofs (abc pdr) of apron_epoch_check's arming: the first checking-active issue is
# judged against and adopts the epoch of the latest fetch captured in an earlier cycle since
# reset, else its own decode epoch (+ 1 if it redirects); fetch_seen_reg is 0 from reset until a
# captured fetch, and the monitor epoch follows its rule. EPOCH_W 1 and 4, the ends of its range,
# plus a cover task. read_slang reads the harness's references to the fetch epoch register,
# which the specification names. Paths are relative to formal/, where formal.mk runs sby.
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
