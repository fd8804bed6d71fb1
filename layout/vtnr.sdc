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
# wires to the block. The minimum delays are 0, so hold is checked as if the
# far flip-flop sat at the port with no clock skew.
set port_max_delay [expr {0.40 * $clock_period}]
set port_min_delay 0.0

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]

set_input_delay  -clock clk -max $port_max_delay $data_inputs
set_input_delay  -clock clk -min $port_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $port_min_delay [all_outputs]

# =============================================================================
# Port drive and load
# =============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
