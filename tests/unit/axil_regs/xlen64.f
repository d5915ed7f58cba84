rtl/apron_axil_slave.v
rtl/apron_csr_regs.v
sva/apron_axil_slave_sva.sv
sva/apron_csr_regs_sva.sv
sva/apron_axil_slave_props_sva.sv
sva/apron_csr_regs_props_sva.sv
tests/unit/axil_regs/tb_axil_regs.sv
--top-module tb_axil_regs
-GXLEN=64
