# ============================================================================
# synth.tcl : gatesyn synthesis of one design unit
# ============================================================================

set top      ""
set sdc      ""
set out_dir  ""
set libs     {}
set dont_use {}
set defines  {}
set includes {}
set sources  {}
set threads  1

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------

set words $argv
while {[llength $words]} {
  set words [lassign $words word]
  switch -glob -- $word {
    -top      { set words [lassign $words top] }
    -sdc      { set words [lassign $words sdc] }
    -out      { set words [lassign $words out_dir] }
    -lib      { set words [lassign $words value]; lappend libs $value }
    -dont_use { set words [lassign $words value]; lappend dont_use $value }
    -threads  { set words [lassign $words threads] }
    -D?*      { lappend defines [string range $word 2 end] }
    -I?*      { lappend includes [string range $word 2 end] }
    +incdir+* { lappend includes {*}[lsearch -all -inline -not [split [string range $word 8 end] +] {}] }
    default   { lappend sources $word }
  }
}

if {$top eq "" || $sdc eq "" || $out_dir eq "" || ![llength $libs] || ![llength $sources]} {
  puts stderr "synth.tcl: -top, -sdc, -out, -lib and sources are required"
  exit 2
}

file mkdir $out_dir
set_thread_count $threads

# A failed run must not leave an older netlist behind
file delete -force $out_dir/netlist.v

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------

# The first library sets the time unit, so the cells must come before the
# macros, whose Liberty files are in nanoseconds.
foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options {*}$sources

# Registers keep their polarity so that the equivalence check can pair them
set_design_rules -same_polarity

read_sdc $sdc

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

file delete -force $out_dir/stages
synthesize -stages $out_dir/stages

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

write_reference -findings $out_dir/reference.findings $out_dir/reference.v
write_netlist $out_dir/netlist.v

report_results                                   > $out_dir/results.txt
report_cell_usage                                > $out_dir/cells.txt
report_estimate                                  > $out_dir/estimate.txt
report_checks -path_count 10 -format end         > $out_dir/endpoints.txt
report_checks -group_path_count 3                > $out_dir/paths.txt
report_check_types -violators                    > $out_dir/design_rules.txt
