# Proofs of apron_sync_handshake between two unrelated clocks, WIDTH 4, every apron_sync_bit
# replaced by a model whose first flop may settle late; clocks, sender and dst_ready free.
# prove: the handshake resets free, held only to the link's guarantee (abc pdr, unbounded).
# link: the same properties behind the link of "Resets" from free own resets, with the
# guarantee itself checked; link_spaced: each own reset only once the link has settled.
[tasks]
prove contract
link
link_spaced
cover contract

[options]
multiclock on
prove: mode prove
link: mode prove
link_spaced: mode prove
cover: mode cover
cover: depth 60
timeout 3000

[engines]
prove: abc pdr
link: abc pdr
link_spaced: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal apron_sync_handshake.v
contract: read_verilog -formal -sv apron_sync_bit_fv.sv apron_sync_handshake_fv.sv
link: read_verilog -formal -sv -DFV_LINK apron_sync_bit_fv.sv apron_sync_handshake_fv.sv
link_spaced: read_verilog -formal -sv -DFV_LINK -DFV_SPACED_RESETS apron_sync_bit_fv.sv apron_sync_handshake_fv.sv
chparam -set WIDTH 4 apron_sync_handshake_fv
prep -top apron_sync_handshake_fv

[files]
../../rtl/apron_sync_handshake.v
apron_sync_bit_fv.sv
apron_sync_handshake_fv.sv
