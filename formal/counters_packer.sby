# Unbounded proof of apron_packer with apron_timebase at saturation, started in any state (no
# reset at the start: the drop count and the elapsed count start anywhere, all ones and
# DELTA_MAX included): the marker's drop count saturates and never wraps, DELTA_MAX gives the
# EXTENSION record, and no written DELTA wraps within a session begun by its start record (with
# a proved lemma bounding elapsed). k-induction (smtbmc yices, length 3); base case and induction
# step both pass. The fields involved lie in bits 63:0, laid out alike at both TDATA_WIDTH and
# every XLEN, so XLEN 32 at 128 bits stands for all. Plus a cover task. Paths relative to formal/.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 4
timeout 300

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I rtl apron_timebase.v apron_packer.v apron_packer_sat_fv.sv --top apron_packer_sat_fv
prep -top apron_packer_sat_fv

[files]
../rtl/apron_timebase.v
../rtl/apron_packer.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_packer_sat_fv.sv
