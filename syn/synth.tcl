# =============================================================================
# synth.tcl : Yosys synthesis to ASAP7 RVT cells and fakeram macros
# =============================================================================

yosys -import

set top       $::env(SYN_TOP)
set file_list $::env(SYN_FILE_LIST)
set out_dir   $::env(SYN_OUT_DIR)
set syn_dir   [file dirname [file normalize [info script]]]
set platform  $::env(FLOW_HOME)/platforms/asap7
set lib_dir   $platform/lib/NLDM

# -----------------------------------------------------------------------------
# Libraries (slow corner)
# -----------------------------------------------------------------------------

set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set flop_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

set stubs      [lsort [glob $syn_dir/fake*.v]]
set macros     {}
set macro_libs {}
foreach stub $stubs {
  set macro [file rootname [file tail $stub]]
  lappend macros $macro
  lappend macro_libs $lib_dir/$macro.lib
}

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# The hierarchy is kept, so abc maps one module at a time and every unit
# gets its own report.
set slang_args [list -D SYNTHESIS -D TH_ASAP7_MACROS --keep-hierarchy \
  --ignore-assertions --compat=vcs --top $top -f $file_list {*}$stubs]
foreach macro $macros {
  lappend slang_args --blackboxed-module $macro
}

# Optional top-level parameter overrides, for one unit at a reduced size
if {[info exists ::env(SYN_PARAMS)]} {
  lappend slang_args {*}$::env(SYN_PARAMS)
}
read_slang {*}$slang_args

# Initial values are dropped, as no ASAP7 flop can hold one
setattr -unset init
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------

synth -top $top -run :fine

# Arrays left to flops are listed with their bits, rows and width, since the
# place-and-route flow refuses any memory over 4,096 bits.
set report [open $out_dir/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set split  [string first / $path]
  set module [string range $path 0 [expr {$split - 1}]]
  set cell   [string range $path [expr {$split + 1}] end]
  set width  [rtlil::get_param -uint $module $cell WIDTH]
  set rows   [rtlil::get_param -uint $module $cell SIZE]
  puts $report [format "%8d %6d %5d  %s" [expr {$width * $rows}] $rows $width $path]
}
close $report

synth -top $top -run fine: -noabc
chformal -remove
delete t:\$print
opt -purge

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------

techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $flop_lib {*}$dont_use
opt

set abc_libs {}
foreach lib $cell_libs {
  lappend abc_libs -liberty $lib
}
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc {*}$abc_libs {*}$dont_use -constr $out_dir/abc.constr -D 2220

setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------

set stat_libs {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -q -o $out_dir/check.txt check -mapped
tee -q -o $out_dir/stat.txt stat -top $top {*}$stat_libs
tee -q -o $out_dir/stat.json stat -json -top $top {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
