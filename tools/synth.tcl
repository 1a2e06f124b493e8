# Full-size synthesis and timing at the ASAP7 slow corner

set build [expr {[info exists ::env(SYNTH_BUILD)] ? $::env(SYNTH_BUILD) : "large"}]
set top [expr {[info exists ::env(SYNTH_TOP)] ? $::env(SYNTH_TOP) : "bsl_top"}]
set out build/synth/$top-$build
file mkdir $out

# Read a file list, following nested lists and taking parameters
proc read_file_list {path files_var params_var} {
  upvar $files_var files
  upvar $params_var params
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      read_file_list [string trim [string range $line 3 end]] files params
    } elseif {[string match "-G*" $line]} {
      lappend params [string range $line 2 end]
    } else {
      lappend files $line
    }
  }
  close $handle
}

set files {}
set params {}
read_file_list rtl/bsl_$build.f files params

# Slow-corner cells and the register-file macros
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
read_liberty $lib_dir/fakeregfile_64x64.lib
read_liberty $lib_dir/fakeregfile_128x64.lib

set rtl_options [list -top $top -define BSL_RAM_MACROS]
foreach param $params {
  if {$top eq "bsl_top" || ![string match "NUM_CHANNELS=*" $param]} {
    lappend rtl_options -parameter $param
  }
}
read_rtl {*}$rtl_options {*}$files
set_design_rules -same_polarity
read_sdc syn/bsl_top.sdc
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 1}]

synthesize
report_results
report_checks -path_count 20 -format full > $out/timing.rpt
report_cell_usage > $out/cells.rpt
write_netlist $out/netlist.v
puts "synth: reports in $out"
