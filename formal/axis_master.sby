# Unbounded proof of apron_axis_master's stream rules (abc pdr) at WIDTH 128 and 256: tvalid
# held until tready, payload stable while held, every beat out exactly once; plus a cover task.
# Paths are relative to formal/, where formal.mk runs sby.
[tasks]
width128 prove
width256 prove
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
read_verilog -formal -Irtl apron_axis_master.v
read_verilog -formal -sv -Irtl apron_axis_master_fv.sv
width128: chparam -set WIDTH 128 apron_axis_master_fv
width256: chparam -set WIDTH 256 apron_axis_master_fv
cover: chparam -set WIDTH 128 apron_axis_master_fv
prep -top apron_axis_master_fv

[files]
../rtl/apron_axis_master.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_axis_master_fv.sv
