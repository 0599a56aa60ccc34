define_corners slow fast
foreach lib $::env(SLOW_LIB_FILES) {
  read_liberty -corner slow $lib
}
foreach lib $::env(FAST_LIB_FILES) {
  read_liberty -corner fast $lib
}

read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# Only data pins and outputs are timed. The reset trees are not buffered
# before placement, so recovery and removal checks, and data paths that start
# at a reset synchronizer, wait for the layout.
set async_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_pins [get_full_name $pin] 1
}
set clock_pins [dict create]
foreach pin [all_registers -clock_pins] {
  dict set clock_pins [get_full_name $pin] 1
}
set reset_sources {}
foreach pin [get_fanin -to [all_registers -async_pins] -flat -startpoints_only] {
  if {[dict exists $clock_pins [get_full_name $pin]]} {
    lappend reset_sources {*}[get_cells -of_objects $pin]
  }
}
if {[llength $reset_sources]} {
  set_false_path -from $reset_sources
}
puts "reset sources [llength $reset_sources]"

set endpoints [all_outputs]
foreach pin [all_registers -data_pins] {
  if {![dict exists $async_pins [get_full_name $pin]]} {
    lappend endpoints $pin
  }
}

foreach corner {slow fast} {
  foreach delay {max min} {
    set check [expr {$delay eq "max" ? "setup" : "hold"}]
    set worst [dict create]
    foreach path_end [find_timing_paths -path_delay $delay -scenes $corner -to $endpoints \
                        -group_path_count 1000000 -endpoint_path_count 1] {
      set target [$path_end target_clk]
      if {$target eq "NULL"} {
        continue
      }
      set name [get_name $target]
      set slack [$path_end slack]
      set kind [expr {[$path_end is_path_delay] ? "crossing" : "clock"}]
      foreach key [list "slack $name" "$kind $name"] {
        if {![dict exists $worst $key] || $slack < [dict get $worst $key]} {
          dict set worst $key $slack
        }
      }
    }

    # worst of all paths, then of the paths timed by their clock alone and of
    # the crossings with a max or min delay
    foreach kind {slack clock crossing} {
      foreach clock [all_clocks] {
        set key "$kind [get_name $clock]"
        set name [get_name $clock]
        if {[dict exists $worst $key]} {
          puts [format "%s %s %s %s %.3f" $kind $corner $check $name \
                  [expr {[dict get $worst $key] * 1e9}]]
        } else {
          puts "$kind $corner $check $name none"
        }
      }
    }
  }
}

# sampler taps and SFD capture; before clock-tree synthesis the clocks are
# ideal, so a tap fed by a clock input reads zero
source [file join [file dirname [info script]] tap_figures.tcl]
tap_figures stdout {slow fast}
set tap_pins [concat {*}[dict values [tap_flops]]]
close [open $::env(SYN_REPORT_DIR)/taps.rpt w]
if {[llength $tap_pins]} {
  foreach corner {slow fast} {
    report_checks -to $tap_pins -path_delay min_max -scenes $corner -group_path_count 1000 \
      -endpoint_path_count 1 -format end >> $::env(SYN_REPORT_DIR)/taps.rpt
  }
}

# worst paths in full, for the long-path list
report_checks -path_delay max -scenes slow -to $endpoints -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout} -digits 3 > $::env(SYN_REPORT_DIR)/setup_slow.rpt
report_checks -path_delay min -scenes fast -to $endpoints -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout} -digits 3 > $::env(SYN_REPORT_DIR)/hold_fast.rpt
