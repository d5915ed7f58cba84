# apron_axi_check timing constraints: one 40 MHz clock shared by the observed AXI4 port, the
# register bus and the checker. Every port other than clk has a delay; there is no false path
# and no multicycle path. The same file serves every configuration (port widths differ,
# groups do not).

set clk_period 25.0
create_clock -name clk -period $clk_period [get_ports clk]

# Far-side logic, as a fraction of the period, per port group:
# - Observed AXI4 pins and port_aresetn (0.50): the checker taps the wires between a master
#   and a slave, whose VALID, READY and payload leave the interconnect's or the core's
#   output logic (arbitration, decode and ready/valid multiplexers) after their flops, as
#   the register bus is taken; each pin goes straight into a capture-stage register.
# - rst_n (0.30): a synchronous data pin, driven by the system's reset synchronizer flop
#   in this clock domain plus its distribution outside the checker.
# - AXI4-Lite inputs and outputs (0.50): they meet the interconnect, whose arbitration,
#   address decode and ready/valid multiplexers sit between its flops and the checker, so
#   half of the cycle is spent on the far side.
# - trigger (0.70): it drives a monitor's trig_in or the run-control block's trigger input,
#   whose constraints take it at 30% of the cycle (a flop's clock-to-Q and the route).
# - error_pulse, irq (0.30): they enter a counter or the core's interrupt flops through a
#   few gates and the route.
set port_fraction      0.50
set reset_fraction     0.30
set bus_side_fraction  0.50
set trigger_fraction   0.70
set core_side_fraction 0.30

set port_inputs [get_ports {port_aresetn axi_*}]
set bus_inputs  [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid \
                            s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid \
                            s_axil_araddr* s_axil_arprot* s_axil_rready}]
set bus_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp* \
                            s_axil_arready s_axil_rvalid s_axil_rdata* s_axil_rresp*}]
set trigger_outputs [get_ports {trigger}]
set core_outputs [get_ports {error_pulse irq}]

# Minimum delays, for the hold checks. An input launched by a flop of this clock's domain
# on the far side (the core's pipeline and reset synchronizer flops, another block's
# trigger or counter flop, the interconnect's flops) changes no earlier than that flop's
# clock-to-Q plus a short route: sky130hd's dfxtp_1 at the fast corner gives 0.17 ns at
# its smallest load, taken with the route as 0.20 ns. The far side's own clock latency is
# not counted, which only makes the check harder. For outputs the far side's hold time is
# not known, so the minimum external delay is 0: the data may change from the clock edge.
set min_input_delay  0.20
set min_output_delay 0.0

set_input_delay -max [expr {$clk_period * $port_fraction}] -clock clk $port_inputs
set_input_delay -min $min_input_delay                      -clock clk $port_inputs
set_input_delay -max [expr {$clk_period * $reset_fraction}] -clock clk [get_ports rst_n]
set_input_delay -min $min_input_delay                       -clock clk [get_ports rst_n]
set_input_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $bus_inputs
set_input_delay -min $min_input_delay                          -clock clk $bus_inputs
set_output_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $bus_outputs
set_output_delay -min $min_output_delay                         -clock clk $bus_outputs
set_output_delay -max [expr {$clk_period * $trigger_fraction}] -clock clk $trigger_outputs
set_output_delay -min $min_output_delay                        -clock clk $trigger_outputs
set_output_delay -max [expr {$clk_period * $core_side_fraction}] -clock clk $core_outputs
set_output_delay -min $min_output_delay                          -clock clk $core_outputs

# A port outside every group (a new port, say) stops the flow instead of going untimed.
set grouped_ports {}
foreach port [concat $port_inputs [get_ports rst_n] $bus_inputs $bus_outputs \
                $trigger_outputs $core_outputs] {
  lappend grouped_ports [get_full_name $port]
}
foreach port [get_ports *] {
  set port_name [get_full_name $port]
  if {$port_name ne "clk" && [lsearch -exact $grouped_ports $port_name] < 0} {
    error "apron_axi_check.sdc: port $port_name is in no delay group"
  }
}

# Inputs are driven by a small standard cell and outputs see a few gate loads plus a short
# route, so port slews and loads are realistic instead of ideal.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
