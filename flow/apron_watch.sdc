# apron_watch timing constraints: one 40 MHz clock shared by the core, the register bus,
# the monitor and the watch unit. Every port other than clk has a delay; there is no false
# path and no multicycle path. The same file serves every configuration (port widths
# differ, groups do not).

set clk_period 25.0
create_clock -name clk -period $clk_period [get_ports clk]

# Far-side logic, as a fraction of the period, per port group:
# - Core tap pins (0.30): launched by the core's pipeline flops; the fire and kill pins
#   also pass the core's stall and kill gating, so clock-to-Q plus a few gates and the
#   route to the watch unit take up to 30% of the cycle (the monitor's tap budget).
# - ts_value (0.50): the shared time of the trace funnel, which leaves reset through one
#   gate from rst_n, as the monitor's constraints take it; it goes straight into the
#   capture-stage register. Used only with EXT_TIMEBASE = 1.
# - rst_n (0.30): a synchronous data pin, driven by the system's reset synchronizer flop
#   in this clock domain plus its distribution outside the unit; timed like a tap pin.
# - AXI4-Lite inputs and outputs (0.50): they meet the interconnect, whose arbitration,
#   address decode and ready/valid multiplexers sit between its flops and the unit, so
#   half of the cycle is spent on the far side.
# - trig_out, trig_pulse (0.70): they drive a monitor's trig_in, whose constraints take
#   it at 30% of the cycle (a trigger flop's clock-to-Q and the route), so the unit must
#   drive them by then; the remaining 70% is the route and the monitor's input logic.
# - irq (0.30): it enters the core's interrupt flops through a few gates and the route
#   back to the core.
set core_side_fraction 0.30
set bus_side_fraction  0.50
set trigger_fraction   0.70
set timebase_fraction  0.50

set tap_inputs  [get_ports {tap_*}]
set timebase_inputs [get_ports {ts_value*}]
set bus_inputs  [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid \
                            s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid \
                            s_axil_araddr* s_axil_arprot* s_axil_rready}]
set bus_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp* \
                            s_axil_arready s_axil_rvalid s_axil_rdata* s_axil_rresp*}]
set trigger_outputs [get_ports {trig_out trig_pulse*}]
set core_outputs [get_ports {irq}]

# Minimum delays, for the hold checks. An input launched by a flop of this clock's domain
# on the far side (the core's pipeline and reset synchronizer flops, another block's
# trigger or counter flop, the interconnect's flops) changes no earlier than that flop's
# clock-to-Q plus a short route: sky130hd's dfxtp_1 at the fast corner gives 0.17 ns at
# its smallest load, taken with the route as 0.20 ns. The far side's own clock latency is
# not counted, which only makes the check harder. For outputs the far side's hold time is
# not known, so the minimum external delay is 0: the data may change from the clock edge.
set min_input_delay  0.20
set min_output_delay 0.0

set_input_delay -max [expr {$clk_period * $core_side_fraction}] -clock clk $tap_inputs
set_input_delay -min $min_input_delay                           -clock clk $tap_inputs
set_input_delay -max [expr {$clk_period * $timebase_fraction}] -clock clk $timebase_inputs
set_input_delay -min $min_input_delay                          -clock clk $timebase_inputs
set_input_delay -max [expr {$clk_period * $core_side_fraction}] -clock clk [get_ports rst_n]
set_input_delay -min $min_input_delay                           -clock clk [get_ports rst_n]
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
foreach port [concat $tap_inputs $timebase_inputs [get_ports rst_n] $bus_inputs $bus_outputs \
                $trigger_outputs $core_outputs] {
  lappend grouped_ports [get_full_name $port]
}
foreach port [get_ports *] {
  set port_name [get_full_name $port]
  if {$port_name ne "clk" && [lsearch -exact $grouped_ports $port_name] < 0} {
    error "apron_watch.sdc: port $port_name is in no delay group"
  }
}

# Inputs are driven by a small standard cell and outputs see a few gate loads plus a short
# route, so port slews and loads are realistic instead of ideal.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
