# Synthesis of one top at the slow corner, driven by tools/synth.mk

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

set top        [setting SYNTH_TOP]
set out        [setting SYNTH_OUT]
set sdc        [setting SYNTH_SDC]
set threads    [setting SYNTH_THREADS]
set cell_libs  [setting SYNTH_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set sources    [setting SYNTH_SOURCES]

# Optional: defines of a reduced build, and a folder for the stages that
# guide the equivalence checker
proc optional {name} {
  if {[info exists ::env($name)]} {
    return [string trim $::env($name)]
  }
  return ""
}
set defines [optional SYNTH_DEFINES]
set stages  [optional SYNTH_STAGES]

# Libraries
# The standard cells come first because the first library sets the time
# unit (ps); the macros' Liberty files are in ns.
set_thread_count $threads
read_liberty -dont_use [setting SYNTH_DONT_USE] $cell_libs
read_liberty $macro_libs

# File lists
# read_rtl takes no -f, so lists are expanded here: plain paths, nested -f
# lists and +incdir+ folders, all relative to the working folder.
proc expand_list {path files_var dirs_var} {
  upvar $files_var files
  upvar $dirs_var dirs
  set handle [open $path r]
  set words [regsub -all -line {//.*$} [read $handle] ""]
  close $handle
  set next_is_list 0
  foreach word $words {
    if {$next_is_list} {
      expand_list $word files dirs
      set next_is_list 0
    } elseif {$word eq "-f"} {
      set next_is_list 1
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne "" && $dir ni $dirs} {
          lappend dirs $dir
        }
      }
    } elseif {[string match "+*" $word] || [string match "-*" $word]} {
      error "synth.tcl: $path: option $word is not handled"
    } elseif {$word ni $files} {
      lappend files $word
    }
  }
  if {$next_is_list} {
    error "synth.tcl: $path ends after -f"
  }
}

# Design
set_design_rules -same_polarity -keep_macros
set rtl_files {}
set include_dirs {}
foreach source $sources {
  if {[string match "*.f" $source]} {
    expand_list $source rtl_files include_dirs
  } elseif {$source ni $rtl_files} {
    lappend rtl_files $source
  }
}
foreach dir $include_dirs {
  read_rtl -include $dir
}
foreach define $defines {
  read_rtl -define $define
}
read_rtl -top $top {*}$rtl_files

# Reset recovery is left to layout, see the constraints.
set time_resets 0
read_sdc $sdc

if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# Reports
report_results > $out/$top.results.rpt
report_worst_slack -max -digits 1 > $out/$top.wns.rpt
report_tns -max -digits 1 > $out/$top.tns.rpt
report_checks -path_count 50 -digits 1 > $out/$top.paths.rpt

# Failing endpoints, one a line. The file is left empty where none fail,
# because the report then holds a sentence instead of endpoints.
if {[worst_slack -max] < 0} {
  report_checks -slack_max 0 -path_count 1000000 -format end -digits 1 > $out/$top.ends.rpt
} else {
  close [open $out/$top.ends.rpt w]
}

report_cell_usage -flat > $out/$top.cells.rpt
report_memories > $out/$top.memories.rpt
report_estimate -path_count 4 > $out/$top.estimate.rpt
write_netlist $out/$top.v
