# ============================================================================
# synth.tcl : gatesyn run for one design and its reports
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
proc setting {name {fallback "\0"}} {
  if {[info exists ::env($name)] && [string trim $::env($name)] ne ""} {
    return [string trim $::env($name)]
  }
  if {$fallback eq "\0"} {
    error "$name is not set"
  }
  return $fallback
}

set top        [setting SYNTH_TOP]
set file_list  [setting SYNTH_FILELIST]
set defines    [setting SYNTH_DEFINES {}]
set parameters [setting SYNTH_PARAMS {}]
set libraries  [setting SYNTH_LIBS]
set lefs       [setting SYNTH_LEFS {}]
set dont_use   [setting SYNTH_DONT_USE {}]
set sdc_file   [setting SYNTH_SDC]
set units      [setting SYNTH_UNITS {}]
set kept       [setting SYNTH_KEPT {}]
set reset      [setting SYNTH_RESET {}]
set threads    [setting SYNTH_THREADS 4]
set out_dir    [setting SYNTH_OUT]
set reference  [setting SYNTH_REFERENCE 0]
set path_count     10
set endpoint_count 400

file mkdir $out_dir

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Paths in a list count from the list's own folder, as for -F.
proc read_file_list {list_path} {
  set base [file dirname $list_path]
  set channel [open $list_path r]
  set text [read $channel]
  close $channel

  set result [dict create files {} includes {} defines {}]
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
        foreach folder [split [string trimright $folders +] +] {
          dict lappend result includes [file join $base $folder]
        }
      } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
        foreach name [split [string trimright $names +] +] {
          dict lappend result defines $name
        }
      } elseif {[string match -F $word] || [string match -f $word]} {
        error "$list_path: nested lists are not supported"
      } else {
        dict lappend result files [file join $base $word]
      }
    }
  }
  return $result
}

set sources [read_file_list $file_list]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# The first Liberty file sets the units, so the macros come last.
read_liberty {*}$libraries
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
if {[llength $lefs] > 0} {
  read_lef {*}$lefs
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set read_options [list -top $top]
foreach folder [dict get $sources includes] {
  lappend read_options -include $folder
}
foreach name [concat [dict get $sources defines] $defines] {
  lappend read_options -define $name
}
foreach assignment $parameters {
  lappend read_options -parameter $assignment
}
read_rtl {*}$read_options {*}[dict get $sources files]

# Registers keep the polarity of the source, so that the equivalence check
# can pair them.
set_design_rules -same_polarity

if {$reset ne ""} {
  set_reset_inputs $reset
}
if {[llength $units] > 0} {
  set_keep_hierarchy {*}$units
}

# Modules kept with the ports of their text, so that each can be proved
# alone against its RTL and its parent with the modules as black boxes.
# Nothing crosses their borders, constants included.
if {[llength $kept] > 0} {
  set_keep_hierarchy -ports {*}$kept
}
set_thread_count $threads

read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
file delete -force [file join $out_dir stages]
synthesize -stages [file join $out_dir stages]

write_netlist [file join $out_dir netlist.v]
if {$reference} {
  write_reference -findings [file join $out_dir reference.findings] \
    [file join $out_dir reference.v]
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results > [file join $out_dir results.rpt]
report_estimate -path_count 4 > [file join $out_dir estimate.rpt]
report_checks -path_count $endpoint_count -format end > [file join $out_dir endpoints.rpt]
report_checks -path_count $path_count > [file join $out_dir paths.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_memories > [file join $out_dir memories.rpt]

# Library cells that are registers or macros, so that the summary can count
# them per unit
set kinds [dict create]
foreach cell [all_registers -cells] {
  dict set kinds [get_property $cell ref_name] register
}
foreach cell [get_cells -hierarchical * -filter "is_macro==true"] {
  dict set kinds [get_property $cell ref_name] macro
}
set channel [open [file join $out_dir kinds.rpt] w]
dict for {name kind} $kinds {
  puts $channel "$kind $name"
}
close $channel
