# =============================================================================
# constraints.sdc : block and unit timing constraints for ASAP7
# =============================================================================

# Times in picoseconds and loads in femtofarads, the ASAP7 library units

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period 2220
set clock_port   i_clk

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# The same budget serves the block ports and every unit boundary. A path
# between two units gets 60% of the period on each side at unit level, and
# the whole path is checked in the block netlist. Every port must also hold
# its value for 20 ps after the clock, which any flop output meets because
# the fastest clock-to-output at the fast corner is about 34 ps.
set input_delay_max  [expr {0.4 * $clock_period}]
set input_delay_min  20
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min -20

set data_inputs [all_inputs -no_clocks]

# Port delays are taken from the clock at one register of the design, because
# the unit on the other side of a port sits on the same clock tree. Taken from
# the ideal clock instead, every input of a unit shows the unit's whole
# insertion delay as a hold violation once the tree is built. The register is
# the first clock pin by name, so every stage of the flow picks the same one.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]

set_input_delay  -clock core_clock -max $input_delay_max  {*}$reference $data_inputs
set_input_delay  -clock core_clock -min $input_delay_min  {*}$reference $data_inputs
set_output_delay -clock core_clock -max $output_delay_max {*}$reference [all_outputs]
set_output_delay -clock core_clock -min $output_delay_min {*}$reference [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load         4 [all_outputs]
