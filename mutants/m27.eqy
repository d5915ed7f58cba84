# Equivalence of mutant m27 (the oldest entry's instr defaulting to the issuing instr instead
# of 0 while no entry is oldest) with the RTL, at the apron_trace top with default parameters.
# `make mutants` runs it where gold/ is the tree and gate/ the mutant's copy (mutants.mk).
# The nets between old_instr and the offender's instr are left unmatched, so that the STALE_MEM
# flag, old_valid and old_instr are judged together in one partition rather than cut apart.
[gold]
read_verilog -Igold/rtl gold/rtl/apron_tap_capture.v
read_verilog -Igold/rtl gold/rtl/apron_arm_ctrl.v
read_verilog -Igold/rtl gold/rtl/apron_rv_decode.v
read_verilog -Igold/rtl gold/rtl/apron_scoreboard.v
read_verilog -Igold/rtl gold/rtl/apron_epoch_check.v
read_verilog -Igold/rtl gold/rtl/apron_redirect_check.v
read_verilog -Igold/rtl gold/rtl/apron_retire.v
read_verilog -Igold/rtl gold/rtl/apron_viol_capture.v
read_verilog -Igold/rtl gold/rtl/apron_timebase.v
read_verilog -Igold/rtl gold/rtl/apron_packer.v
read_verilog -Igold/rtl gold/rtl/apron_ram_1r1w.v
read_verilog -Igold/rtl gold/rtl/apron_sync_fifo.v
read_verilog -Igold/rtl gold/rtl/apron_axis_master.v
read_verilog -Igold/rtl gold/rtl/apron_axil_slave.v
read_verilog -Igold/rtl gold/rtl/apron_csr_regs.v
read_verilog -Igold/rtl gold/rtl/apron_trace.v
prep -flatten -top apron_trace

[gate]
read_verilog -Igate/rtl gate/rtl/apron_tap_capture.v
read_verilog -Igate/rtl gate/rtl/apron_arm_ctrl.v
read_verilog -Igate/rtl gate/rtl/apron_rv_decode.v
read_verilog -Igate/rtl gate/rtl/apron_scoreboard.v
read_verilog -Igate/rtl gate/rtl/apron_epoch_check.v
read_verilog -Igate/rtl gate/rtl/apron_redirect_check.v
read_verilog -Igate/rtl gate/rtl/apron_retire.v
read_verilog -Igate/rtl gate/rtl/apron_viol_capture.v
read_verilog -Igate/rtl gate/rtl/apron_timebase.v
read_verilog -Igate/rtl gate/rtl/apron_packer.v
read_verilog -Igate/rtl gate/rtl/apron_ram_1r1w.v
read_verilog -Igate/rtl gate/rtl/apron_sync_fifo.v
read_verilog -Igate/rtl gate/rtl/apron_axis_master.v
read_verilog -Igate/rtl gate/rtl/apron_axil_slave.v
read_verilog -Igate/rtl gate/rtl/apron_csr_regs.v
read_verilog -Igate/rtl gate/rtl/apron_trace.v
prep -flatten -top apron_trace

[match *]
gold-nomatch *old_instr*
gate-nomatch *old_instr*
gold-nomatch *old_valid*
gate-nomatch *old_valid*
gold-nomatch *stale_mem_flag*
gate-nomatch *stale_mem_flag*
gold-nomatch *raised_class*
gate-nomatch *raised_class*
gold-nomatch *cycle_class*
gate-nomatch *cycle_class*
gold-nomatch u_viol_capture.pulse_next
gate-nomatch u_viol_capture.pulse_next
gold-nomatch u_packer.stage_class_next
gate-nomatch u_packer.stage_class_next

# sat first; a partition it leaves undecided or cannot take (the FIFO's memory) goes to sby.
[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc yices
