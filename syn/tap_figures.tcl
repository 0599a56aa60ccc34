# Sourced by sta.tcl and pnr_signoff.tcl. Writes the figures that
# tap_check.sh checks, in ns:
#   tap CORNER CHANNEL PORT DATA CLOCK  rising edge from the port to the
#                                       sampler flop, helper clock latency
#   sfd CORNER late|early FIGURE        rx launch latency plus data delay minus
#                                       ref capture latency, plus the setup
#                                       time (late) or minus the hold time
#                                       (early), worst over the capture flops
# A sampler flop or SFD capture flop without a timed path gives "none". The
# arrival is taken from the path itself, which keeps the launch clock latency
# also where a bound leaves it out.

# sampler and SFD capture data pins by tap (ref, rx, ext, sfd)
proc tap_flops {} {
  set flops [dict create]
  foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    foreach {tap pattern} {
      ref *u_ref_chan/u_sampler/sample_r*/D
      rx *u_rx_chan/u_sampler/sample_r*/D
      ext *u_ext_chan/u_sampler/sample_r*/D
      sfd *u_sfd_sync/u_rise_sync/sync_meta_r*/D
      sfd *u_sfd_sync/fall_meta_r*/D
    } {
      if {[string match $pattern $name]} {
        dict lappend flops $tap $pin
      }
    }
  }
  return $flops
}

proc tap_figures {channel corners} {
  set flops [tap_flops]

  foreach corner $corners {
    # sampler taps
    foreach tap {ref rx ext} {
      if {![dict exists $flops $tap]} {
        continue
      }
      set path_end [lindex [find_timing_paths -rise_to [dict get $flops $tap] \
                              -path_delay max -scenes $corner \
                              -group_path_count 1 -endpoint_path_count 1] 0]
      if {$path_end eq "" || ![$path_end is_path_delay]} {
        puts $channel "tap $corner $tap none"
        continue
      }
      set port [get_full_name [get_property $path_end startpoint]]
      puts $channel [format "tap %s %s %s %.3f %.3f" $corner $tap $port \
                       [expr {[[$path_end path] arrival] * 1e9}] \
                       [expr {[$path_end target_clk_delay] * 1e9}]]
    }

    # SFD count capture
    if {![dict exists $flops sfd]} {
      continue
    }
    foreach delay {max min} side {late early} {
      set worst {}
      foreach path_end [find_timing_paths -to [dict get $flops sfd] \
                          -path_delay $delay -scenes $corner \
                          -group_path_count 1000 -endpoint_path_count 1] {
        if {![$path_end is_path_delay]} {
          continue
        }
        set figure [expr {[[$path_end path] arrival] - [$path_end target_clk_delay]}]
        if {$delay eq "max"} {
          set figure [expr {$figure + [$path_end margin]}]
          if {$worst eq "" || $figure > $worst} {
            set worst $figure
          }
        } else {
          set figure [expr {$figure - [$path_end margin]}]
          if {$worst eq "" || $figure < $worst} {
            set worst $figure
          }
        }
      }
      if {$worst eq ""} {
        puts $channel "sfd $corner $side none"
      } else {
        puts $channel [format "sfd %s %s %.3f" $corner $side [expr {$worst * 1e9}]]
      }
    }
  }
}
