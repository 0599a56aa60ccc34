# clocks
set clk_period 16.0
set dmtd_period [expr {$clk_period * 16385.0 / 16384.0}]

create_clock -name clk_ref -period $clk_period [get_ports clk_ref_i]
if {[llength [get_ports -quiet clk_rx_i]]} {
  create_clock -name clk_rx -period $clk_period [get_ports clk_rx_i]
}
if {[llength [get_ports -quiet clk_dmtd_i]]} {
  create_clock -name clk_dmtd -period $dmtd_period [get_ports clk_dmtd_i]
}

set full_design [expr {[current_design] eq "vp_top"}]

proc pins_matching {pins pattern} {
  set found {}
  foreach pin $pins {
    if {[string match $pattern [get_full_name $pin]]} {
      lappend found $pin
    }
  }
  return $found
}

# DDMTD sampler taps
# The sampler of each channel takes its clock as data from one port, the
# top-level clock or 10 MHz input in the full design and the smp_* input in a
# run of vp_dmtd. That port carries no data timed by clk_ref, so it gets no
# input delay. check_setup then lists it as missing one and its sampler flop
# as unconstrained, although the tap bounds below time the path.
set data_pins [all_registers -data_pins]
set tap_paths {}
set tap_ports {}
foreach {channel sources} {
  u_ref_chan {smp_ref_clk_i clk_ref_i}
  u_rx_chan {smp_rx_clk_i clk_rx_i}
  u_ext_chan {smp_ext_10m_i ext_10m_i}
} {
  set pins [pins_matching $data_pins *${channel}/u_sampler/sample_r*/D]
  if {![llength $pins]} {
    continue
  }
  set port {}
  foreach source $sources {
    set port [get_ports -quiet $source]
    if {[llength $port]} {
      break
    }
  }
  if {![llength $port]} {
    error "no port found for the $channel sampler"
  }
  lappend tap_paths $port $pins
  lappend tap_ports {*}$port
}

# ports
# Logic outside the core takes 30% of the period on each side. A neighbour
# flop gives at least 0.5 ns to an input, and a receiving flop needs its hold
# time plus 0.3 ns of skew between the two clock trees.
set io_max [expr {0.3 * $clk_period}]
set in_min 0.5
set out_min -0.3
set io_ports $tap_ports

proc io_input {ports clock} {
  global io_max in_min io_ports
  if {[llength $ports] && [llength [get_clocks -quiet $clock]]} {
    set_input_delay -clock $clock -max $io_max $ports
    set_input_delay -clock $clock -min $in_min $ports
    lappend io_ports {*}$ports
  }
}

proc io_output {ports clock} {
  global io_max out_min io_ports
  if {[llength $ports] && [llength [get_clocks -quiet $clock]]} {
    set_output_delay -clock $clock -max $io_max $ports
    set_output_delay -clock $clock -min $out_min $ports
    lappend io_ports {*}$ports
  }
}

set async_ports [get_ports -quiet {ext_10m_i ext_pps_i}]

io_input [get_ports -quiet {pcs_rx_data_i pcs_rx_dv_i pcs_rx_er_i}] clk_rx
io_input [get_ports -quiet {pcs_rx_sync_i pcs_rx_bitslide_i}] clk_rx
io_input [get_ports -quiet apb_*_i] clk_ref
foreach port $async_ports {
  if {[lsearch -exact $tap_ports $port] < 0} {
    io_input $port clk_ref
  }
}
io_output [get_ports -quiet pcs_tx_*_o] clk_ref
io_output [get_ports -quiet {dac_* pps_o irq_o}] clk_ref
io_output [get_ports -quiet apb_*_o] clk_ref

# In a run of one unit each reset input is the output of a vp_rst_sync in its
# own domain, so recovery and removal are timed from it like any input. The
# reset inputs of the full design are asynchronous (see below).
set reset_ports [get_ports -quiet {rst_por_n_i rst_ref_n_i rst_rx_n_i rst_dmtd_n_i}]
if {$full_design} {
  io_input $reset_ports clk_ref
} else {
  io_input [get_ports -quiet {rst_ref_n_i rst_por_n_i}] clk_ref
  io_input [get_ports -quiet rst_rx_n_i] clk_rx
  io_input [get_ports -quiet rst_dmtd_n_i] clk_dmtd
}

# In a run of one unit, a port that stays inside vp_top gets the ref budget.
# An output of that kind has no hold margin of its own, because in the full
# design both ends of its path are flops and the hold is checked there.
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $io_ports $port] < 0} {
    io_input $port clk_ref
  }
}
set out_min 0.0
foreach port [all_outputs] {
  if {[lsearch -exact $io_ports $port] < 0} {
    io_output $port clk_ref
  }
}

# clock crossings
# The three clocks come from separate oscillators. Every crossing lands on a
# vp_sync2 or vp_rst_sync, a Gray-count capture, a DDMTD sampler, or a holding
# register, FIFO word or count payload that is read only after the count or
# request that names it has crossed. Each path between two clocks gets one
# period of the receiving clock as data path delay, and a minimum of zero in
# place of a hold check against an unrelated edge. A vp_hold_xfer samples its
# holding register two receiving cycles after the request toggles, so the
# skew of at most one period between data and request leaves a period spare.
foreach from_clock [all_clocks] {
  foreach to_clock [all_clocks] {
    if {$from_clock ne $to_clock} {
      set_max_delay -ignore_clock_latency [get_property $to_clock period] \
        -from $from_clock -to $to_clock
      set_min_delay -ignore_clock_latency 0.0 -from $from_clock -to $to_clock
    }
  }
}

# A Gray pointer or count can step once per source cycle. Holding each bit to
# half a period, with the minimum of zero above, keeps the skew between its
# bits under one source period, so a capture sees the old or the new count.
set gray_pins [concat \
  [pins_matching $data_pins *u_wr_ptr_sync/sync_meta_r*/D] \
  [pins_matching $data_pins *u_rd_ptr_sync/sync_meta_r*/D] \
  [pins_matching $data_pins *u_link/u_level_sync/sync_meta_r*/D]]
if {[llength $gray_pins]} {
  set_max_delay -ignore_clock_latency [expr {0.5 * $clk_period}] -to $gray_pins
}

# Each DDMTD sampler flop takes its clock as data, so it goes metastable by
# design and is followed by a two-flop synchronizer. Its setup and hold checks
# are replaced by bounds on the tap, the data path from the port to the flop,
# because the phase of a channel is measured at its own tap. The maximum of
# 0.5 ns, the flop setup time included, is the tap skew allowed at one corner
# (Architecture, Alignment budget). The minimum lies 0.2 ns below zero, the
# hold margin of the layout (HOLD_SLACK_MARGIN), so that hold repair never
# puts a delay cell into a tap, whose delay would change between the corners.
# The skews and their change between the corners are checked in the sign-off.
set tap_max 0.5
set tap_min -0.2
foreach {port pins} $tap_paths {
  set_max_delay -ignore_clock_latency $tap_max -from $port -to $pins
  set_min_delay -ignore_clock_latency $tap_min -from $port -to $pins
}

# The SFD count is captured on both ref edges, and the DDMTD phase picks the
# capture at least 3.3 ns from the count change. Its bits are held to 2.8 ns
# with the rx launch and ref capture clock latencies included, on either side
# of the capture, so that the margin covers the setup or hold time of the flop
# and the 0.5 ns tap skew.
set sfd_max [expr {3.3 - $tap_max}]
set sfd_pins [concat \
  [pins_matching $data_pins *u_sfd_sync/u_rise_sync/sync_meta_r*/D] \
  [pins_matching $data_pins *u_sfd_sync/fall_meta_r*/D]]
if {[llength $sfd_pins]} {
  set_max_delay $sfd_max -to $sfd_pins
  set_min_delay [expr {-$sfd_max}] -to $sfd_pins
}

# exceptions
# The external 10 MHz and PPS have no timing relation to any clock. Each goes
# straight into a two-flop synchronizer.
set async_pins [concat \
  [pins_matching $data_pins *u_ext/u_pps_sync/sync_meta_r*/D] \
  [pins_matching $data_pins *u_ext/u_level_sync/sync_meta_r*/D]]
if {[llength $async_ports] && [llength $async_pins]} {
  set_false_path -from $async_ports -to $async_pins
}

# The reset inputs of the full design are asynchronous and reach only the
# clear pins of the vp_rst_sync flops, which release their domain two cycles
# later.
if {$full_design} {
  set clear_pins {}
  foreach pin [all_registers -async_pins] {
    if {[string match u_rst_*/* [get_full_name $pin]]} {
      lappend clear_pins $pin
    }
  }
  set_false_path -from $reset_ports -to $clear_pins
}
