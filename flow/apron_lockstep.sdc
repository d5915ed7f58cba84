# apron_lockstep timing constraints: one 40 MHz clock shared by both cores, the register bus
# and the comparator. Every port other than clk has a delay; there is no false path and no
# multicycle path. The same file serves every configuration (port widths differ, groups do
# not).

set clk_period 25.0
create_clock -name clk -period $clk_period [get_ports clk]

# Far-side logic, as a fraction of the period, per port group:
# - Both cores' tap pins and auxiliary bundles (0.30): launched by the cores' pipeline
#   flops through their stall and kill gating, as the monitor's tap budget takes them.
# - rst_n (0.30): a synchronous data pin from the system's reset synchronizer flop and its
#   distribution; timed like a tap pin.
# - AXI4-Lite inputs and outputs (0.50): the interconnect's arbitration, decode and
#   ready/valid multiplexers sit between its flops and the unit.
# - trigger, mismatch_pulse, lockstep_err (0.70): they drive another block's input flops
#   (the run-control block's trig_in, a safety controller), whose constraints take them at
#   30% of the cycle, as the watch unit's trigger outputs.
# - irq (0.30): it enters the core's interrupt flops through a few gates and the route.
set core_side_fraction 0.30
set bus_side_fraction  0.50
set trigger_fraction   0.70

set tap_inputs  [get_ports {pri_tap_* shd_tap_* pri_aux* shd_aux*}]
set bus_inputs  [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid \
                            s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid \
                            s_axil_araddr* s_axil_arprot* s_axil_rready}]
set bus_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp* \
                            s_axil_arready s_axil_rvalid s_axil_rdata* s_axil_rresp*}]
set trigger_outputs [get_ports {trigger mismatch_pulse* lockstep_err*}]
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
foreach port [concat $tap_inputs [get_ports rst_n] $bus_inputs $bus_outputs \
                $trigger_outputs $core_outputs] {
  lappend grouped_ports [get_full_name $port]
}
foreach port [get_ports *] {
  set port_name [get_full_name $port]
  if {$port_name ne "clk" && [lsearch -exact $grouped_ports $port_name] < 0} {
    error "apron_lockstep.sdc: port $port_name is in no delay group"
  }
}

# Inputs are driven by a small standard cell and outputs see a few gate loads plus a short
# route, so port slews and loads are realistic instead of ideal.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
