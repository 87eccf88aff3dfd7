proc fail {text} {
  puts stderr "synth: $text"
  exit 1
}

if {[llength $argv] < 2} {
  fail "usage: gatesyn tools/synth.tcl TOP OUT_DIR \[NAME=VALUE ..\]"
}
set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set parameters [lrange $argv 2 end]

proc setting {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set file_list [setting FILE_LIST rtl/bslc_skewed.f]
set sdc_file [setting SDC_FILE syn/constraints/bslc.sdc]
set threads [setting THREADS 4]
set equiv_dir [setting EQUIV_DIR ""]
set keep_units [setting KEEP_UNITS ""]
if {![info exists ::env(FLOW_HOME)]} {
  fail "FLOW_HOME is not set"
}
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
file mkdir $out_dir

# SLOW CORNER LIBERTY
# The standard cells are read first because the first library sets the time
# unit (ps). The macro libraries state theirs in ns and are converted.
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend cell_libs [file join $lib_dir asap7sc7p5t_$group]
}
foreach model [lsort [glob -nocomplain syn/macros/*.v]] {
  lappend cell_libs [file join $lib_dir [file rootname [file tail $model]].lib]
}
foreach lib $cell_libs {
  if {![file exists $lib]} {
    fail "missing Liberty file $lib"
  }
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs

# SOURCES
if {![file exists $file_list]} {
  fail "missing file list $file_list"
}
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
    foreach folder [split [string trimright $folders +] +] {
      read_rtl -include $folder
    }
  } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
    foreach name [split [string trimright $names +] +] {
      read_rtl -define $name
    }
  } else {
    lappend sources $line
  }
}
close $list_channel

foreach parameter $parameters {
  read_rtl -parameter $parameter
}
read_rtl -top $top $sources

# UNITS
# Each unit of KEEP_UNITS stays a module with the ports of its text, built
# where it stands, so that the equivalence check can take the design unit by
# unit. The elaborated design with the same modules is the source of the unit
# references.
if {$keep_units ne ""} {
  set_keep_hierarchy -in_place {*}$keep_units
}

# SETTINGS
# Registers keep their polarity so that the equivalence check can pair them.
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $sdc_file

# The stages guide the equivalence checker and leave the netlist as it is.
if {$equiv_dir ne ""} {
  file mkdir $equiv_dir
  if {$keep_units ne ""} {
    write_elaborated_rtl -keep_hier [file join $equiv_dir elaborated.v]
  }
  synthesize -stages [file join $equiv_dir stages]
} else {
  synthesize
}

# RESULTS
write_netlist [file join $out_dir $top.v]
report_results > [file join $out_dir results.txt]
report_cell_usage > [file join $out_dir cells.txt]
report_estimate -path_count 4 > [file join $out_dir estimate.txt]
report_checks -path_count 400 -format end > [file join $out_dir timing_ends.txt]
report_checks -path_count 10 > [file join $out_dir timing.txt]
if {$equiv_dir ne ""} {
  write_reference -findings [file join $equiv_dir ref.findings] [file join $equiv_dir ref.v]
}
report_results
