set top ""
set file_list ""
set out_dir ""
set sdcs {}
set libs {}
set dont_use {}
set blackboxes {}
set resets {}
set threads 1

# arguments
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words option value]
  switch -- $option {
    -top { set top $value }
    -f { set file_list $value }
    -out { set out_dir $value }
    -sdc { lappend sdcs $value }
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -blackbox { lappend blackboxes $value }
    -reset { lappend resets $value }
    -threads { set threads $value }
    default { error "synth.tcl: unknown option $option" }
  }
}
foreach {name value} [list -top $top -f $file_list -out $out_dir -sdc $sdcs -lib $libs] {
  if {$value eq ""} { error "synth.tcl: $name is required" }
}

# file list words: +incdir+, -y, -f and sources, with paths from the current folder
proc read_file_list {path includes_var dirs_var files_var} {
  upvar 1 $includes_var includes $dirs_var dirs $files_var files
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}$line
  }
  while {[llength $words] > 0} {
    set words [lassign $words word]
    if {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { lappend includes $dir }
      }
    } elseif {$word eq "-y"} {
      set words [lassign $words dir]
      lappend dirs $dir
    } elseif {$word eq "-f"} {
      set words [lassign $words nested]
      read_file_list $nested includes dirs files
    } else {
      lappend files $word
    }
  }
}

set includes {}
set dirs {}
set files {}
read_file_list $file_list includes dirs files
if {[llength $files] == 0} { error "synth.tcl: $file_list names no source" }

# libraries and design
read_liberty -dont_use $dont_use $libs
set read_words [list -top $top]
foreach dir $includes { lappend read_words -include $dir }
foreach dir $dirs { lappend read_words -library_dir $dir }
foreach box $blackboxes { lappend read_words -blackbox $box }
read_rtl {*}$read_words {*}$files
if {[llength $resets] > 0} { set_reset_inputs $resets }
foreach sdc $sdcs { read_sdc $sdc }
# Wide data nets get their buffer trees in synthesis rather than in layout, so that the written
# netlist carries them and its timing as a whole (synth_whole.tcl) times them as built. That
# timing takes wires by fan-out alone and ran up to 300 ps later than the layout estimate on the
# carry chains of products, so synthesis aims at 85% of the period.
set_layout_estimate -figures {pin_trees 8 aim 0.85}
set_thread_count $threads

synthesize

# reports between marker lines for the summary parser
puts "== results $top"
report_results
puts "== paths $top"
report_checks -path_count 5
puts "== estimate $top"
report_estimate
puts "== cells $top"
report_cell_usage
puts "== end $top"

file mkdir $out_dir
write_netlist $out_dir/$top.v
