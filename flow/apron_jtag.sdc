# apron_jtag timing constraints: the 40 MHz system clock clk and the JTAG test clock tck
# (10 MHz at most, no phase relation to clk), in asynchronous groups. Every port other than
# the clocks has a delay in its own clock. The one timing exception of the project is the
# maximum data-path delay on the handshakes' held words below; there is no false path.

set clk_period 25.0
set tck_period 100.0
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# The clocks are asynchronous. OpenSTA drops every path between asynchronous groups, a
# max delay on them included, unless -allow_paths is given; with it the synchronizers'
# first flops (one wire from a flop of the other clock) are timed at the nearest pair of
# edges, one clk period, and the held words get the bound below.
set_clock_groups -name jtag_async -asynchronous -allow_paths \
  -group [get_clocks clk] -group [get_clocks tck]

# Exception: each apron_sync_handshake loads its destination word register from the source's
# held word register without a synchronizer. The protocol keeps the held word stable from
# at least two destination edges before that load until the acknowledge has crossed back,
# so the path only has to settle, and its bits to stay within that margin of each other:
# one period of the faster clock bounds it, whichever way the word goes.
# The flow's synthesis names each register after the net its output drives, so the
# destination word register is found under its port's name (dst_word) or its own (word_reg).
set held_words [get_cells -quiet {*_hs.held_reg*}]
set taken_words [concat [get_cells -quiet {*_hs.word_reg*}] [get_cells -quiet {*_hs.dst_word*}]]
if {[llength $held_words] == 0 || [llength $taken_words] == 0} {
  error "apron_jtag.sdc: no handshake word registers found"
}
set_max_delay $clk_period -from $held_words -to $taken_words

# Far-side logic, as a fraction of its clock's period, per port group:
# - tms, tdi, trst_n (0.50 of tck): the debugger changes them on the falling edge of tck,
#   half a period before the rising edge that samples them.
# - tdo, tdo_en (0.30 of tck): launched on the falling edge; the probe's cable and input
#   stage take up to 30% of the period before the rising edge that samples them.
# - rst_n (0.30 of clk): a synchronous data pin from the system's reset synchronizer flop.
# - halted, tap_exec_fire, tap_exec_kill, trig_in (0.30 of clk): the core's pipeline pins
#   and the trigger flops of the other apron blocks, as the monitor's tap budget.
# - halt_req, resume_req (0.30 of clk): they enter the core's debug logic through a few
#   gates, as the monitor's irq.
# - AXI4-Lite inputs and outputs (0.50 of clk): they meet the interconnect's arbitration and
#   address decode, as on the other blocks' register buses.
set jtag_fraction      0.50
set tdo_fraction       0.30
set core_side_fraction 0.30
set bus_side_fraction  0.50

set jtag_inputs  [get_ports {tms tdi trst_n}]
set jtag_outputs [get_ports {tdo tdo_en}]
set core_inputs  [get_ports {rst_n halted tap_exec_fire tap_exec_kill trig_in*}]
set core_outputs [get_ports {halt_req resume_req}]
set bus_inputs   [get_ports {m_axil_awready m_axil_wready m_axil_bvalid m_axil_bresp* \
                             m_axil_arready m_axil_rvalid m_axil_rdata* m_axil_rresp*}]
set bus_outputs  [get_ports {m_axil_awvalid m_axil_awaddr* m_axil_awprot* m_axil_wvalid \
                             m_axil_wdata* m_axil_wstrb* m_axil_bready m_axil_arvalid \
                             m_axil_araddr* m_axil_arprot* m_axil_rready}]

# Minimum delays, for the hold checks. An input launched by a flop of this clock's domain
# on the far side (the core's pipeline and reset synchronizer flops, another block's
# trigger or counter flop, the interconnect's flops) changes no earlier than that flop's
# clock-to-Q plus a short route: sky130hd's dfxtp_1 at the fast corner gives 0.17 ns at
# its smallest load, taken with the route as 0.20 ns. The far side's own clock latency is
# not counted, which only makes the check harder. For outputs the far side's hold time is
# not known, so the minimum external delay is 0: the data may change from the clock edge.
set min_input_delay  0.20
set min_output_delay 0.0
# tms, tdi and trst_n come from the debugger's cable, whose skew is not known: 0.
set min_jtag_input_delay 0.0

set_input_delay -max [expr {$tck_period * $jtag_fraction}] -clock tck $jtag_inputs
set_input_delay -min $min_jtag_input_delay                 -clock tck $jtag_inputs
set_output_delay -max [expr {$tck_period * $tdo_fraction}] -clock tck $jtag_outputs
set_output_delay -min $min_output_delay                    -clock tck $jtag_outputs
set_input_delay -max [expr {$clk_period * $core_side_fraction}] -clock clk $core_inputs
set_input_delay -min $min_input_delay                           -clock clk $core_inputs
set_output_delay -max [expr {$clk_period * $core_side_fraction}] -clock clk $core_outputs
set_output_delay -min $min_output_delay                          -clock clk $core_outputs
set_input_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $bus_inputs
set_input_delay -min $min_input_delay                          -clock clk $bus_inputs
set_output_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $bus_outputs
set_output_delay -min $min_output_delay                         -clock clk $bus_outputs

# A port outside every group (a new port, say) stops the flow instead of going untimed.
set grouped_ports {}
foreach port [concat $jtag_inputs $jtag_outputs $core_inputs $core_outputs $bus_inputs \
                $bus_outputs] {
  lappend grouped_ports [get_full_name $port]
}
foreach port [get_ports *] {
  set port_name [get_full_name $port]
  if {$port_name ne "clk" && $port_name ne "tck" && [lsearch -exact $grouped_ports $port_name] < 0} {
    error "apron_jtag.sdc: port $port_name is in no delay group"
  }
}

# Inputs are driven by a small standard cell and outputs see a few gate loads plus a short
# route, so port slews and loads are realistic instead of ideal.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
