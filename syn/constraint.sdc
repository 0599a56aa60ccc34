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

# The three clocks come from separate oscillators. Every crossing lands on
# the first flop of a vp_sync2 or vp_rst_sync, a Gray-counter capture or a
# DDMTD sampler, or is read from a holding register or the receive FIFO only
# after a synchronized handshake, so no path between the clocks is timed.
set clock_groups {}
foreach clock [all_clocks] {
  lappend clock_groups -group $clock
}
if {[llength $clock_groups] > 2} {
  set_clock_groups -asynchronous {*}$clock_groups
}

# Logic outside the core takes 30% of the period on each side. A neighbour
# flop gives at least 0.5 ns to an input, and a receiving flop needs its hold
# time plus 0.3 ns of skew between the two clock trees.
set io_max [expr {0.3 * $clk_period}]
set in_min 0.5
set out_min -0.3
set io_ports {}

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

set reset_ports [get_ports -quiet {rst_por_n_i rst_ref_n_i rst_rx_n_i rst_dmtd_n_i}]
set async_ports [get_ports -quiet {ext_10m_i ext_pps_i}]

io_input [get_ports -quiet {pcs_rx_data_i pcs_rx_dv_i pcs_rx_er_i}] clk_rx
io_input [get_ports -quiet {pcs_rx_sync_i pcs_rx_bitslide_i}] clk_rx
io_input [get_ports -quiet apb_*_i] clk_ref
io_input $reset_ports clk_ref
io_input $async_ports clk_ref
io_output [get_ports -quiet pcs_tx_*_o] clk_ref
io_output [get_ports -quiet {dac_* pps_o irq_o}] clk_ref
io_output [get_ports -quiet apb_*_o] clk_ref

# In a run of one unit, a port that stays inside vp_top gets the ref budget
# for setup. Its hold check is left to the full design, where both ends of
# the path are flops.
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

# The reset inputs are asynchronous and reach only the clear pins of the
# vp_rst_sync flops, which release the domain two cycles later.
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}

# The external 10 MHz and PPS have no timing relation to any clock. Each goes
# straight into a two-flop synchronizer or a DDMTD sampler flop.
if {[llength $async_ports]} {
  set_false_path -from $async_ports
}

# The DDMTD samplers take clk_ref, clk_rx and the external 10 MHz as data on
# the helper clock, so their first flop goes metastable by design and is
# followed by a two-flop synchronizer.
set sampler_flops {}
foreach cell [get_cells -quiet -hierarchical *sample_r*] {
  if {[string match {*u_sampler[./]sample_r*} [get_full_name $cell]]} {
    lappend sampler_flops $cell
  }
}
if {[llength $sampler_flops]} {
  set_false_path -to $sampler_flops
}
