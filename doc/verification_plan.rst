Verification plan
=================

The design is tested in simulation under Verilator with assertions on,
from random initial state (``+verilator+rand+reset+2``), with fixed seeds and
a cycle watchdog in every run. Expected values come from the C reference model
in ``dv/model`` (written from the specification), from zlib's crc32, or from
the truth of the plant models, never from the design. Every bench is a folder
with a ``bench.f`` and a ``runs`` file and is run by ``dv/run_bench``.
``dv/run_all`` builds the benches and takes the runs of all of them from one
pool of ``nproc`` slots. The top-level benches are built first and their runs
start next, the runs with the largest time limit first, and the short runs of
the unit benches come last. ``make test`` runs the model's self-test and every
bench, each built with Verilator's line and user coverage, and ``make
coverage`` checks the coverage data those runs leave. ``make ci`` puts the
mutant rows and the formal tasks into the pool of ``make test``, so that they
use the cores while the long runs finish, and checks the coverage after the
last run. A run listed in ``dv/known_failures`` is reported as XFAIL and does
not fail the target.

The generated C++ is compiled at Verilator's usual levels, except for the
files that hold a testbench process of more than 5,000 lines (an initial
block with its tasks inlined), which are compiled without optimization like
Verilator's slow code. Gcc takes minutes over such a process at ``-Os``, and a
run spends little time in it. When ccache is installed, the objects are kept
in ``build/ccache``, so a rebuild compiles only the files that changed.

Benches
-------

=================================  =======================================================  ==================================
Bench                              What it checks                                           Expected values from
=================================  =======================================================  ==================================
``dv/units/mac``                   framing, FCS, end status, FIFO limits, both-edge         zlib, the bench's timing model
                                   timestamps across the phase, link, resets, a ref reset
                                   while the rx clock is stopped, an rx reset against the
                                   link level at 50 ps steps with routing delays modelled
``dv/units/ptp``,                  codec of every message, every drop reason, line rate,    C model codec and assembler,
``dv/units/ptp_slave``             Delay_Resp queue, assembler rules, writers, timeouts,    tshark on a pcap
                                   the Delay_Req wait limit, the counterexamples of the
                                   exchange protocol models, every field of a frame
                                   against the inputs of its pick cycle while they and
                                   the enable change (``cfg_pick``, ``disable_pick``)
``dv/units/tod``                   trim, steps, set, a waiting request replaced, PPS,       bench model written from the spec
                                   external capture, 10 MHz window
``dv/units/cal``                   delay and offset arithmetic, median and outliers,        C model calibration
                                   ratio divider, setpoint
``dv/units/dmtd``,                 first target, slips, beat periods, ext channel, link     analytic truth of the bench clocks
``dv/units/dmtd_meta``             and helper-unlock clearing, resets, changes of H
``dv/units/servo``                 every DAC code and step request, bit for bit             C model servo
``dv/units/servo_smoke``           acquire, steps, holdover causes and exits, master paths  ideal plant in the bench
``dv/units/osc``                   clamp (MIN above MAX too), slew against the last code,   C model clamp and slew, bench
                                   SPI modes, holdover average, ref reset in mid-frame,     model written from the spec
                                   configuration written around a take
``dv/units/csr``                   every register, strobes, counters, interrupts, snapshot  ``sw/vp_regs.h`` and a cycle model
``dv/top/single_node``             robustness target, corner cases, registers and resets    C model codec and assembler,
                                   through the top level, the stamp phase and the held      C model stamp rule, C model
                                   Delay_Req across a dmtd reset while the rx average is    calibration, the field tables of
                                   already invalid (``dmtd_down``), counterexample 2 of     the specification with the
                                   the exchange models, t4 before t1, configuration writes  registers written
                                   and disables while a frame is sent (``cfg_*``)
``dv/top/single_node_slave_only``  the same harness on the slave-only build                 C model codec and assembler
``dv/top/stamp``,                  receive stamps of vp_mac and vp_dmtd against the rx      C model stamp rule, plant truth
``dv/top/stamp_n14``               phase: ppm ramps through the wrap, local DAC loads,
                                   ramps and loads that return, at 2^10 and 2^14
``dv/top/two_node``                end to end, closed-loop targets, design review cases     plant truth, zlib, tshark
``dv/top/two_node_slave_only``     end to end on the slave-only build                       plant truth
``dv/top/two_node_n14``            cold start at 2^14 (``make test-long``)                  plant truth
=================================  =======================================================  ==================================

The four counterexamples of the exchange protocol models (Exchange protocol
models, Counterexamples) are the runs ``ptp/epoch_reset``,
``ptp/release_wrap``, ``ptp/stamp_order`` and ``ptp_slave/held_slot_wrap``.
The last one keeps the slot of Sync 0 with t4 and no t1 while Syncs 1 to
0x8000 go by one at a time, each exchange discarded for a coarse t4. After
every Sync and every Delay_Resp it compares the discards of the design with
those of the C model, and it ends with the record of a second Sync 0. It
simulates 3.4 million cycles, in 35 s without coverage and 52 s with it, the
longest run of the two benches.

The ``cfg_*`` runs of ``single_node`` take every frame off ``pcs_tx_data_o``,
decode it by the field tables of the Protocol engine and compare each
configuration field with the values written over APB. The window in which a
write may show or not starts eight cycles before the SFD, because on an idle
line a message is chosen five cycles before it. The Announce sweep checks
this bound on every frame against its originTimestamp.

==============================  ============================================================
Run                             Stimulus and expected result
==============================  ============================================================
``cfg_write_tlv``               Master, SIGNAL_INTERVAL 240. One write of TLV_ORG,
                                TLV_SUBTYPE, DTX, DRX or TRIM per frame, every octet changed,
                                with its access cycle from 24 before the SFD to 48 after it.
                                That frame carries the old or the new value whole (the new
                                one for a write more than eight cycles before its SFD), and
                                every later frame carries the new one.
``cfg_write_announce``          The same for QUALITY and QUALITY2 across an Announce frame
                                (offsets -24 to 46), with each value rebuilt from all the
                                Announce fields it feeds.
``cfg_disable_identity``        Master, SYNC_INTERVAL 400, Announce and Signaling off.
                                MAC_LO, MAC_HI, CLOCK_ID_LO, CLOCK_ID_HI, PORT and
                                LOG_INTERVALS are written while enabled and read back, then
                                CTRL.ENABLE is cleared with its access cycle at Sync SFD + k,
                                for k from -10 to 80 (past the Follow_Up). Every frame up to
                                the next enable carries the source MAC, domainNumber,
                                sourcePortIdentity and logMessageInterval in force before the
                                disable, whole.
``cfg_disable_identity_slave``  The same for a slave's Delay_Req, k from -10 to 36, with the
                                bench master's Sync placed so that the Delay_Req SFD falls in
                                a known cycle.
==============================  ============================================================

Targets
-------

=============================================  ============================================
Target                                         Run
=============================================  ============================================
averaged phase within +/-4 ps at 2^14          ``dmtd/acc``
raw sample within 50 ps with metastability     ``dmtd_meta/acc_meta``
PPS mean within +/-150 ps, deviation under     ``two_node/target2``
40 ps over 200 updates at 2^10
lock within 2,000 samples, relock without a    ``two_node/target3``
step within 500 samples after 5 ms
no bad record over 10,000 exchanges with 5%    ``single_node/robust``
faults
coarse alignment within +/-16 ns               ``two_node/e2e``
=============================================  ============================================

The cold start at N = 2^14 (design review R7) runs in ``make test-long``
(``two_node_n14/r7``) because it simulates 200 ms, about 1,700 CPU
seconds.

An update is one servo update, started by one DDMTD sample (Servo, Updates,
in the interface specification).
The closed-loop runs use N = 2^10 with gains scaled for it. The shipped build
uses N = 2^14.

Cover points
------------

The cover points are cover properties, and one covergroup for the register
accesses, in bound checkers that only observe. Each unit has its own file
``dv/checkers/vp_<unit>_cover.sv``, and ``vp_top_cover.sv`` watches the
resets at the top level. The ``bench.f`` of every bench lists the cover files
of the units it builds. ``make coverage`` sums the hits of each point over
every run and every instance, and fails when a point has none. The counts
below are from that sum over the runs of one ``make ci`` (commit afb561d).
``c_dreq_wait`` came later and has no count from such a run.

A domain reset counts as alone when the other reset inputs stay high while it
is asserted. Its traffic is a frame on either line or a DAC frame for the ref
reset, a frame being received for the rx reset and a running DDMTD for the
dmtd reset. The access after the ref reset is an APB transfer waiting in the
first cycle the synchronized reset is high, after the rx reset a received word
in the first rx cycle the synchronized reset is high, and after the dmtd reset
an APB transfer in the first ref cycle after the reset input rises.

========  ===============================  =======================================================================  ======
Unit      Cover point                      Event                                                                      Hits
========  ===============================  =======================================================================  ======
vp_mac    ``c_sfd_lane0``                  SFD found in lane 0                                                       22025
vp_mac    ``c_sfd_lane1``                  SFD found in lane 1                                                       35374
vp_mac    ``c_end_good``                   end word with status good                                                 55950
vp_mac    ``c_end_fcs``                    end word with status FCS                                                    515
vp_mac    ``c_end_phy``                    end word with status PHY                                                     63
vp_mac    ``c_end_runt``                   end word with status runt                                                   779
vp_mac    ``c_end_giant``                  end word with status giant                                                   33
vp_mac    ``c_end_overflow``               end word with status overflow                                                50
vp_mac    ``c_fifo_full``                  receive FIFO full                                                          1453
vp_mac    ``c_rx_minimum_gap``             SFD within eleven rx cycles of the previous frame's end                   44664
vp_mac    ``c_rx_reset_in_frame``          rx reset while a frame is received                                           94
vp_mac    ``c_tx_minimum_gap``             transmit frame started in the first cycle its gap allows                   5176
vp_mac    ``c_tx_stamp_next_second``       transmit stamp carried into the next second                                   8
vp_mac    ``c_capture_rise``               fine stamp from the rising-edge capture                                   42245
vp_mac    ``c_capture_fall``               stamp from the falling-edge capture                                       12233
vp_mac    ``c_stamp_fine``                 fine receive stamp                                                        54478
vp_mac    ``c_stamp_coarse``               coarse receive stamp                                                       2920
vp_mac    ``c_rx_stamp_previous_second``   receive stamp borrowed into the previous second                               9
vp_ptp    ``c_sent_announce``              message sent, announce                                                      426
vp_ptp    ``c_sent_delay_req``             message sent, delay req                                                   15917
vp_ptp    ``c_sent_delay_resp``            message sent, delay resp                                                   3069
vp_ptp    ``c_sent_follow_up``             message sent, follow up                                                    4307
vp_ptp    ``c_sent_signaling``             message sent, signaling                                                     474
vp_ptp    ``c_sent_sync``                  message sent, sync                                                         4307
vp_ptp    ``c_received_announce``          message accepted by the parser, announce                                   1278
vp_ptp    ``c_received_delay_req``         message accepted by the parser, delay req                                  3072
vp_ptp    ``c_received_delay_resp``        message accepted by the parser, delay resp                                15808
vp_ptp    ``c_received_follow_up``         message accepted by the parser, follow up                                 16743
vp_ptp    ``c_received_signaling``         message accepted by the parser, signaling                                  3463
vp_ptp    ``c_received_sync``              message accepted by the parser, sync                                      16988
vp_ptp    ``c_drop_duplicate``             frame dropped, reason duplicate                                             330
vp_ptp    ``c_drop_epoch``                 frame dropped, reason epoch                                                   2
vp_ptp    ``c_drop_fcs``                   frame dropped, reason fcs                                                   419
vp_ptp    ``c_drop_giant``                 frame dropped, reason giant                                                   6
vp_ptp    ``c_drop_malformed``             frame dropped, reason malformed                                             433
vp_ptp    ``c_drop_not_ptp``               frame dropped, reason not ptp                                               162
vp_ptp    ``c_drop_overflow``              frame dropped, reason overflow                                               14
vp_ptp    ``c_drop_phy``                   frame dropped, reason phy                                                     7
vp_ptp    ``c_drop_queue_full``            frame dropped, reason queue full                                              2
vp_ptp    ``c_drop_runt``                  frame dropped, reason runt                                                  529
vp_ptp    ``c_drop_sequence``              frame dropped, reason sequence                                              939
vp_ptp    ``c_drop_source``                frame dropped, reason source                                                476
vp_ptp    ``c_drop_ts_mismatch``           frame dropped, reason ts mismatch                                             2
vp_ptp    ``c_drop_type``                  frame dropped, reason type                                                    2
vp_ptp    ``c_drop_version``               frame dropped, reason version                                                 2
vp_ptp    ``c_release``                    exchange released                                                         14394
vp_ptp    ``c_discard``                    exchange slot discarded                                                    2017
vp_ptp    ``c_fup_timeout``                Follow_Up timeout                                                             5
vp_ptp    ``c_dresp_timeout``              Delay_Resp timeout                                                            4
vp_ptp    ``c_announce_timeout``           Announce timeout                                                              4
vp_ptp    ``c_master_restart``             master restart detected                                                       4
vp_ptp    ``c_coarse_reject``              exchange discarded for a coarse stamp                                       720
vp_ptp    ``c_master_found``               master found                                                                 96
vp_ptp    ``c_dreq_wait``                  slot discarded at the Delay_Req wait limit                                  \-
vp_ptp    ``c_follow_up_after_next_sync``  Follow_Up for the older slot after the next Sync                             28
vp_ptp    ``c_sequence_wrap``              Sync 0 accepted after Sync 65535                                              8
vp_ptp    ``c_three_writers``              receive commit, held stamp and a due timeout or release in one cycle          2
vp_ptp    ``c_dresp_queue_full``           both Delay_Resp places taken                                                245
vp_tod    ``c_trim_positive``              positive trim                                                            692646
vp_tod    ``c_trim_negative``              negative trim                                                            121614
vp_tod    ``c_trim_clamp_high``            trim sum clamped at the top                                                  40
vp_tod    ``c_trim_clamp_low``             trim sum clamped at the bottom                                               20
vp_tod    ``c_step_forward_second``        step forward across a second                                                627
vp_tod    ``c_step_back_second``           step back across a second                                                   548
vp_tod    ``c_set_with_sw_step``           set and software step requested in one cycle                                  8
vp_tod    ``c_set_with_servo_step``        set and servo step requested in one cycle                                   294
vp_tod    ``c_pps_second``                 PPS at a whole second                                                       466
vp_tod    ``c_pps_period``                 PPS at a programmed period                                                 6692
vp_dmtd   ``c_phase_wrap_up``              averaging block starting in the last quarter with a sample in the first     465
vp_dmtd   ``c_phase_wrap_down``            averaging block starting in the first quarter with a sample in the last     713
vp_dmtd   ``c_slip_missing_edge``          slip for a missing edge                                                   43483
vp_dmtd   ``c_slip_doubled_edge``          slip for a doubled edge (period too short)                                  125
vp_dmtd   ``c_slip_long_period``           slip for a period too long                                                   37
vp_dmtd   ``c_link_down_clear``            valid receive average cleared by link down                                   48
vp_dmtd   ``c_helper_unlock_clear``        valid receive average cleared by helper unlock                               30
vp_cal    ``c_median_1``                   record taken at median size 1                                               692
vp_cal    ``c_median_11``                  record taken at median size 11                                              180
vp_cal    ``c_median_13``                  record taken at median size 13                                              200
vp_cal    ``c_median_15``                  record taken at median size 15                                              480
vp_cal    ``c_median_3``                   record taken at median size 3                                               219
vp_cal    ``c_median_5``                   record taken at median size 5                                               108
vp_cal    ``c_median_7``                   record taken at median size 7                                             13811
vp_cal    ``c_median_9``                   record taken at median size 9                                               160
vp_cal    ``c_outlier``                    record rejected as an outlier                                               247
vp_cal    ``c_alpha_write_in_record``      alpha written while a record is taken or in progress                          4
vp_cal    ``c_own_slide_recompute``        own bit slide differs from the setpoint's, as after a relock                 95
vp_cal    ``c_peer_slide_change``          master's bit slide changed between two records                               10
vp_cal    ``c_large_offset``               result with the large offset flag                                         11454
vp_cal    ``c_setpoint_below_wrap``        setpoint loaded in the last quarter of the cycle                            901
vp_cal    ``c_setpoint_above_wrap``        setpoint loaded in the first quarter of the cycle                           899
vp_servo  ``c_enter_ext_freq``             main state entered, ext freq                                                 72
vp_servo  ``c_enter_ext_settle``           main state entered, ext settle                                               52
vp_servo  ``c_enter_ext_step``             main state entered, ext step                                                 47
vp_servo  ``c_enter_free``                 main state entered, free                                                     23
vp_servo  ``c_enter_freq``                 main state entered, freq                                                    107
vp_servo  ``c_enter_holdover``             main state entered, holdover                                                 67
vp_servo  ``c_enter_idle``                 main state entered, idle                                                     37
vp_servo  ``c_enter_relock``               main state entered, relock                                                   49
vp_servo  ``c_enter_settle``               main state entered, settle                                                   68
vp_servo  ``c_enter_step``                 main state entered, step                                                     52
vp_servo  ``c_enter_track``                main state entered, track                                                   130
vp_servo  ``c_enter_wait_helper``          main state entered, wait helper                                             208
vp_servo  ``c_helper_freq``                helper state entered, freq                                                  183
vp_servo  ``c_helper_locked``              helper state entered, locked                                                198
vp_servo  ``c_helper_off``                 helper state entered, off                                                    57
vp_servo  ``c_helper_phase``               helper state entered, phase                                                 214
vp_servo  ``c_hold_link``                  holdover entered for link down                                               21
vp_servo  ``c_hold_master``                holdover entered for master lost                                              4
vp_servo  ``c_hold_helper``                holdover entered for helper unlock                                           15
vp_servo  ``c_hold_slip``                  holdover entered for a slip burst                                            14
vp_servo  ``c_hold_ext``                   holdover entered for the external reference lost                             13
vp_servo  ``c_exit_link``                  relock from a holdover entered for link down                                 21
vp_servo  ``c_exit_master``                relock from a holdover entered for master lost                                4
vp_servo  ``c_exit_helper_slave``          relock from a helper holdover (slave)                                        10
vp_servo  ``c_exit_helper_master``         external acquire from a helper holdover (master)                              5
vp_servo  ``c_exit_slip``                  relock from a slip holdover                                                  14
vp_servo  ``c_exit_ext``                   external acquire from an external-reference holdover                         13
vp_servo  ``c_step_acquire``               step requested in acquire                                                    51
vp_servo  ``c_step_ext_acquire``           step requested in external acquire                                           41
vp_servo  ``c_step_track``                 step requested in track or relock                                           300
vp_servo  ``c_windup_high``                integrator held at the upper DAC limit                                      314
vp_servo  ``c_windup_low``                 integrator held at the lower DAC limit                                      334
vp_osc    ``c_loc_clamp_high``             local code clamped at the maximum                                           105
vp_osc    ``c_loc_clamp_low``              local code clamped at the minimum                                           111
vp_osc    ``c_loc_slew_up``                local code slew-limited upward                                              349
vp_osc    ``c_loc_slew_down``              local code slew-limited downward                                            265
vp_osc    ``c_hlp_clamp_high``             helper code clamped at the maximum                                          119
vp_osc    ``c_hlp_clamp_low``              helper code clamped at the minimum                                          105
vp_osc    ``c_hlp_slew_up``                helper code slew-limited upward                                             436
vp_osc    ``c_hlp_slew_down``              helper code slew-limited downward                                           290
vp_osc    ``c_loc_replaced``               newer local request replacing a waiting one                                 246
vp_osc    ``c_hlp_replaced``               newer helper request replacing a waiting one                                145
vp_osc    ``c_spi_mode_0``                 DAC frame in SPI mode mode 0                                              30741
vp_osc    ``c_spi_mode_1``                 DAC frame in SPI mode mode 1                                                 40
vp_osc    ``c_spi_mode_2``                 DAC frame in SPI mode mode 2                                                 27
vp_osc    ``c_spi_mode_3``                 DAC frame in SPI mode mode 3                                                 52
vp_osc    ``c_ref_reset_in_frame``         ref reset during a DAC frame                                                660
vp_csr    ``cg_csr_access.cp_register``    access to each of the 91 registers (91 bins, fewest hits shown)             132
vp_csr    ``cg_csr_access.cp_counter``     access to each of the 33 counters (33 bins, fewest hits shown)               56
vp_csr    ``c_event_meets_clear``          counter event in the cycle of its clear                                     121
vp_csr    ``c_saturation``                 counter reaching saturation                                                   2
vp_csr    ``c_w1c_meets_set``              W1C write meeting a source pulse of the same bit                             57
vp_csr    ``c_snapshot_in_step``           time snapshot in the cycle of a step                                          3
vp_top    ``c_ref_reset_in_traffic``       ref reset alone while a frame or DAC frame is in flight                       3
vp_top    ``c_ref_reset_then_access``      APB access waiting in the first cycle after it                                3
vp_top    ``c_rx_reset_in_traffic``        rx reset alone in the middle of a received frame                              2
vp_top    ``c_rx_reset_then_access``       received word in the first rx cycle after it                                  2
vp_top    ``c_dmtd_reset_in_traffic``      dmtd reset alone while sampling                                               2
vp_top    ``c_dmtd_reset_then_access``     APB access in the first ref cycle after it                                    2
========  ===============================  =======================================================================  ======

Code coverage
-------------

``make coverage`` merges the data of every run of ``make test`` with
``verilator_coverage`` and sums the points of the files under ``rtl/`` with
``dv/coverage/summary.py``. Both shipped builds are counted, because the
slave-only benches (``ptp_slave`` and the ``*_slave_only`` benches) run the
code that only the slave-only build elaborates. A line is a source line that
carries a Verilator line or branch point, and it is covered when one of them
is hit. A branch is each arm of an ``if`` (an implicit ``else`` included),
each ``case`` item and each side of a ``?:``. The target is 90% of the lines
and 90% of the branches over the whole RTL. ``make coverage`` fails under it,
when a cover point has no hit, or when the data or a run's data file is
missing. The annotated sources are left in ``build/coverage/annotate``.

Exclusions are listed in ``dv/coverage/exclusions``, each with its reason and
the text of its line, which the check finds again when the line moves. An
exclusion whose text is not found, or whose point was hit, fails the check.
There are four:

- The default arm of the state machine in ``vp_cal_median``, whose state
  register is only ever loaded with the five named states.
- The ``else`` arm of the saturating update cycle count in ``vp_servo``. An
  update always ends after its four multiplications and the loop stages, less
  than 100 cycles after it starts, so the count never reaches 255.
- The default arm of the calibration field writes in ``vp_ptp_rx``. They are
  written only for a TLV of ours, whose lengthField must be 22, so its words
  after the subtype are exactly the named positions 5 to 12.
- The ``else`` arm after ``active_r`` in the frame sequencer of
  ``vp_osc_spi``. The arms before it take ``start_r`` and ``idle``, which is
  neither ``start_r`` nor ``active_r``, so ``active_r`` is always set there.

Over the RTL of Vireo-PTP 99.6% of the lines and 99.2% of the branches
are covered, and all 271 cover points are hit, each register and counter
bin of the covergroup counted as one (``make coverage``).

=============================  ===============  ===============
File                                     Lines         Branches
=============================  ===============  ===============
``rtl/lib/vp_afifo.v``            84/84 100.0%     30/30 100.0%
``rtl/lib/vp_crc32_d16.v``          8/8 100.0%       0/0 100.0%
``rtl/lib/vp_dmtd_sampler.v``       5/5 100.0%       2/2 100.0%
``rtl/lib/vp_gray_sync.v``        41/41 100.0%       8/8 100.0%
``rtl/lib/vp_hold_xfer.v``        22/22 100.0%       8/8 100.0%
``rtl/lib/vp_ram_dp.v``             6/6 100.0%       4/4 100.0%
``rtl/lib/vp_rst_sync.v``           7/7 100.0%       2/2 100.0%
``rtl/lib/vp_sync2.v``              7/7 100.0%       2/2 100.0%
``rtl/vp_cal.v``                225/225 100.0%     55/55 100.0%
``rtl/vp_cal_div.v``              27/27 100.0%       8/8 100.0%
``rtl/vp_cal_median.v``           49/49 100.0%     17/17 100.0%
``rtl/vp_cal_mul.v``              26/26 100.0%       8/8 100.0%
``rtl/vp_csr.v``                225/225 100.0%     80/80 100.0%
``rtl/vp_csr_count.v``              9/9 100.0%       8/8 100.0%
``rtl/vp_csr_read.v``           165/165 100.0%   102/102 100.0%
``rtl/vp_dmtd.v``                 95/95 100.0%     24/24 100.0%
``rtl/vp_dmtd_avg.v``             39/39 100.0%     12/12 100.0%
``rtl/vp_dmtd_chan.v``            68/68 100.0%     22/22 100.0%
``rtl/vp_dmtd_pair.v``            79/79 100.0%     36/36 100.0%
``rtl/vp_dmtd_stamp.v``           51/51 100.0%     20/20 100.0%
``rtl/vp_mac.v``                  38/38 100.0%       9/10 90.0%
``rtl/vp_mac_link.v``             50/50 100.0%     16/16 100.0%
``rtl/vp_mac_rx.v``             223/223 100.0%     68/68 100.0%
``rtl/vp_mac_stamp.v``          114/114 100.0%     28/28 100.0%
``rtl/vp_mac_tx.v``             147/147 100.0%     46/46 100.0%
``rtl/vp_osc.v``                  80/80 100.0%     24/24 100.0%
``rtl/vp_osc_spi.v``              70/70 100.0%     23/23 100.0%
``rtl/vp_ptp.v``                  10/10 100.0%       6/6 100.0%
``rtl/vp_ptp_master.v``         129/129 100.0%     40/40 100.0%
``rtl/vp_ptp_rx.v``             260/260 100.0%   107/107 100.0%
``rtl/vp_ptp_slave.v``          247/247 100.0%      85/86 98.8%
``rtl/vp_ptp_tx.v``             184/184 100.0%     24/24 100.0%
``rtl/vp_servo.v``              179/179 100.0%     51/51 100.0%
``rtl/vp_servo_ext.v``           104/105 99.0%      31/32 96.9%
``rtl/vp_servo_fsm.v``           318/326 97.5%      89/92 96.7%
``rtl/vp_servo_loop.v``           23/23 100.0%      16/18 88.9%
``rtl/vp_servo_mult.v``           39/39 100.0%      18/20 90.0%
``rtl/vp_servo_step.v``            40/45 88.9%       6/6 100.0%
``rtl/vp_tod.v``                  61/61 100.0%     20/20 100.0%
``rtl/vp_tod_ext.v``              76/76 100.0%     22/22 100.0%
``rtl/vp_tod_step.v``             81/81 100.0%     22/22 100.0%
whole RTL                      3711/3725 99.6%  1199/1209 99.2%
=============================  ===============  ===============

Invariants
----------

``dv/checkers/vp_invariant_checker.sv`` binds three checkers into every
top-level run and into the osc and tod unit benches. The time of day never
moves backward except by a commanded step, and each step or set that shows is
the oldest waiting request, with a software request replacing a waiting one
of its kind as vp_tod takes them. The servo consumes only complete exchanges,
each released in sequence order, and the checker clears the last release
where the Sync order rule of the protocol engine clears it. Every DAC code
respects the clamp and the per-update slew with the configuration that the
limit stage read, two cycles before chip select is seen low. Each unit also
has its own bound checker in ``dv/checkers``.

A checker asserts only what the specification guarantees for every input it
allows. Registers can be written and resets asserted in any cycle, and the
values sent by the link partner are bounded only by the receive checks. A
record's t4 - t1 therefore carries no bound, while t3 - t2, between two local
stamps, stays below one second. The run count of a DDMTD channel is checked
against H as the channel's last sample used it, because the ext channel takes
one sample in 25 helper cycles and a change of H reaches it only then. These
runs drive the cases at the edges of the rules:

=============================  ===============================================================
Run                            Case
=============================  ===============================================================
``osc/clamp_slew_zero``        SLEW of 0 with the last code outside a new clamp, so the code
                               stays where it is
``osc/clamp_min_above_max``    MIN above MAX, so every request loads MAX
``osc/config_at_take``         clamp, slew or SPI mode written in each of eight cycles after
                               a request
``tod/replace``                software commands a set and a step, the two again and then a
                               step, two cycles apart while a servo step waits, so the last
                               step replaces the one still waiting
``single_node/release_wrap``   counterexample 2 of the exchange protocol models, with a
                               Delay_Resp timeout of 2,000 cycles
``single_node/t4_before_t1``   four Delay_Resps with t4 1 to 10 us before t1, released and
                               calibrated with MEDIAN 1 and OUTLIER_BOUND all ones
``dmtd/hyst_toggle``           H written alternately to 128 to 255 and 1 to 40 every 300 to
                               2,500 ref cycles for 16 beats, with the 10 MHz running
``dmtd/hyst_ref_reset``        three ref resets, each while the ext channel counts a run of
                               100 at H = 200, returning H to its reset value of 32
=============================  ===============================================================

The two DDMTD runs use clocks without jitter, so that no slip comes from a
glitch, and they require at most one slip per channel and change of H, with
``dmtd_up_o`` high and both averages on the truth afterwards.

The checkers use no goto or non-consecutive repetition and no ``throughout``.
Verilator 5.052 does not count a goto match in the first cycle of a consequent
that follows ``|=>``, so it would hold such a window open one match too long.
A window of this kind is written as a counter in the checker with a plain
implication on it. ``a_step_record_waits`` counts the records after a record
that saw a DAC code step beyond ``VP_STAMP_STEP`` and requires the stamp phase
to stay unknown through the cycle in which the second of them is taken.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the proofs in ``dv/formal``. Each proof is
a wrapper that instantiates the real RTL module, at a small size where the
module has parameters, constrains its inputs only as the specification allows
and states the properties as immediate assertions on ghost state beside the
design. The same properties stand as concurrent assertions in the bound
checker of the module, so every simulation run that binds the checker checks
them too. Every proof also has a cover task that must reach its cover points,
so that a proof cannot pass because its assumptions leave nothing to check.

=======================  ===========================================================  ================  ================
Proof                    Property                                                     Engine            Reach
=======================  ===========================================================  ================  ================
``afifo:prove``          vp_afifo with 1-bit words and four entries, from the state   smtbmc bitwuzla   unbounded, k = 6
                         right after the reset handshake and with no later reset:
                         a freely chosen written word leaves at its own position
                         with its own data, so nothing is lost, duplicated or
                         reordered, a word is read only after it was written, and
                         a write goes only into a free entry
``afifo:bmc``            the same with two entries and resets of either side at any   smtbmc bitwuzla   depth 30
                         time, and nothing is written or read on a side that is in
                         reset or flushed
``afifo:startup``        the same as ``afifo:bmc`` from the power-up reset             abc bmc3          depth 32
``afifo:clock_stop``     the same with both clocks free, so either can stop or run    abc pdr           unbounded
                         at any rate against the other
``hold_xfer:prove``      vp_hold_xfer: one delivery per accepted request, no request  abc pdr           unbounded
                         while one is crossing, the delivered word is the requested
                         one and the held word does not change while it crosses
``gray_sync:prove``      vp_gray_sync: the source Gray count changes by at most one   abc pdr           unbounded
                         bit per source cycle, a clear returns it to zero, and it is
                         always the Gray code of the binary count
``ptp_slave:prove``      exchange assembler: a record holds t1 and t2 of its          smtbmc bitwuzla   unbounded, k = 6
                         sequenceId and t3 and t4 of the Delay_Req that its slot
                         sent, t2 and t3 carry the current step and link epochs, t1
                         and t4 the master epoch of the stored TLV, neither t2 nor
                         t4 is coarse, a sequenceId is released at most once per
                         accepted Sync, each release is newer than the last
                         release still held, and the Delay_Req of a record was
                         chosen less than the wait limit of 3N cycles after its
                         Sync was committed (N = 2^2 in the proof)
``ptp_slave:progress``   a complete slot is released or discarded within 6 cycles     smtbmc bitwuzla   unbounded, k = 10
``osc:prove``            vp_osc: every code loaded into either shifter is within      smtbmc bitwuzla   unbounded, k = 4
                         SLEW of the last code sent and within the clamp (exactly
                         MAX when MIN is above MAX), unless the slew still holds it
                         on its way into the clamp, and the last code output is the
                         last code sent
``tod:prove``            vp_tod: the time advances by the increment of the trim two   smtbmc bitwuzla   unbounded, k = 3
                         cycles back, and otherwise changes only to exactly the
                         oldest waiting step or set, with ``tod_stepped_o``,
                         ``srv_step_ack_o`` and the epoch in step with it
=======================  ===========================================================  ================  ================

The make target of every row is ``make formal``. A proof by k-induction, with
the k given under Reach, holds at every depth. The FIFO, assembler and
time-of-day proofs carry helper assertions that tie the ghost state to the
design state, which the induction needs. The request and transmit-stamp pairing of the assembler is
taken from the slot that the design chose for the Delay_Req, so that part of
the record check trusts the design's slot choice.

The inputs are constrained as follows.

=======================  ===================================================================
Proof                    Assumptions
=======================  ===================================================================
``afifo``                both sides start in reset (``startup``) or right after the
                         handshake (``prove``, ``bmc``), no reset follows it in
                         ``prove``, the writer honours ``wr_full_o``, and
                         neither clock has three rising edges between two of the other
                         (both clocks run at 62.5 MHz), except in ``clock_stop``
``hold_xfer:prove``      both sides start in reset, clocks and resets otherwise free
``gray_sync:prove``      source events at least two source cycles apart
``ptp_slave``            receive commits at least 2 cycles apart (8 for ``progress``),
                         a frame result is good only while the engine is enabled, a
                         Delay_Req is chosen only while requested with ids counting up,
                         its transmit stamp arrives after it and before the next one,
                         no slot lives through a wrap of the Delay_Req ids (the
                         timeouts of the exchange models), and for ``progress``
                         ``rec_ready_i`` high
``osc:prove``            power-on reset first
``tod:prove``            reset first
=======================  ===================================================================

In the assembler proof the stamps, timestamps and transmit stamps carry their
own sequenceId, epochs and coarse flag in low bits that the assembler only
stores, so the released record shows where each part came from. A receive
stamp also carries the cycle of its commit and a transmit stamp the cycle in
which its Delay_Req was chosen, from a free-running count of the proof.

The helper assertions that close ``afifo:prove`` hold only after the
handshake, so with both clocks bound to 62.5 MHz a reset of either side is
checked by ``afifo:bmc`` and ``afifo:startup`` alone. ``afifo:clock_stop``
checks resets of either side without a depth bound and without the clock
bound, from the power-up reset. Depths are counted in
solver steps, in which each clock edge takes at least two steps.
``afifo:bmc`` starts in the state that the reset handshake leaves, with both
sides up and the FIFO empty, so that its depth is spent on traffic and on
later resets. Its cover task reaches a tracked word read back at step 11, a
full FIFO at step 16, and words read after a new handshake that follows a
write side reset at step 27 and a read side reset at step 29.
``afifo:startup`` checks the same properties through the handshake after the
power-up reset.

``afifo:clock_stop`` found the stale session of review case C1 (see the
design review) and passes with the beat rule of the Resets section of the
Ethernet MAC. It took 273 s of processor time (457 s on a loaded machine),
and ran out of 900 s once when the machine was shared with layout runs,
which is why the default time limit of a task is 1800 s.

Each task runs within ``VP_FORMAL_TIMEOUT`` seconds (1800 by default) in
``build/formal/PROOF/TASK``, two at a time under ``make formal``
(``VP_FORMAL_JOBS``) and one to a slot of the shared pool under ``make ci``. The target prints
one line per task and fails when a task fails, is undecided, times out, ends
with an error or leaves no status file, unless it is listed as a known
failure.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the planted faults. ``make mutants`` applies
each row of a unit listed in ``dv/mutants/ci_units`` to a copy of the RTL and
runs the row's catching test on it. The copy is built without coverage. Under
``make ci`` the other rows of a bench start after its first row, so that they
take the objects of the unchanged files from ccache.

Rows are drawn by ``dv/mutants/draw.sh`` with shuf, half from lines that the
script classes as control and half from the rest. New rows are appended with
the next free ids, and the line and fault of a drawn row are never edited.
Rows M01 to M43 were drawn across the units, except the chosen rows described
at the end of this section. Rows M44 to M69 were drawn per unit, so that
every unit has at least eight rows, with these seeds:

=====  =====  ====  ==========
Unit   Count  Seed  Rows
=====  =====  ====  ==========
tod    8      1     M44 to M51
csr    6      1     M52 to M57
osc    4      1     M58 to M61
ptp    4      16    M62 to M65
cal    2      1     M66, M67
mac    2      1     M68, M69
=====  =====  ====  ==========

For ptp the draws of seeds 1, 2, 7 and 42 each took one or two lines of
``rtl/vp_ptp_slave.v``, which was being changed at the time, so seed 16 was
used, whose lines fall in the receiver, the master and the transmitter.

Each row names the run that should kill it. A row that no run can kill is
either proved equivalent by eqy (``dv/mutants/eqy/ID.eqy``) or waived with its
reason in ``dv/mutants/waivers``. Vireo-PTP has rows M01 to M69, 36 of them
on lines that the script classes as control, all in units listed in
``dv/mutants/ci_units``. 60 are killed and 9 proved equivalent, and none is
waived. Rows M70 to M99 of the same table are those of ``vp_xpcs`` and are
described in its own verification document (``doc/xpcs/verification.rst``).

=====  ====  ======================================================  =============
Unit   Rows  Catching runs                                           Equivalent
=====  ====  ======================================================  =============
cal    8     ``cal/basic``, ``cal/large``, ``cal/median``            M02, M04, M67
csr    9     ``csr/access``, ``csr/reset``, ``csr/unmapped``,
             ``csr/counters``
dmtd   9     ``dmtd/link_n10``, ``dmtd/offfreq``,
             ``dmtd/stamp_calm_n10``, ``dmtd/stamp_reset``,
             ``single_node/dmtd_down``
mac    9     ``mac/tx_abort``, ``mac/rx_phase``,                     M06, M68
             ``mac/rx_reset_first``, ``mac/rx_random_2``,
             ``mac/tx_second``
osc    8     ``osc/por``, ``osc/holdover``, ``osc/clamp``,
             ``osc/slew_fast_writes``
ptp    9     ``ptp/codec_master``, ``ptp/sync_after_reset``,
             ``ptp/timestamp_range``, ``ptp/drops``
servo  8     ``servo/master_align``,                                 M03, M11, M39
             ``servo/master_tod_step``,
             ``servo/master_step_small``,
             ``servo_smoke/acquire_plus20``,
             ``servo_smoke/master_ext_minus20``
tod    9     ``tod/trim``, ``tod/collide``, ``tod/period``,          M45
             ``tod/steps``, ``tod/ext_reset``
=====  ====  ======================================================  =============

Two of the drawn rows needed a new run. ``tod/ext_reset`` captures an
external PPS stamp, resets the unit and checks that the stamp and the 10 MHz
pattern read zero after the reset and that the next capture is stamped as
usual, as the Reset section of the time of day specification requires (M46
leaves reset with the stamp seconds at all ones). ``mac/tx_second`` places
the SFD of one frame each from 24 ns before a second to 8 ns after it. At 16 ns before, the transmit stamp lands
exactly on the second and must carry into the seconds (M69 compares the
nanoseconds with greater-than).

M67 subtracts 2^33 instead of adding it in the divider's 34-bit
denominator, which gives the same value. M68 sets the reset value of a register that is read
only while ``pend_end_r`` is set, and ``pend_end_r`` is set in the cycle that
loads it. Its eqy run starts both copies from the reset state, taken with
``async2sync`` and a one-cycle ``sim -w`` of the reset, and uses pdr alone,
because from an arbitrary state the register can differ with ``pend_end_r``
set, and the sat strategy does not take the initial state.

M03, M04 and M39 also set the reset value of a register that is read only
after a later load, and their eqy runs start from reset in the same way. M04
sets ``fiber_mm_r``, which is read only in ST_TEST, and ST_TEST is entered
only from ST_FIBER, which loads it. M03 and M39 set the window time and the
10 MHz pattern of a pending external capture. Both reach ``pps_ok_r`` only
with ``cur_r``, and ``cur_r`` is set only from a pending capture that loaded
them. ``quarter_r`` reaches the outputs only with ``pps_ok_r`` or through
``ext_init_r`` of vp_servo_fsm, which rises the cycle after ``pps_ok_r``, so
these two proofs are of the whole vp_servo. The units
are flattened and the bits of each signal are joined into one partition
(``join *``), which keeps each run between 3 and 4 minutes with two jobs.

M45 keeps a PPS due instant valid when it lands exactly on the next second.
The due instant then fires in the same cycle as the second, which wins, so the
output does not change. The argument relies on ``threshold_r`` being 10^9 x
2^16 less ``inc_r``, so its eqy run leaves ``due_ns_r``, ``threshold_r``,
``inc_r`` and the adders between them unmatched, which keeps them inside the
partition of ``pps_fire``. It also starts from reset and takes about 70
seconds.

The stamp block has rows M35 to M38. Two were drawn from
``rtl/vp_dmtd_stamp.v`` and two were chosen on the moved flag of F5: one
drops the flag's hold between records (M37) and one sets it at reset (M38).
A reset value of the flag shows only when the first sample after a ref reset
carries no usable rx edge, because that sample is a loss whose record clears the
flag. ``dmtd/stamp_reset`` therefore stops the rx clock across the reset. The
external reference capture of the servo has rows M39 to M42. Two were drawn
from ``rtl/vp_servo_ext.v`` and two were chosen on the step rule, so that a
step keeps the waiting stamp (M41) or the capture that no update has taken
(M42). ``servo/master_tod_step`` steps at random points and does not catch
M41. By reasoning, a stamp paired across a step changes an output only when
the step keeps the gap within the check and is close enough to whole 10 MHz
periods for the edge offset to stay within 18 ns, and only in an update of
EXT_SETTLE or EXT_STEP that would take a capture. ``servo/master_step_small``
builds that case. It waits with the count complete in EXT_SETTLE and then in
EXT_STEP, where no capture has come, and steps the time by one to four 100 ns
periods and a fraction between a stamp and its pattern, between the two
patterns of one stamp, or after a capture was used, with a step that brings
the used stamp back within the gap. The model then forms no capture, and the
mutant changes the state or raises a step request in each of the four cases
at both N. M43 ties the stamp block's ``dmtd_up_i`` high, which
``single_node/rst_dmtd`` does not see because the falling rx average also
clears the calm count. ``single_node/dmtd_down`` holds the average invalid
with a large averaging exponent before the dmtd reset, so only ``dmtd_up_i``
can clear the count.
