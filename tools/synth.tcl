# Synthesis of one top with its reports

proc read_list {path} {
  set files {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      lappend files {*}[read_list [lindex $line 1]]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)
file mkdir $out

# Libraries, sources and constraints
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)

set sources {}
foreach list $env(SYNTH_LISTS) {
  lappend sources {*}[read_list $list]
}
set rtl_options [list -top $top -include rtl]
foreach param $env(SYNTH_PARAMS) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options [lsort -unique $sources]

# Kept units are built apart, once for each set of parameters, which keeps the
# memory of a full-size build within reach and gives each unit its own report.
if {[llength $env(SYNTH_KEEP)]} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}

# Registers keep the polarity and state machines the codes of the RTL, so
# the equivalence check can pair them. With new state codes the check of the
# results unit ended without an answer.
set_design_rules -same_polarity
set_state_encoding keep

set_thread_count $env(SYNTH_THREADS)
read_sdc $env(SYNTH_SDC)

# Build
synthesize -stages $out/stages
write_netlist $out/netlist.v

# Reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -format end > $out/endpoints.txt
report_checks -path_count 5 > $out/paths.txt

# Worst register endpoint of each kept instance
# Names in a kept instance begin with its path and a slash, and the rest of
# the design counts as the top.
set worst [dict create]
foreach pin [all_registers -data_pins] {
  set cell [file dirname [get_full_name $pin]]
  set slash [string first / $cell]
  set block [expr {$slash > 0 ? [string range $cell 0 [expr {$slash - 1}]] : $top}]
  set slack [get_property $pin slack_max]
  if {![dict exists $worst $block] || $slack < [lindex [dict get $worst $block] 1]} {
    dict set worst $block [list $pin $slack]
  }
}
set blocks [open $out/blocks.txt w]
dict for {block entry} $worst {
  lassign $entry pin slack
  puts $blocks [format "block %s worst %.1f endpoint %s" $block $slack [get_full_name $pin]]
}
close $blocks
file delete $out/block_paths.txt
dict for {block entry} $worst {
  report_checks -to [lindex $entry 0] >> $out/block_paths.txt
}

