Architecture
============

Vireo-PTP is a time-transfer core for one 1000BASE-X port. One design serves
both roles. A master sends Sync, Follow_Up, Announce and calibration Signaling
messages and answers Delay_Req. A slave takes time from the master, measures
the link and steers its own oscillator until its reference clock edges and its
time of day line up with the master's. Coarse time comes from IEEE 1588
exchanges and fine time from a DDMTD phase detector that compares the
recovered receive clock with the local reference clock.

Block diagram
-------------

::

                    +---------------------------------- vp_top -----------------------------------+
     GMII-16 rx --->| vp_mac rx -[async fifo]-> vp_mac -> vp_ptp -> vp_cal -> vp_servo -> vp_osc  |---> SPI DACs
     GMII-16 tx <---| vp_mac tx <------------------------ vp_ptp                |                 |
                    |    ^ time of day, stamp phase                             | step            |
    ext 10M, PPS -->| vp_tod <--------------------------------------------------+                 |---> pps_o
  clk_rx, clk_ref ->| vp_dmtd (helper domain) ------------ per-beat samples --> vp_servo          |
    APB4 ---------->| vp_csr: registers, counters, interrupts (all units)                         |---> irq_o
                    +-----------------------------------------------------------------------------+

Clock domains
-------------

========  ==========================  ===============  ==============================================
Domain    Clock                       Source           Logic
========  ==========================  ===============  ==============================================
ref       62.5 MHz                    local VCXO       transmit MAC, PTP engine, time of day,
                                                       calibration, servo, oscillator control,
                                                       registers
rx        62.5 MHz                    recovered clock  receive MAC up to the receive FIFO, bit slide
                                                       and sync capture
dmtd      62.5 x N/(N+1) MHz          helper VCXO      samplers, deglitchers, tag counters, unwrap
                                                       and averaging
========  ==========================  ===============  ==============================================

N is 2 to the power ``VP_DMTD_LOG2`` (10 to 14). The shipped build uses 14, so
one phase step is 16 ns / 16384 = 0.977 ps. The closed-loop tests use 10.

Each domain has its own active-low asynchronous reset input, combined with the
power-on reset and released through ``vp_rst_sync`` in its own domain. The
power-on reset is also synchronized into the ref domain on its own, and only it
reaches the DAC output stage of vp_osc.

Units
-----

========  ===========  ===============================================================
Unit      Domains      Job
========  ===========  ===============================================================
vp_mac    rx, ref      GMII-16 receive and transmit, FCS, length checks, start-of-frame
                       timestamps, receive FIFO, link state and bit slide
vp_ptp    ref          parser, builder and scheduler, master and slave protocol state,
                       timeouts, exchange assembler
vp_tod    ref          time of day, steps, frequency trim, PPS output, external PPS
                       capture, 10 MHz level sampling
vp_dmtd   dmtd, ref    samplers, deglitchers, tag counters, unwrap, slip flags,
                       averaging, crossing of samples to ref
vp_cal    ref          delay and offset arithmetic, asymmetry, median filter, outlier
                       rejection, phase setpoint
vp_servo  ref          helper, frequency and phase loops on one multiplier, state machine,
                       step requests
vp_osc    ref          clamp and slew limit, holdover average, two SPI masters
vp_csr    ref          APB4 slave, configuration, status, counters, interrupts
========  ===========  ===============================================================

Signals between units
---------------------

All of these are in the ref domain unless noted. Timestamps are 94 bits wide,
``{seconds[47:0], nanoseconds[29:0], fraction[15:0]}``, with the nanosecond
field always below 10^9 and the fraction in 2^-16 ns. A signed difference is a
two's complement count of 2^-16 ns (64 bits, or 48 bits for a step's
sub-second part). Values that go with a one-cycle valid pulse hold until the
next pulse.

Time of day (vp_tod to all)
  ``tod_sec``, ``tod_ns``, ``tod_frac`` are registered and give, during a
  cycle, the time of the rising ref edge that started the cycle.
  ``tod_step_epoch`` increments (modulo 256) in the cycle in which a step or
  set is applied, together with a one-cycle ``tod_stepped`` pulse.

Step (vp_servo to vp_tod)
  ``step_req`` is held high with ``step_sec`` (signed seconds) and
  ``step_sub`` (signed 2^-16 ns, magnitude below 10^9 x 2^16) until the
  one-cycle ``step_ack``. The time of day then moves by exactly
  ``step_sec`` s plus ``step_sub`` within four cycles of the request, and the
  acknowledge comes in the cycle in which the new time first shows.

Link (vp_mac to all)
  ``link_up`` is high while the PCS sync input is high, the rx clock is alive
  and the rx domain is out of reset. ``link_epoch`` increments in the cycle in
  which ``link_up`` rises, and ``link_bitslide`` takes the bit slide latched
  in the rx domain at the rise of sync in the same cycle. Both then hold until
  the next rise.

Receive stream (vp_mac to vp_ptp)
  At most one 16-bit word per cycle on ``rx_valid``, with no backpressure and
  possible idle cycles inside a frame. ``rx_data[7:0]`` is the earlier octet.
  A frame runs from the word with ``rx_sof`` (destination address octets 0
  and 1) to the word with ``rx_eof``, which carries ``rx_status`` and, when
  ``rx_last_one`` is high, only one valid octet in ``rx_data[7:0]``. The FCS is
  removed. ``rx_fnum`` comes with ``rx_sof`` and numbers frames by SFD,
  modulo 16. Every frame that had an SFD is delivered, whatever its status.

Receive timestamp (vp_mac to vp_ptp)
  One ``rx_ts_valid`` pulse per SFD, with ``rx_ts_fnum`` equal to the frame's
  ``rx_fnum``, presented no later than the frame's ``rx_sof`` word. It carries
  the time at which the octet after the SFD began at the GMII-16 interface:
  the rx clock edge that presented the SFD word plus 8 ns for an SFD in lane
  0 and 16 ns for an SFD in lane 1. ``rx_ts_coarse`` is set when vp_dmtd gave
  no stamp phase of the current link epoch, which is the case until the local
  clock is syntonized to the far one, and the stamp is then only known to a
  ref cycle. ``rx_ts_step_epoch`` and ``rx_ts_link_epoch`` are the epochs in
  force at the capture.

Transmit stream (vp_ptp to vp_mac)
  Valid/ready. A frame starts with a word carrying ``tx_sof`` and
  ``tx_tag``. Once its first word is accepted, ``tx_ready`` stays high until
  the ``tx_eof`` word is accepted and the source presents a word in every
  cycle. The frame runs from the destination address to the end of the PTP
  message, with ``tx_last_one`` marking a last word of one octet. vp_mac adds
  preamble, SFD, padding to 64 octets and FCS, and keeps a 12-octet gap.

Transmit timestamp (vp_mac to vp_ptp)
  One ``tx_ts_valid`` pulse per frame sent, with the frame's tag, within
  eight cycles of the SFD leaving. Its time uses the rule of the receive
  timestamp on the ref edge that presented the SFD word, so it is exact.

Averaged phase (vp_dmtd to vp_servo and vp_csr)
  ``rx_avg`` is the delay from a rising ref edge to the next rising rx edge,
  in units of 16 ns / 2^(LOG2 + 4) (DDMTD steps with four fraction bits).
  ``rx_avg_valid`` is high only while the average holds 2^k samples all taken
  after the current link-up and while the helper is locked, and
  ``rx_avg_epoch`` gives the link epoch that the average belongs to.

Stamp phase (vp_dmtd to vp_mac)
  ``rx_stamp_phase`` is the rx-to-ref phase at the moment of a receive stamp,
  in the units of ``rx_avg`` and signed, since it is measured from the ref edge
  of the newest rx sample and can lie just below zero or just above one ref
  cycle. ``rx_stamp_sel``, the top two bits of that sample's phase, chooses the
  capture. Both are valid only while ``rx_stamp_fine`` is high, that is while
  the newest sample is recent and without slips, the two clocks are
  syntonized and the average agrees with the sample (DDMTD phase detector,
  Stamp phase). ``rx_stamp_epoch`` gives their link epoch.

Per-beat samples (vp_dmtd to vp_servo)
  One ``smp_valid`` pulse per ref-channel beat. ``smp_ref_tag`` is the tag of
  the ref channel's edge and ``smp_ref_period`` the helper cycles since the
  previous one (N when the helper is on frequency). ``smp_rx_phase`` is the
  rx-to-ref phase, ``(rx tag - nearest ref tag) mod N``, in DDMTD steps, with
  ``smp_rx_ok`` high when the rx channel gave an edge in this beat, and
  ``smp_rx_period`` the rx channel's own beat period. ``smp_ext_*`` is the
  same for the 10 MHz channel, whose phase is modulo 4 ns (values 0 to
  N/4 - 1) and whose ``smp_ext_ok`` marks the samples that carry a new ext
  measurement. A slip flag marks a missing or doubled edge in that beat.

Exchange record (vp_ptp to vp_cal)
  Valid/ready, stable while waiting. ``t1`` is the master's Sync transmit
  time, ``t2`` the local Sync receive time, ``t3`` the local Delay_Req
  transmit time, ``t4`` the master's Delay_Req receive time. ``cf_ms`` is the
  sum of the Sync and Follow_Up correction fields and ``cf_sm`` that of the
  Delay_Resp. ``peer_dtx``, ``peer_drx`` and ``peer_slide`` come from the
  calibration TLV of the record's master epoch.

Calibration result (vp_cal to vp_servo)
  One ``cal_valid`` pulse per record that passed the outlier check, or one
  ``cal_reject`` pulse for an outlier. With ``cal_offset_large`` low,
  ``cal_offset_sub`` is the whole offset (local minus master time) as a
  signed 64-bit count and ``cal_offset_sec`` is zero. With it high, the offset
  is ``cal_offset_sec`` seconds plus ``cal_offset_sub``.
  ``cal_cycle_phase`` is the difference of the two time scales inside one
  ref cycle, taken from the low 20 bits of t3 and t1 and corrected for the
  fraction of t1 carried in ``cf_ms`` and for the frequency trim between the
  two stamps (Calibration, Cycle phase).
  ``cal_setpoint`` is ``delay_ms`` modulo 16 ns in DDMTD steps, the rx phase
  at which local and master ref edges coincide. ``cal_setpoint_upd`` pulses
  whenever it is loaded, with every result and after a change of the own bit
  slide.

DAC requests (vp_servo to vp_osc)
  A ``loc_req`` or ``hlp_req`` pulse with its code. A higher code raises the
  oscillator's frequency. vp_osc returns the last code loaded into each
  shifter and, per DAC, whether that load was limited upward or downward by
  the clamp or the slew limit. ``srv_track`` is high while the servo tracks,
  and vp_osc then updates the holdover average from each local load.

Events (all to vp_csr)
  Single-cycle pulses, gathered in ``vp_top`` into the counter and interrupt
  event vectors in the order of ``vp_regs.vh``.

Alignment budget
----------------

On a calibrated link the slave's reference edges follow the master's within
+/-150 ps (the mean of the PPS offset). The calibration is taken at one
operating point, so a delay that enters the alignment is removed at its value
there, and only its change with voltage and temperature remains. That change
is bounded by the difference of the delay between the slow and the fast
corner, which also spans process.

The tap skew of a DDMTD channel is the delay of its clock from its input to
its sampler flop, less the helper clock latency at that flop, minus the same
for the ref channel. It adds to every phase the channel measures. A tap skew
d_s of the slave's rx channel and d_m of the master's moves t2 by d_s and t4
by d_m, so the phase setpoint (half the round trip, modulo 16 ns) moves by
(d_s + d_m)/2 while the slave's measured rx phase moves by d_s. The slave's
reference edges therefore settle (d_m - d_s)/2 away from the master's.

=======================================================  ============
Item                                                     Value
=======================================================  ============
alignment target, master to slave                        +/-150 ps
share of the change of the tap skews of both nodes       +/-50 ps
change of one node's rx or ext tap skew between corners  at most 50 ps
rx or ext tap skew at one corner                         at most 0.5 ns
SFD count crossing, either side of the capture           at most 2.8 ns
=======================================================  ============

A third of the target is given to the tap skews. The rest is left to the
logic and the loops and to the change of the delays outside the phase
detector (ports, PHY and fiber), which no layout check bounds. With the rx tap
skews of both nodes changing by 50 ps in opposite directions, the alignment
moves by (50 + 50)/2 = 50 ps. Cell delays at the slow corner are about twice
those at the fast corner, so a skew made of cells may be about 100 ps at the
slow corner. The ext tap skew moves the master's alignment to the external
10 MHz by its full change and is held to the same 50 ps.

At one corner the rx tap skew also adds to the error of the newest DDMTD
sample, which chooses the SFD capture at least 3.3 ns away from the count
change (Ethernet MAC, Receive timestamp). Of these 3.3 ns, 0.5 ns is given to
the tap skew and 2.8 ns to the clock latencies, the data delay and the setup
or hold time of the SFD count crossing.

Timing constraints
------------------

``syn/constraint.sdc`` defines the three clocks at their stated periods and
gives every port a minimum and a maximum delay. Paths between two clocks are
timed rather than cut. Each gets one period of the receiving clock as its
largest data path delay, with clock latency left out, and a minimum delay of
zero in place of a hold check against an unrelated edge. Two crossings need
tighter bounds. The bits of the FIFO pointers and of the link level count are
held to half a period, which keeps the skew between them below one source
period, so a capture sees the old or the new count. The bits of the SFD count
are held to 2.8 ns on either side of the capture with the rx launch and ref
capture clock latencies included, so that the 3.3 ns margin of the capture
choice covers them, the flop setup or hold time and the 0.5 ns tap skew.
A reset of the source side can move any of these counts by several steps at
once, and a capture can then see a value the count never held. Each of them
therefore passes at least one register after its synchronizer, while the
receive FIFO's ready flag of the side being reset, which the same reset
clears, has one period at most. The flag has then made the FIFO inactive on
the receiving side before a capture taken during the reset is used.
A holding register is read two or more receiving cycles after the request or
count that names it has crossed, so one period of skew against that request
leaves a period spare. This covers vp_hold_xfer, the latched bit slide, the
receive FIFO word and the SFD lane.

A DDMTD sampler flop takes a clock as data and goes metastable by design, so
its setup and hold checks are replaced by bounds on its tap, the path from the
input that carries the sampled clock to the flop. A tap is held to 0.5 ns,
the flop setup time included, with clock latency left out. Its minimum lies
0.2 ns below zero, the hold margin of the layout flow, so that hold repair
never adds a delay cell to a tap. In the full design the ref and rx taps
start at ``clk_ref_i`` and ``clk_rx_i`` and are branches of the clock nets.
OpenSTA times a clock that reaches a data pin as data launched by that clock
and applies a maximum or minimum delay from the clock input to the pin. It
counts the delay to the pin as clock network delay, which is zero while the
clocks are ideal. TritonCTS drives such a pin from a small tree of its own,
apart from the register tree, and repair_timing after clock-tree synthesis
resizes and removes buffers on it. The ext tap starts at ``ext_10m_i``, and in
a layout of vp_dmtd the taps start at the ``smp_*`` inputs. These are data
inputs without an input delay, so OpenSTA lists them as missing one and their
sampler flops as unconstrained endpoints, although the bounds time them.

``make synth`` and the layout sign-off (``syn/tap_figures.tcl`` and
``syn/tap_check.sh``) report at both corners the rising-edge delay of every
tap and the helper clock latency at its flop, the rx and ext tap skews and
their change between the corners, and two SFD figures: the rx launch clock
latency plus the data delay minus the ref capture clock latency, plus the
setup time (late) or minus the hold time (early). A check fails when a unit
that contains the samplers (vp_dmtd, vp_top) or the SFD count (vp_mac,
vp_top) lacks one of these figures, when a tap skew exceeds 0.5 ns at a
corner or changes by more than 50 ps between the corners, and when the late
figure exceeds 2.8 ns or the early one is below -2.8 ns. ``make synth`` times
ideal clocks without wires, so its taps read zero there. A unit layout covers
the part of each figure inside the unit. The wiring from the inputs of
vp_top to the ``smp_*`` inputs of vp_dmtd and to the clock inputs of vp_mac
is not in its figures.

Two exceptions remain, each limited to its pins and each with its reason in
the file: the external 10 MHz and PPS inputs into their two-flop
synchronizers, and, in the full design, the reset inputs into the vp_rst_sync
flops. ``make synth`` leaves reset recovery and removal out, because the reset
trees are not buffered before placement. In the layout of a unit the reset
inputs are timed from placement on at both corners.
