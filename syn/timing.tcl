# =============================================================================
# timing.tcl : pre-placement timing estimate with OpenSTA
# =============================================================================

set top      $::env(SYN_TOP)
set out_dir  $::env(SYN_OUT_DIR)
set syn_dir  [file dirname [file normalize [info script]]]
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# The platform libraries carry timing groups on output pins, which OpenSTA
# ignores with a warning per group.
suppress_msg 1212

# -----------------------------------------------------------------------------
# Libraries (slow corner) and netlist
# -----------------------------------------------------------------------------

foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
foreach stub [lsort [glob $syn_dir/fake*.v]] {
  read_liberty $lib_dir/[file rootname [file tail $stub]].lib
}

read_verilog $out_dir/$top.v
link_design $top
read_sdc $syn_dir/constraints.sdc

# Each reset copy of th_reset_pipe drives every flop of its unit, a net with
# no buffer tree before placement, so the paths from a copy into the flops of
# its unit are left out of this estimate. The unit's own layout times them
# from its i_rst_n port at the 40% input budget. The reset port, the port
# register, the copies and the output gate are timed here.
set_false_path -through [get_pins -hierarchical u_reset_pipe/o_rst_n*] -to [all_registers]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

puts "Pre-placement estimate: slow corner, no wire load, ideal clock, unit reset nets excluded"
puts ""
report_wns -digits 1
report_tns -digits 1
puts ""
puts "Worst endpoints"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1
puts ""
puts "Worst path"
report_checks -path_delay max -fields {fanout cap slew} -digits 1
# The port budgets of constraints.sdc, seen from this netlist's own ports
puts ""
puts "Worst path from an input port"
report_checks -path_delay max -from [all_inputs -no_clocks] -fields {fanout} -digits 1
puts ""
puts "Worst path to an output port"
report_checks -path_delay max -to [all_outputs] -fields {fanout} -digits 1
puts ""
puts "Worst path per unit"
set endpoints [dict create]
foreach pin [get_pins -hierarchical */D] {
  if {[regexp {^((u_home/)?u_[a-z_]+)/} [get_full_name $pin] -> unit]
      && $unit ne "u_home"} {
    dict lappend endpoints $unit $pin
  }
}
foreach unit [lsort [dict keys $endpoints]] {
  puts ""
  puts "Unit $unit"
  report_checks -path_delay max -to [dict get $endpoints $unit] -fields {fanout} -digits 1
}
