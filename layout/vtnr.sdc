# =============================================================================
# vtnr.sdc : layout constraints of vtnr_top
# =============================================================================

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# standard-cell libraries.

# =============================================================================
# Clock
# =============================================================================

set clock_period 3125.0

create_clock -name clk -period $clock_period [get_ports i_clk]

# =============================================================================
# Port budget
# =============================================================================

# Every port is registered on the far side in the same clock domain. The far
# side takes 40% of the period for its clock-to-output or setup time and the
# wires to the block.
set port_max_delay [expr {0.40 * $clock_period}]

# The far flip-flops are clocked through a tree with the insertion delay of the
# block's own. The maximum and minimum delays of every port are therefore taken
# from the clock pin of one of the block's flip-flops (-reference_pin), which
# carries the insertion delay of each corner, so that the far side keeps its
# 40% on inputs and outputs alike and hold is checked against a far clock that
# arrives with the block's. Before the clock tree is built the clocks are
# ideal and the pin's clock arrives at 0. The far flip-flop's clock-to-output
# time is 30 ps, just under the fastest flip-flop of the library at the BC
# corner (32 ps), and its hold time is 35 ps, the largest there.
set port_reference_pin  [get_pins -quiet {u_regs.slverr_r$*/CLK}]
# the same flip-flop in a netlist that keeps the units
if {[llength $port_reference_pin] == 0} {
  set port_reference_pin [get_pins -quiet {u_regs/slverr_r$*/CLK}]
}
set port_clock_to_output 30.0
set port_hold_time       35.0

if {[llength $port_reference_pin] != 1} {
  error "vtnr.sdc: the reference clock pin of the port budget is not in the netlist"
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]

set_input_delay  -clock clk -max $port_max_delay -reference_pin $port_reference_pin $data_inputs
set_input_delay  -clock clk -min $port_clock_to_output -reference_pin $port_reference_pin $data_inputs
set_output_delay -clock clk -max $port_max_delay -reference_pin $port_reference_pin [all_outputs]
set_output_delay -clock clk -min [expr {-$port_hold_time}] -reference_pin $port_reference_pin [all_outputs]

# =============================================================================
# Port drive and load
# =============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
