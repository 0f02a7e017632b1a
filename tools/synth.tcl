# Synthesis at the slow corner, and timing of its netlist at the fast corner

# OpenSTA passes no words to a script, so it takes them from the environment
set words [expr {[info exists ::env(SYNTH_WORDS)] ? $::env(SYNTH_WORDS) : $argv}]
lassign $words mode out top sdc libs lefs
set rest [lrange $words 6 end]

proc fail {text} {
  puts stderr "synth.tcl: $text"
  exit 1
}

# Number after a label in a report file, or a failure
proc report_value {file label} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  if {![regexp -line "^$label\\s+(-?\[0-9.eE+-\]+)\\s*$" $text -> value]} {
    fail "no '$label' in $file"
  }
  return $value
}

# Sources, include folders and defines of a file list, nested lists by -F
proc read_file_list {list {skip_missing 0}} {
  set folder [file dirname $list]
  set channel [open $list r]
  set lines [split [read $channel] "\n"]
  close $channel
  set sources {}
  set options {}
  foreach line $lines {
    set word [string trim $line]
    if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $word -> path]} {
      lappend options -include [file join $folder [string trimright $path +]]
    } elseif {[regexp {^\+define\+(.*)$} $word -> name]} {
      lappend options -define [string trimright $name +]
    } elseif {[regexp {^-[Ff]\s+(.*)$} $word -> path]} {
      lassign [read_file_list [file join $folder $path] $skip_missing] inner_sources inner_options
      lappend sources {*}$inner_sources
      lappend options {*}$inner_options
    } else {
      set path [file join $folder $word]
      if {[file exists $path] || !$skip_missing} {
        lappend sources $path
      } else {
        puts stderr "synth.tcl: $path is not written yet, left out"
      }
    }
  }
  return [list $sources $options]
}

# Resets are unbuffered before placement, so only data pins are timed. The layout times the
# reset pins once the reset tree is built.
proc time_data_pins_only {} {
  set pins [all_registers -async_pins]
  if {[llength $pins] > 0} {
    set_false_path -to $pins
  }
}

proc write_figures {file figures} {
  set channel [open $file w]
  foreach {key value} $figures {
    puts $channel "$key $value"
  }
  close $channel
}

if {$mode in {synth layout}} {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
  read_lef $lefs
  set_thread_count 8

  # A unit alone is read from the list with the files still missing left out. The layout
  # netlist takes several lists, such as the reduced sizes ahead of a build.
  if {$mode eq "synth"} {
    lassign $rest file_list skip_missing
    lassign [read_file_list $file_list [expr {$skip_missing eq "unit"}]] sources options
  } else {
    set sources {}
    set options {}
    foreach file_list $rest {
      lassign [read_file_list $file_list] list_sources list_options
      lappend sources {*}$list_sources
      lappend options {*}$list_options
    }
  }
  read_rtl -top $top {*}$options {*}$sources

  set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
  set_design_rules -same_polarity
  read_sdc $sdc

  # A late derate of 5% on paths between registers leaves room for what layout loses. Nets
  # that feed four or more data pins get their buffers here, because the reports time the
  # netlist as it stands and a macro pin bus left to layout showed up as a 1.1 ns miss.
  # Synthesis aims at 88% of the period and builds every buffer tree itself (hand_over 0).
  # At the default aim it traded every ps it found spare for area, and in a design of this
  # size it built the trees of wide nets from single small cells for placement to rebuild,
  # with slews past the library's limit. The reports time the netlist as it stands, so both
  # left the full-size design without margin.
  set_layout_estimate -figures {derate 0.05 pin_trees 4 aim 0.88 hand_over 0}

  # The layout netlist keeps its stage records, which the equivalence check reads as hints
  if {$mode eq "layout"} {
    synthesize -effort high -stages $out/stages
  } else {
    synthesize -effort high
  }
  write_netlist $out/netlist.v
  time_data_pins_only

  report_results > $out/slow_results.txt
  report_estimate > $out/slow_estimate.txt
  report_checks -path_count 50 > $out/slow_paths.txt
  report_checks -path_count 500 -format end > $out/slow_ends.txt
  report_cell_usage > $out/cells.txt
  report_memories > $out/memories.txt

  set macros [llength [get_cells -quiet -filter "ref_name == fakeregfile_128x64" *]]
  write_figures $out/slow.txt [list \
    setup_slack_slow_ps [report_value $out/slow_results.txt "worst slack"] \
    cells [report_value $out/slow_results.txt cells] \
    flops [report_value $out/slow_results.txt registers] \
    macros $macros \
    area_um2 [report_value $out/slow_results.txt area]]
} elseif {$mode eq "retime"} {
  read_liberty $libs
  read_lef $lefs
  read_rtl -top $top [lindex $rest 0]
  link_design -as_written
  read_sdc $sdc
  time_data_pins_only

  report_results > $out/fast_results.txt
  report_checks -path_count 50 > $out/fast_paths.txt
  write_figures $out/fast.txt [list \
    setup_slack_fast_ps [report_value $out/fast_results.txt "worst slack"]]
} elseif {$mode eq "hold"} {
  # OpenSTA runs this part, as synthesis times setup alone. Wires count as pin loads only,
  # which makes hold paths faster, never slower.
  foreach library $libs {
    read_liberty $library
  }
  read_verilog [lindex $rest 0]
  link_design $top
  read_sdc $sdc
  time_data_pins_only

  report_checks -path_delay min -group_path_count 50 -digits 1 > $out/hold_paths.txt
  report_checks -path_delay min -group_path_count 500 -format end -digits 1 > $out/hold_ends.txt
  set slack [sta::worst_slack -min]
  if {![string is double -strict $slack] || abs($slack) > 1e20} {
    fail "no hold path is timed"
  }
  write_figures $out/hold.txt [list hold_slack_fast_ps [format %.1f $slack]]
} else {
  fail "unknown mode '$mode'"
}
