# Unbounded proof of the AXI4-Lite slave over the register map (abc pdr) at XLEN 32 and 64:
# one response per accepted request, held stable until taken, and SLVERR exactly on an
# unmapped address, a MODE write while enabled and a write to a read-only register; plus a
# cover task. Paths are relative to formal/, where formal.mk runs sby.
[tasks]
xlen32 prove
xlen64 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -Irtl apron_axil_slave.v apron_csr_regs.v
read_verilog -formal -sv -Irtl apron_axil_regs_fv.sv
xlen32: chparam -set XLEN 32 apron_axil_regs_fv
xlen64: chparam -set XLEN 64 apron_axil_regs_fv
cover: chparam -set XLEN 32 apron_axil_regs_fv
prep -top apron_axil_regs_fv

[files]
../rtl/apron_axil_slave.v
../rtl/apron_csr_regs.v
rtl/apron_defs.vh ../rtl/apron_defs.vh
apron_axil_regs_fv.sv
