# Unbounded proof of apron_packer's record accounting (abc pdr), driven by apron_arm_ctrl, with
# the timebase and the FIFO as free inputs under the FIFO's contract: no record lost silently,
# the marker's count, END never dropped and with tlast. At TDATA_WIDTH 128 (XLEN 32) and 256
# (XLEN 32 and 64); plus a cover task. Paths are relative to formal/, where formal.mk runs sby.
[tasks]
w128 prove
w256 prove
w256_xlen64 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -Irtl apron_arm_ctrl.v apron_packer.v
read_verilog -formal -sv -Irtl apron_packer_fv.sv
w128: chparam -set XLEN 32 -set TDATA_WIDTH 128 apron_packer_fv
w256: chparam -set XLEN 32 -set TDATA_WIDTH 256 apron_packer_fv
w256_xlen64: chparam -set XLEN 64 -set TDATA_WIDTH 256 apron_packer_fv
cover: chparam -set XLEN 32 -set TDATA_WIDTH 128 apron_packer_fv
prep -top apron_packer_fv

[files]
../rtl/apron_arm_ctrl.v
../rtl/apron_packer.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_packer_fv.sv
