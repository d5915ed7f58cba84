# apron_funnel timing constraints: the monitors' 40 MHz clock, shared by the funnel, its
# monitors, the trace sink and the register bus. Every port other than clk has a delay;
# there is no false path and no multicycle path. The same file serves every configuration
# (port widths differ, groups do not).

set clk_period 25.0
create_clock -name clk -period $clk_period [get_ports clk]

# Far-side logic, as a fraction of the period, per port group:
# - s_axis_* inputs and s_axis_tready (0.50): the far side is a monitor's AXI4-Stream
#   master, whose own constraints give half the cycle to the logic beyond its stream
#   ports; the funnel takes that half, so the two budgets meet and add up to one period.
# - m_axis_* and AXI4-Lite ports (0.50): they meet the interconnect or the trace sink, whose
#   arbitration, address decode and ready/valid multiplexers sit between its flops and
#   the funnel, so half of the cycle is spent on the far side.
# - ts_value (0.50): rst_n reaches it through one gate (the specification's "Shared
#   timebase": a register alone cannot tell the last reset cycle from cycle 0), so rst_n's
#   30% and that gate come first; each monitor and watch unit takes ts_value at half the
#   cycle, straight into its capture-stage register, and the route to up to eight of them
#   is the rest.
# - rst_n (0.30): a synchronous data pin, driven by the system's reset synchronizer flop
#   in this clock domain plus its distribution outside the funnel, as for the monitors.
# - irq (0.30): it enters the core's interrupt flops through a few gates and the route
#   back to the core.
set core_side_fraction   0.30
set bus_side_fraction    0.50
set timebase_fraction    0.50

set stream_inputs  [get_ports {s_axis_tvalid* s_axis_tdata* s_axis_tlast*}]
set stream_outputs [get_ports {s_axis_tready*}]
set bus_inputs  [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid \
                            s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid \
                            s_axil_araddr* s_axil_arprot* s_axil_rready m_axis_tready}]
set bus_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp* \
                            s_axil_arready s_axil_rvalid s_axil_rdata* s_axil_rresp* \
                            m_axis_tvalid m_axis_tdata* m_axis_tlast m_axis_tid*}]
set timebase_outputs [get_ports {ts_value*}]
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

set_input_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $stream_inputs
set_input_delay -min $min_input_delay                          -clock clk $stream_inputs
set_output_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $stream_outputs
set_output_delay -min $min_output_delay                         -clock clk $stream_outputs
set_input_delay -max [expr {$clk_period * $core_side_fraction}] -clock clk [get_ports rst_n]
set_input_delay -min $min_input_delay                           -clock clk [get_ports rst_n]
set_input_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $bus_inputs
set_input_delay -min $min_input_delay                          -clock clk $bus_inputs
set_output_delay -max [expr {$clk_period * $bus_side_fraction}] -clock clk $bus_outputs
set_output_delay -min $min_output_delay                         -clock clk $bus_outputs
set_output_delay -max [expr {$clk_period * $timebase_fraction}] -clock clk $timebase_outputs
set_output_delay -min $min_output_delay                         -clock clk $timebase_outputs
set_output_delay -max [expr {$clk_period * $core_side_fraction}] -clock clk $core_outputs
set_output_delay -min $min_output_delay                          -clock clk $core_outputs

# A port outside every group (a new port, say) stops the flow instead of going untimed.
set grouped_ports {}
foreach port [concat $stream_inputs $stream_outputs [get_ports rst_n] $bus_inputs \
                $bus_outputs $timebase_outputs $core_outputs] {
  lappend grouped_ports [get_full_name $port]
}
foreach port [get_ports *] {
  set port_name [get_full_name $port]
  if {$port_name ne "clk" && [lsearch -exact $grouped_ports $port_name] < 0} {
    error "apron_funnel.sdc: port $port_name is in no delay group"
  }
}

# Inputs are driven by a small standard cell and outputs see a few gate loads plus a short
# route, so port slews and loads are realistic instead of ideal.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]
