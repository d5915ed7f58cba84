# Proofs of apron_sync_handshake between two free clocks, WIDTH 4, every apron_sync_bit a model
# whose first flop may settle late. prove: resets held only to the link's guarantee. link_rtl
# (tck to clk), link_rtl_c2t (clk to tck), link_rtl_cover: behind apron_jtag_link from free own
# resets, with the link's guarantee and LINK_UP bound.
[tasks]
prove contract
link_rtl rtl
link_rtl_c2t rtl
cover contract
link_rtl_cover rtl

[options]
multiclock on
prove: mode prove
link_rtl: mode prove
link_rtl_c2t: mode prove
cover: mode cover
cover: depth 60
link_rtl_cover: mode cover
link_rtl_cover: depth 160
timeout 6000

[engines]
prove: abc pdr
link_rtl: abc pdr
link_rtl_c2t: abc pdr
cover: smtbmc yices
link_rtl_cover: smtbmc yices

[script]
read_verilog -formal apron_sync_handshake.v
rtl: read_verilog -formal apron_jtag_link_side.v apron_jtag_link.v
contract: read_verilog -formal -sv apron_sync_bit_fv.sv apron_sync_handshake_fv.sv
link_rtl: read_verilog -formal -sv -DFV_LINK -DFV_LINK_RTL apron_sync_bit_fv.sv apron_sync_handshake_fv.sv
link_rtl_c2t: read_verilog -formal -sv -DFV_LINK -DFV_LINK_RTL -DFV_CLK_TO_TCK apron_sync_bit_fv.sv apron_sync_handshake_fv.sv
link_rtl_cover: read_verilog -formal -sv -DFV_LINK -DFV_LINK_RTL apron_sync_bit_fv.sv apron_sync_handshake_fv.sv
chparam -set WIDTH 4 apron_sync_handshake_fv
prep -top apron_sync_handshake_fv

[files]
../../rtl/apron_sync_handshake.v
../../rtl/apron_jtag_link_side.v
../../rtl/apron_jtag_link.v
apron_sync_bit_fv.sv
apron_sync_handshake_fv.sv
