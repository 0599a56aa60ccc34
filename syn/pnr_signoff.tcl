# Sourced by the flow after the final extraction. Writes the figures that
# pnr_report.sh checks, and the paths between clocks for reading.
set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set crossing_file [file join $::env(REPORTS_DIR) 6_crossings.rpt]
set out [open $signoff_file w]

puts $out "design [current_design]"

# size, fill, decap and tap cells left out
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if {[has_signal_pins [$inst getMaster]]} {
    incr cells
  }
}
puts $out "cells $cells"
puts $out [format "area %.1f" [expr {[rsz::design_area] * 1e12}]]
puts $out [format "utilization %.1f" [expr {[rsz::utilization] * 100.0}]]

# routing
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# worst slack of each clock at each corner, recovery and removal included
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set check [expr {$delay eq "max" ? "setup" : "hold"}]
    set worst [dict create]
    foreach path_end [find_timing_paths -path_delay $delay -scenes $corner \
                        -group_path_count 1000000 -endpoint_path_count 1] {
      set target [$path_end target_clk]
      if {$target eq "NULL"} {
        continue
      }
      set name [get_name $target]
      set slack [$path_end slack]
      if {![dict exists $worst $name] || $slack < [dict get $worst $name]} {
        dict set worst $name $slack
      }
    }
    foreach clock [all_clocks] {
      set name [get_name $clock]
      if {[dict exists $worst $name]} {
        puts $out [format "slack %s %s %s %.3f" $corner $check $name \
                     [expr {[dict get $worst $name] * 1e9}]]
      } else {
        puts $out "slack $corner $check $name none"
      }
    }
  }
}

# sampler taps and SFD capture
source [file join [file dirname [info script]] tap_figures.tcl]
tap_figures $out $::env(CORNERS)
close $out

# paths between clocks
close [open $crossing_file w]
foreach corner $::env(CORNERS) {
  foreach from_clock [all_clocks] {
    foreach to_clock [all_clocks] {
      if {$from_clock ne $to_clock} {
        set header "[get_name $from_clock] to [get_name $to_clock], $corner corner"
        set channel [open $crossing_file a]
        puts $channel "\n$header"
        close $channel
        report_checks -from $from_clock -to $to_clock -path_delay min_max \
          -scenes $corner -group_path_count 1000 -endpoint_path_count 1 \
          -format end >> $crossing_file
        report_checks -from $from_clock -to $to_clock -path_delay min_max \
          -scenes $corner -group_path_count 2 -fields {fanout} >> $crossing_file
      }
    }
  }
}

# sampler taps and SFD capture in full
set tap_pins [concat {*}[dict values [tap_flops]]]
if {[llength $tap_pins]} {
  foreach corner $::env(CORNERS) {
    set channel [open $crossing_file a]
    puts $channel "\nsampler taps and SFD capture, $corner corner"
    close $channel
    report_checks -to $tap_pins -path_delay min_max -scenes $corner \
      -group_path_count 1000 -endpoint_path_count 1 -fields {fanout} >> $crossing_file
  }
}
