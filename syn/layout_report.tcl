# Sign-off figures of one unit, in sections that the summary script reads.
set ::skd_report [open $::env(REPORTS_DIR)/skd_layout.rpt w]

proc section {name} {
    puts $::skd_report "== $name"
}

# CELLS AND AREA
# Fill, decap and tap cells are left out of the count and the area, and
# macros are in both.
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set physical_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master isEndCap]
        || [string match "TAPCELL*" [$master getName]]
        || [string match "DECAP*" [$master getName]]} {
        incr physical_count
        continue
    }
    incr cell_count
    if {[$master isBlock]} {
        incr macro_count
    }
    set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]

section cells
puts $::skd_report "cells $cell_count"
puts $::skd_report "macros $macro_count"
puts $::skd_report "physical $physical_count"

section area
puts $::skd_report [format "area %.1f" [expr {$cell_area / $microns / $microns}]]
puts $::skd_report [format "core %.1f" [expr {$core_area / $microns / $microns}]]
puts $::skd_report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]

# TIMING
foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
        section "$check $corner"
        puts $::skd_report "wns [worst_slack -$delay -corner $corner]"
        puts $::skd_report "tns [total_negative_slack -$delay -corner $corner]"
    }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted {}
foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
        lappend unrouted [$net getName]
    }
}
section unrouted
puts $::skd_report "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
    puts $::skd_report "net $name"
}

section end
close $::skd_report
