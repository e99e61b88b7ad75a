# ARGUMENTS
set top ""
set out_dir ""
set sdc_file ""
set threads 1
set goal balanced
set effort 2
set libraries {}
set lef_files {}
set dont_use {}
set sources {}
set includes {}
set parameters {}
set resets {}
set lists {}
set stages_dir ""
set aim ""

set index 0
while {$index < [llength $argv]} {
  set word [lindex $argv $index]
  set value [lindex $argv [expr {$index + 1}]]
  switch -- $word {
    -top      { set top $value; incr index }
    -out      { set out_dir $value; incr index }
    -sdc      { set sdc_file $value; incr index }
    -threads  { set threads $value; incr index }
    -goal     { set goal $value; incr index }
    -effort   { set effort $value; incr index }
    -lib      { lappend libraries $value; incr index }
    -lef      { lappend lef_files $value; incr index }
    -dont_use { lappend dont_use $value; incr index }
    -f        { lappend lists $value; incr index }
    -reset    { lappend resets $value; incr index }
    -stages   { set stages_dir $value; incr index }
    -aim      { set aim $value; incr index }
    default   { lappend sources $word }
  }
  incr index
}

set usage "usage: gatesyn tools/synth.tcl -top NAME -out FOLDER -sdc FILE -lib FILE.. \
  \[-lef FILE..\] \[-dont_use CELL..\] \[-reset PORT\] \[-goal GOAL\] \[-effort N\] \[-threads N\] \
  \[-stages FOLDER\] \[-aim SHARE\] \[-f LIST..\] \[FILE..\]"
foreach {name value} [list -top $top -out $out_dir -sdc $sdc_file] {
  if {$value eq ""} {
    puts stderr "synth.tcl: $name is missing"
    puts stderr $usage
    exit 2
  }
}
if {[llength $libraries] == 0} {
  puts stderr "synth.tcl: no Liberty file given"
  exit 2
}

# FILE LISTS
# Reads the words of a .f list as the simulators do: -f nests, +incdir+ adds
# a folder, -G sets a parameter of the top, and // or # starts a comment.
proc read_list {path} {
  global sources includes parameters
  if {![file readable $path]} {
    puts stderr "synth.tcl: cannot read file list $path"
    exit 2
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words $word
    }
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_list [lindex $words $index]
    } elseif {[string match {+incdir+*} $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } elseif {[string match {-G*} $word]} {
      lappend parameters [string range $word 2 end]
    } else {
      lappend sources $word
    }
  }
}

foreach list $lists {
  read_list $list
}

# LIBRARIES
# The standard cells must come before the macros, because the first Liberty
# file sets the time unit of the run and of the constraints.
set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}
if {[llength $lef_files] > 0} {
  read_lef {*}$lef_files
}
if {[llength $dont_use] > 0} {
  set_dont_use -quiet $dont_use
}

# DESIGN
set_design_rules -same_polarity -no_loops
if {[llength $resets] > 0} {
  set_reset_inputs $resets
}
set rtl_options [list -top $top]
foreach folder $includes {
  lappend rtl_options -include $folder
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options $sources

read_sdc $sdc_file

# A share below 1 keeps that much of the period free of every path by the
# layout estimate, which is then timed against the full period.
if {$aim ne ""} {
  set_layout_estimate -figures [list aim $aim]
  puts "Note: \[DSC-AIM\] aim $aim"
}

# The stages guide the equivalence check and leave the netlist as it is.
set synth_options [list -goal $goal -effort $effort]
if {$stages_dir ne ""} {
  lappend synth_options -stages $stages_dir
}
synthesize {*}$synth_options

# RESULTS
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_count 3 -digits 1 > $out_dir/timing.rpt
report_checks -path_count 50 -format end -digits 1 > $out_dir/endpoints.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_check_types -digits 1 > $out_dir/drv.rpt
