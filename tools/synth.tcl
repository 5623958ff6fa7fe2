# Whole-design synthesis

set top       $::env(SYNTH_TOP)
set file_list $::env(SYNTH_FILE_LIST)
set sdc       $::env(SYNTH_SDC)
set out_dir   $::env(SYNTH_OUT)
set libs      $::env(SYNTH_LIBS)

# Expand a file list, nested lists included
proc read_file_list {path} {
  set files {}
  set incdirs {}
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match "+incdir+*" $word]} {
      lappend incdirs {*}[lrange [split [string range $word 8 end] "+"] 0 end]
    } elseif {$word eq "-I"} {
      incr i
      lappend incdirs [lindex $words $i]
    } elseif {$word eq "-f" || $word eq "-F"} {
      incr i
      lassign [read_file_list [lindex $words $i]] nested_files nested_incdirs
      lappend files {*}$nested_files
      lappend incdirs {*}$nested_incdirs
    } elseif {$word ne ""} {
      lappend files $word
    }
  }
  return [list $files $incdirs]
}

puts "synth: $top from $file_list"
file mkdir $out_dir
set_thread_count $::env(SYNTH_THREADS)

# Libraries, standard cells first
foreach lib $libs {
  puts "synth: reading [file tail $lib]"
  read_liberty $lib
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Design and constraints
lassign [read_file_list $file_list] files incdirs
set options [list -top $top -include rtl]
foreach dir [lsort -unique $incdirs] {
  lappend options -include $dir
}
read_rtl {*}$options {*}$files
set_design_rules -same_polarity
set_reset_inputs rst_ni
link_design $top
read_sdc $sdc

# Build and report
synthesize -effort medium
report_results
report_design_area
report_worst_slack -max -digits 1
report_checks -path_count 5 -format end
write_verilog $out_dir/$top.v
puts "synth: netlist in $out_dir/$top.v"
