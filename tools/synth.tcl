# Synthesis of one build or unit with gatesyn at the slow corner, and its
# setup timing reports. Settings come from the environment (tools/synth.mk).

proc setting {name {default ""}} {
    if {[info exists ::env($name)] && $::env($name) ne ""} {
        return $::env($name)
    }
    if {$default eq ""} {
        error "synth.tcl: $name is not set"
    }
    return $default
}

# FILE LISTS
# Only the forms that the project's lists use: +incdir+, -f, comments and
# file names.
proc read_file_list {list_file} {
    set channel [open $list_file r]
    set lines [split [read $channel] "\n"]
    close $channel
    foreach line $lines {
        set line [string trim [regsub {//.*$} $line ""]]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^\+incdir\+(.+)$} $line -> folder]} {
            lappend ::include_dirs [string trimright $folder +]
        } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
            read_file_list $nested
        } else {
            lappend ::source_files $line
        }
    }
}

set top        [setting SYNTH_TOP]
set out_dir    [setting SYNTH_OUT]
set threads    [setting SYNTH_THREADS 1]
set path_count [setting SYNTH_PATHS 30]

set include_dirs {}
set source_files {}
foreach list_file [setting SYNTH_FILE_LISTS] {
    read_file_list $list_file
}
file mkdir $out_dir
set_thread_count $threads

# LIBRARIES
# The standard cells come first, because the first file sets the units
# (ps, fF); the macros are in ns and pF.
foreach library [setting SYNTH_LIBS] {
    read_liberty $library
}
set_dont_use -quiet [setting SYNTH_DONT_USE]

# DESIGN
set read_options [list -top $top]
foreach folder $include_dirs {
    lappend read_options -include $folder
}
foreach define [setting SYNTH_DEFINES none] {
    if {$define ne "none"} {
        lappend read_options -define $define
    }
}
foreach parameter [setting SYNTH_PARAMS none] {
    if {$parameter ne "none"} {
        lappend read_options -parameter $parameter
    }
}
read_rtl {*}$read_options $source_files

# Registers must keep the polarity of the RTL, or the equivalence check
# cannot pair them.
set_design_rules -same_polarity
set_reset_inputs [setting SYNTH_RESET rst]
set_memory_limit [setting SYNTH_MEMORY_BITS 4096]
link_design $top
read_sdc [setting SYNTH_SDC]

# The inner stages guide the equivalence check of the layout.
set synth_options [list -effort [setting SYNTH_EFFORT medium]]
if {[setting SYNTH_STAGES none] ne "none"} {
    lappend synth_options -stages [setting SYNTH_STAGES]
}
synthesize {*}$synth_options
write_netlist $out_dir/$top.v

# REPORTS
# The slacks are taken at the period of the SDC, also where the clock is
# missed by far and synthesis aims at a longer one.
puts "== cells"
report_cell_usage -flat
puts "== memories"
report_memories
puts "== wns"
report_wns -as_given
puts "== tns"
report_tns -as_given
puts "== worst"
report_worst_slack -as_given
puts "== endpoints"
report_checks -path_count 1000000 -slack_max 0 -format end -as_given
puts "== paths"
report_checks -path_count $path_count -as_given
# The worst path into and out of the cells named by SYNTH_FOCUS, a glob of
# instance names (u_tsc.u_buffer.*), when it is set.
set focus [setting SYNTH_FOCUS none]
if {$focus ne "none"} {
    puts "== focus_to"
    report_checks -path_count 1 -to [get_cells -hierarchical $focus] -as_given
    puts "== focus_from"
    report_checks -path_count 1 -from [get_cells -hierarchical $focus] -as_given
}
puts "== estimate"
report_estimate -path_count 10
puts "== end"
