# Vireo-PTP

Vireo-PTP is a hardware-only time-transfer core for one 1000BASE-X fiber
port. It runs a fixed-role, two-step subset of IEEE 1588-2019 in logic,
measures the phase between the recovered and the local clock with a DDMTD
detector (0.977 ps steps at N = 2^14), and steers a local and a helper VCXO
with fixed-point loops, so that a slave's time follows its master's. There is
no processor: a node leaves reset and locks with no register access.

In release 1.0 every unit was laid out with every net routed, no router DRC
violation and no negative slack at either corner, and nothing listed under
Known issues corrupts data or hangs. This version adds to it a limit on how
long a slave holds a Delay_Req, a rule for a software step during the
master's alignment to the external PPS, frames whose fields are all taken
when the frame is chosen, a link level crossing that an rx reset cannot
raise, delay bounds on the DDMTD sampler taps with their sign-off, and the
first companion block, `vp_xpcs`, a timestamping 10GBASE-R PCS used alone
(its own section below). The units changed since release 1.0 were laid out
again.

```
                  +---------------------------------- vp_top -----------------------------------+
   GMII-16 rx --->| vp_mac rx -[async fifo]-> vp_mac -> vp_ptp -> vp_cal -> vp_servo -> vp_osc  |---> SPI DACs
   GMII-16 tx <---| vp_mac tx <------------------------ vp_ptp                |                 |
                  |    ^ time of day, stamp phase                             | step            |
  ext 10M, PPS -->| vp_tod <--------------------------------------------------+                 |---> pps_o
clk_rx, clk_ref ->| vp_dmtd (helper domain) ------------ per-beat samples --> vp_servo          |
  APB4 ---------->| vp_csr: registers, counters, interrupts (all units)                         |---> irq_o
                  +-----------------------------------------------------------------------------+
```

The RTL is Verilog-2005 in eight units under `rtl/`, with shared
definitions in `rtl/include/` and crossing wrappers in `rtl/lib/`. The
specification is `doc/interface.rst`, the architecture `doc/architecture.rst`,
the design review table `doc/design_review.rst` and the verification plan
`doc/verification_plan.rst`. Software sees the registers through
`sw/vp_regs.h`.

## Features

- GMII-16 receive and transmit at two octets per cycle, SFD in either lane,
  16-bit parallel CRC-32, runt, giant, PHY error and overflow detection, a
  16-word asynchronous receive FIFO that restarts after a reset of either
  side only once both sides have flushed, even with the rx clock stopped,
  receive timestamps taken on both ref
  edges, with the capture chosen from the newest DDMTD sample and refined by
  the averaged phase only while the phase at the stamp is known.
- Master: two-step Sync and Follow_Up, Delay_Resp with a queue of two,
  Announce, and a calibration TLV in Signaling with the master epoch, the
  fixed delays, the bit slide and the frequency trim. Every field of a frame
  sent by either role is taken in the cycle in which the frame is chosen.
- Slave: follows the first master, at most one Delay_Req per Sync (none
  while the other slot waits for its Delay_Resp, held back while its own
  frequency has just been moved, and given up after three beats, so t2 to t3
  of a record stays within four beats), an exchange assembler with two Sync
  slots that releases a whole t1 to t4 record or nothing, timeouts,
  master-restart detection, and 15 drop reasons and the Delay_Req wait limit
  each counted.
- Time of day with 48-bit seconds, 30-bit nanoseconds and a 16-bit fraction,
  frequency trim, atomic steps with a sub-cycle part, and a PPS output at
  whole seconds or a programmed period.
- DDMTD detector with deglitchers, centre-of-window tags, beat periods, slip
  flags and 2^k averaging, for the rx clock and an external 10 MHz.
- Calibration of the one-way delay from the round trip, the fixed delays, both
  bit slides and the fiber asymmetry (ratio by a sequential divider), with a
  median-of-N outlier filter, and the sub-cycle offset corrected for the
  frequency trim between the stamps.
- Helper, frequency and phase PI loops on one sequential multiplier, with
  acquire, track, holdover and relock, and a master mode that disciplines to
  the external 10 MHz and PPS.
- Two SPI DAC masters with clamp and slew limit against the last code sent,
  a holdover average, and an output stage that only the power-on reset clears.
- APB4 registers whose reset values come from top-level parameters (all but
  CTRL.DAC_MANUAL, CTRL.PPS_PERIOD, CTRL.SERVO_EN and the SET and STEP
  words), 33 saturating counters, and a level interrupt.
- Build options: `VP_MASTER_EN = 0` and `VP_EXTREF_EN = 0` give the
  slave-only build. `VP_DMTD_LOG2` sets the helper ratio (14 shipped).

## Build and test

The test command is `bash .ci/run`, which installs the Debian packages it
needs (tshark, zlib1g-dev, ccache) and runs `make ci`. The machine image
provides Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with its
solvers, Icarus Verilog and the OpenROAD flow.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and slave-only builds and on vp_xpcs |
| `make elab` | Yosys on both builds and on vp_xpcs: no latch, loop, undriven or multiply driven net |
| `make test` | the self-tests of both C models and every bench in `dv/units`, `dv/top`, `dv/xpcs/units` and `dv/xpcs/top`, built with line and user coverage |
| `make coverage` | merges the coverage data of the Vireo-PTP benches of `make test`, applies `dv/coverage/exclusions` and fails under 90% of lines or branches or on a cover point with no hit |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the planted faults of the units in `dv/mutants/ci_units` |
| `make ci` | lint, elab and the model's self-test, then the benches of `make test`, the mutant rows and the formal tasks from one pool of cores, then coverage |
| `make model` | the Murphi models of the exchange protocol (not in CI) |
| `make synth` | OpenROAD flow synthesis of the whole design for IHP SG13G2, timing at both corners, the DDMTD tap and SFD capture figures against their budgets (`doc/architecture.rst`, Timing constraints) and the area per unit (not in CI) |
| `make synth-xpcs` | the same for vp_xpcs from `syn/xpcs/config.mk` and `syn/xpcs/constraint.sdc`; fails on negative setup slack (not in CI) |
| `make pnr` | OpenROAD flow layout of each unit from `syn/config.mk` and `syn/constraint.sdc`, then the sign-off table of `syn/pnr_report.sh` with the DDMTD tap and SFD capture figures (not in CI; half an hour to two hours a unit; `UNITS="vp_osc vp_tod"` picks units) |
| `make netlist` | the two-node gate-level test `dv/gate/tb_gate.sv` on the netlist of `make synth` in Icarus from an unknown state, and the same test on the RTL with the output traces compared (not in CI; run `make synth` first) |
| `make test-long` | the cold start at N = 2^14 (not in CI) |

The closed-loop tests run at N = 2^10 with gains scaled for it (the values
are in `doc/spec/servo.rst`), because one beat at 2^14 is 16,384 helper cycles
and a lock would take too long to simulate in CI. The shipped build uses
N = 2^14. The accuracy target at 2^14 runs on vp_dmtd alone, and the cold
start at 2^14 in `make test-long`.

The full design is about 137,000 cells, over the 40,000 up to which a block
is laid out whole, so `make synth` synthesizes and times the whole design and
`make pnr` lays out each of the eight units on its own from the one config
and SDC, at 62.5 MHz on the ref and rx clocks and 62.5 x 16384/16385 MHz on
the helper clock. In the layout of one unit, its ports that stay inside
vp_top get 30% of the period as maximum delay, 0.5 ns as minimum input delay
and 0 ns as minimum output delay. Paths between clocks are timed with a
maximum data path delay instead of being cut (see `doc/architecture.rst`,
Timing constraints).

The layout config replaces two settings of the flow's IHP SG13G2 platform.
The platform's vertical routing tracks at 0.42 um do not line up with the
0.48 um site, so nearly every placed cell needed its own pin access pattern,
and pin access and detailed routing took hours even for the smallest unit.
`syn/tracks.tcl` puts the tracks at the pitches of the technology LEF, which
line up with the sites and rows, and placement keeps free sites between
neighbouring cells. On vp_osc the pin access patterns fell from 1,380 to 81
and pin access from 17 CPU minutes to 36 CPU seconds, and the first pass of
the detailed router leaves a half to a third of the violations it left before
(vp_cal 13,434 against 32,877).

## Measured results

The simulation, coverage, proof and mutant figures below come from one
`make ci` run on a fresh clone of commit 9b3d204, whose RTL is that of this
version. Later commits fold three pairs of copied steps of the ptp testbench
into one task each (the ptp and ptp_slave benches were run again, 28 and 19
runs passed) and change documents and the wall limit of `make test-long`.
Synthesis ran on commit 6bff302, and the netlist check and the cold start at
2^14 on commit 9450c9d, both with the RTL and constraints of this version. The
layouts are listed below with their commits.

| Figure | Target | Measured | Make target (run) |
| --- | --- | --- | --- |
| 16-sample averaged phase error at 2^14, 10 ps rms jitter, 16 points | within +/-4 ps | 1.14 ps worst | `make test` (`dmtd/acc`) |
| raw sample error with a 20 ps metastability window | under 50 ps | 12.2 ps worst | `make test` (`dmtd_meta/acc_meta`) |
| slave PPS offset at 2^10, 10 us fiber, +/-20 ppm, 1% corrupted frames, 200 updates | mean within +/-150 ps, deviation under 40 ps | mean -2.6 ps, deviation 3.2 ps over 205 pairs | `make test` (`two_node/target2`) |
| lock from cold start | 2,000 samples | 475 samples | `make test` (`two_node/target3`) |
| relock after a 5 ms link loss in holdover | 500 samples, no step | 83 samples, no step | `make test` (`two_node/target3`) |
| lock from cold start at 2^14 | 2,000 samples | 743 samples; time of day mean 0.1 ps, deviation 3.6 ps over 20 beats | `make test-long` (`two_node_n14/r7`) |
| frame fields under a configuration write or a disable at every cycle across a frame, every message type of both roles | the old or the new value whole; the identity in force when the frame was chosen | every field of every frame as expected | `make test` (`ptp/cfg_pick`, `ptp/disable_pick`, `single_node/cfg_write_tlv`, `cfg_write_announce`, `cfg_disable_identity`, `cfg_disable_identity_slave`) |
| link seen from ref across an rx reset asserted at 320 offsets of a ref cycle, with routing delays of 1.0, 1.3 and 1.6 ns and of 0.5, 7.5 and 15.5 ns modelled | no link rise until the next real relock | none; the relock seen within 5 ref edges | `make test` (`mac/rx_reset_skew`, `rx_reset_skew_wide`) |
| coarse alignment after the first step | within +/-16 ns | PPS within +/-4 ps after the first step | `make test` (`two_node/e2e`) |
| bad records reaching the servo over 10,000 exchanges with 5% faults | none | none; all 8,847 released records equal the model's | `make test` (`single_node/robust`) |
| fine receive stamp error, rx clock 0.2 ppm off with the phase at the wrap | within 1 ns plus one average step | -0.098 ns worst at 2^10, -0.214 ns at 2^14 | `make test` (`stamp/wrap`, `stamp_n14/wrap`) |
| fine receive stamps with the rx clock +/-20 ppm off | none | none of 3,152 and 3,146 stamps | `make test` (`stamp/ppm_p20`, `stamp/ppm_m20`) |
| fine receive stamp error under local DAC loads, ramps and loads that return | within 1 ns plus one average step | 0.228 ns worst over seven runs | `make test` (`stamp/dac_load`, `cancel`, `ramp_4`, `ramp_short`, `stamp_n14/dac_load`, `cancel`, `ramp`) |
| worst released t2 and t4 against the plant, every two-node run, before and after lock | 1.001 ns | t2 270 ps, t4 254 ps | `make test` (`two_node/*`) |
| longest t2 to t3 of a released record, calm held low across several Syncs | four beats, 65,600 ns at 2^10 | 785.0 ns; 3 slots discarded at the Delay_Req wait limit while calm was low | `make test` (`two_node/dreq_wait`, `ptp_slave/dreq_wait`) |
| master PPS after a software step during EXT_STEP | as `r8_ext` | 7.97 ns and 7.95 ns after the external PPS on the two locks | `make test` (`two_node/r8_sw_step`, `servo/master_step_window`) |
| slave PPS offset with a master trim of one unit | as the second target | mean 2.5 ps, deviation 3.5 ps | `make test` (`two_node/s3_trim`) |
| master relock to the external reference after a 1 ms outage, and after a servo restart with the reference moved | locked again | 14.4 ms and 18.3 ms after the event; PPS output 8.0 ns after the external PPS, the time of day within 0.2 ns of it | `make test` (`two_node/r8_ext`, `r8_restart`) |
| line and branch coverage of the Vireo-PTP RTL | 90% each | lines 99.6% (3,711 of 3,725), branches 99.2% (1,199 of 1,209), four exclusions | `make coverage` |
| cover points of `doc/verification_plan.rst` hit | every point | 271 of 271 | `make coverage` |
| formal proofs | every proof passes | 16 of 16; depths in `doc/verification_plan.rst` | `make formal` |
| planted faults, units in `dv/mutants/ci_units` | every row killed, proved equivalent or waived with its reason | 99 rows (69 of Vireo-PTP, 30 of vp_xpcs): 86 killed, 13 proved equivalent, none waived | `make mutants` |
| runs of `make test` | every run passes | 406 passed (271 of Vireo-PTP, 135 of vp_xpcs), 0 failed; `mac/rx_lost` fails and is listed in `dv/known_failures` (Known issues) | `make test` |
| time of `make ci` | about 30 minutes on 8 cores | 3,147 s in `bash .ci/run` on 8 cores, which a layout, a synthesis and other simulations shared for its first 25 minutes (Known issues) | `make ci` |
| gate-level check of the whole design from an unknown state | exchange, registers and PPS pass; every control output known | passes in 1,131 cycles (173 s in Icarus); netlist and RTL outputs agree in all 1,120 traced cycles | `make netlist` |
| layout of every unit: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corner | every unit | 8 of 8 units; worst setup 0.223 ns (vp_dmtd, dmtd, slow, the bound of the sampler taps), worst hold 0.094 ns (vp_osc, ref, fast) | `make pnr` |
| DDMTD tap skew against the ref tap in the layout of vp_dmtd (`doc/architecture.rst`, Alignment budget) | at most 0.5 ns at a corner, a change of at most 50 ps between the corners | rx -15 ps slow, -9 ps fast, change 6 ps; ext -19 ps slow, -13 ps fast, change 6 ps | `make pnr` (vp_dmtd) |
| SFD count capture with the rx and ref clock latencies, layout of vp_mac | late at most 2.8 ns, early at least -2.8 ns | late 0.576 ns slow, 0.221 ns fast; early 0.220 ns slow, 0.090 ns fast | `make pnr` (vp_mac) |

`make synth` on the whole default design gives 139,323 cells and
2,184,774 um^2. Worst slack in ns, before clock-tree synthesis, where the
crossings are the maximum and minimum delays of the per-crossing
constraints and of the DDMTD sampler taps:

| Clock | Corner | Setup | Hold | Setup, crossings | Hold, crossings |
| --- | --- | --- | --- | --- | --- |
| clk_ref | slow | 7.470 | -0.074 | 2.307 | 0.301 |
| clk_ref | fast | 7.824 | -0.203 | 2.599 | 0.128 |
| clk_rx | slow | 11.013 | 0.288 | 7.459 | 0.319 |
| clk_rx | fast | 11.127 | 0.123 | 7.779 | 0.135 |
| clk_dmtd | slow | 10.363 | 0.288 | 0.313 | 0.247 |
| clk_dmtd | fast | 13.649 | 0.123 | 0.427 | 0.135 |

The negative hold is at output ports only (see Known issues). The clk_dmtd
crossing slack is that of the 0.5 ns bound of the sampler taps. With ideal
clocks and no wires the taps read 0 ns in this run, and the SFD capture
figures are 0.493 ns (slow) and 0.201 ns (fast) late, 0.309 ns and 0.131 ns
early. Area per unit from the same run, each unit with its submodules:

| Unit | Cells | Area (um^2) | Share |
| --- | --- | --- | --- |
| vp_mac | 7,211 | 165,621 | 7.6% |
| vp_ptp | 23,337 | 416,627 | 19.1% |
| vp_tod | 9,963 | 134,266 | 6.1% |
| vp_dmtd | 15,944 | 255,460 | 11.7% |
| vp_cal | 38,411 | 524,216 | 24.0% |
| vp_servo | 23,145 | 332,017 | 15.2% |
| vp_osc | 5,538 | 70,975 | 3.2% |
| vp_csr | 15,758 | 285,138 | 13.1% |
| reset synchronizers and ties | 16 | 455 | 0.0% |
| total | 139,323 | 2,184,774 | |

Layout (`make pnr`, one unit at a time from `syn/config.mk` and
`syn/constraint.sdc`). vp_mac and vp_dmtd ran on commit 6bff302, vp_ptp on
commit d98f0fe, vp_servo and vp_csr on commit 2c5aa87, and vp_tod, vp_cal and
vp_osc on commit c5fb827 of release 1.0. At each of these commits the unit's
RTL, the include and library files it reads and the constraints that select
its ports and pins are those of this version. Later commits changed other
units, the sign-off scripts and constraint lines that match nothing in that
unit. Figures are from `syn/pnr_report.sh`, slack in ns at the slow and fast
corners. Setup includes the recovery and hold the removal checks of the
synchronized resets:

| Unit | Cells | Area (um^2) | Utilization | DRC | Unrouted | Setup, slow / fast | Hold, slow / fast | Run time |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| vp_mac | 8,695 | 185,359 | 39.4% | 0 | 0 | ref 2.224 / 2.579, rx 6.823 / 7.511 | ref 0.322 / 0.108, rx 0.463 / 0.191 | 1,928 s |
| vp_ptp | 25,661 | 464,897 | 39.4% | 0 | 0 | ref 2.076 / 7.659 | ref 0.461 / 0.190 | 5,514 s |
| vp_tod | 10,315 | 141,255 | 37.0% | 0 | 0 | ref 6.144 / 9.265 | ref 0.341 / 0.158 | 2,923 s |
| vp_dmtd | 16,283 | 262,847 | 36.8% | 0 | 0 | ref 6.186 / 9.251, dmtd 0.223 / 0.387 | ref 0.439 / 0.200, dmtd 0.314 / 0.192 | 3,456 s |
| vp_cal | 40,099 | 566,445 | 37.8% | 0 | 0 | ref 1.505 / 5.293 | ref 0.461 / 0.191 | 8,885 s |
| vp_servo | 24,900 | 356,426 | 37.3% | 0 | 0 | ref 6.230 / 9.319 | ref 0.402 / 0.188 | 5,093 s |
| vp_osc | 5,583 | 70,987 | 35.8% | 0 | 0 | ref 5.403 / 9.931 | ref 0.309 / 0.094 | 1,751 s |
| vp_csr | 18,490 | 313,630 | 38.8% | 0 | 0 | ref 1.760 / 7.540 | ref 0.319 / 0.193 | 7,629 s |

Each run shared the 8 cores of one machine with other layouts and with
simulations, with two or three threads, so the run times are those of a
loaded machine. The clk_dmtd setup slack of vp_dmtd is that of the 0.5 ns
bound of the sampler taps. In the crossing reports of the two units with more
than one clock (vp_mac and vp_dmtd), every path between clocks meets its
maximum and minimum delay at both corners.

## Known issues

- The design is laid out unit by unit (Build and test). The wiring between
  the units, the top-level reset synchronizers and the clock trees of the
  whole block have not been laid out or timed after routing. Each unit's
  ports that stay inside vp_top carry 30% of the period as their budget.
  The DDMTD tap skews and the SFD capture figures of the sign-off cover the
  paths inside vp_dmtd and vp_mac, not the wiring from the clock inputs of
  vp_top to them, and `make synth` reads the taps as zero with ideal clocks.
- The accuracy figures come from simulation with zero delays. The alignment
  budget gives a third of the +/-150 ps to the change of the tap skews of
  both nodes (`doc/architecture.rst`), and `two_node/target2` still checks the
  whole +/-150 ps without them.
- `mac/rx_lost` fails and is listed in `dv/known_failures`. With the ref
  clock reading far slower than the rx clock writes, outside the 62.5 MHz of
  the specification, a second end word that arrives while one waits loses
  its frame, as `doc/spec/mac.rst` allows, and the next start of frame then
  leaves the FIFO against the lost frame's timestamp. The bound checker's
  `a_rx_fnum_order` forbids that and stops the run. The protocol engine
  drops a frame without a receive timestamp of its own (TS_MISMATCH).
- Weaknesses found by review, probes and reasoning, with no failing run:
  - Rule F5 and the calm output compare the local code with the code of the
    newest record, and remember every code more than `VP_STAMP_STEP` away
    until the next record. A ramp of just under `VP_STAMP_STEP` per beat is
    therefore not seen by F5, and rules F3 and F4 alone bound its error: the
    probe runs `stamp/ramp_4`, `stamp/ramp_short` and `stamp_n14/ramp`
    stay within 0.155 ns of the truth against the 1 ns bound.
  - After a load that moves the code by more than `VP_STAMP_STEP`, even one
    that returns, the calm output waits for two records before its count of
    6(N+1) cycles, so the slave's Delay_Req can wait up to about three beats
    more.
  - A software step that comes while an update in EXT_STEP has taken its
    PPS capture and waits for its own step to be acknowledged cannot
    withdraw that step, since `vp_tod` already holds it. The servo stays in
    EXT_STEP and takes the step again from the next usable capture, so the
    stale step is corrected one PPS later (`doc/spec/servo.rst`,
    `servo/master_step_window`, `two_node/r8_sw_step`).
  - The receive checks of vp_ptp compare the domain, the destination MAC
    and the TLV ids of a frame with the configuration as the frame arrives,
    so a write of these registers during a received frame applies to that
    frame.
  - The cycle-phase rule of vp_cal assumes that the Sync correctionField
    carries only t1's fraction, which holds on this point-to-point link but
    not through a transparent clock.
  - A ref reset while the rx clock is stopped lets the rx side of the
    receive FIFO accept up to two words of the ended session. The ref side
    flushes them and the frame is dropped (`doc/spec/mac.rst`, Resets). The
    FIFO's beat handshake can miss a beat when one clock runs at about twice
    the other's rate, outside the 62.5 MHz of the specification, which only
    delays the handshake. The SFD count crossing (vp_gray_sync) has no
    clock-stop proof.
- The exchange protocol was model-checked after the vp_ptp RTL was written,
  not before. `make model` decides each of its three runs within its five
  minutes with two threads, on a machine shared with other work: the message
  model at full size to depth 26 (5,427,637 states, 38 s), the message model
  at a small size complete but without the slave's own epoch changes
  (16,979,809 states, 144 s) and the assembler model to depth 26 (292,030
  states, 95 s). The depth of the bounded runs and the epoch changes left out
  are what the models do not cover (`doc/spec/ptp_model.rst`). Of the probes
  of `dv/model/murphi/run.sh probes`, `no_stamp_first` sometimes stops first
  at another violation with two threads and then fails.
- Coverage holes remain in vp_servo_fsm, vp_servo_ext, vp_servo_loop,
  vp_ptp_slave (an age counter that saturates only after about 69 s) and
  vp_mac (a credit count at its top, reached only by `mac/rx_lost`).
- `make netlist` forces the slave's calm flag high when reset is released,
  because the first Delay_Req would otherwise wait 6(N+1) = 98,310 ref
  cycles, about two hours of gate-level simulation in Icarus. It runs with
  zero delays, so it checks logic and reset, not timing.
- `make synth` shows negative hold slack at the ref outputs of the whole
  design (61 endpoints at the slow corner, 62 at the fast one) before
  clock-tree synthesis, where a flop drives a port with a -0.3 ns minimum
  output delay. Hold is repaired in the layout, where every unit has
  positive hold at both corners.
- `make ci` took 3,147 s on 8 cores, over its half hour, on a machine that a
  layout, a synthesis and other simulations shared for its first 25 minutes. Most of the time is the
  planted faults (99 rows, each a build of its bench), the vp_xpcs benches
  and the long servo and exchange runs (`servo/master_step_window`,
  `ptp_slave/held_slot_wrap`).
- The reset value of CTRL.PPS_PERIOD is 0 and has no parameter, so a PPS at
  a programmed period needs one register write. Locking needs none
  (`two_node/noapb`).

## vp_xpcs, a timestamping 10GBASE-R PCS

`vp_xpcs` is the first companion block of Vireo-PTP and is used alone: a
10GBASE-R PCS (IEEE 802.3 Clause 49) between a 64-bit XGMII at 156.25 MHz and
a 64-bit SerDes at 161.1328125 MHz, which timestamps the start of every frame
in both directions at the line's reference plane. The bit slip of block lock,
the phase of each gearbox, the lane of the start and the crossing FIFOs are
removed exactly from every timestamp, because each one is taken on the SerDes
side from the time of day sampled at the very edge that launched or registered
the word with the timestamp point, and the bit within the word is interpolated
between that edge's time and the next one's. It shares with Vireo-PTP only the
wrappers of `rtl/lib`.

```
               +------------------------------------ vp_xpcs -------------------------------------+
 XGMII tx ---->| ts_ret -> elastic fifo =|= encoder -> scrambler, test patterns, 66:64 gearbox ---- |---> serdes_txd
 txts <--------| ts_ret <==[result fifo]== transmit timestamp <- block position, tod_tx           |<--- tod_tx
 XGMII rx <----| elastic fifo <=|= receive timestamp <- decoder <- 64:66 gearbox, lock, BER,     |<--- serdes_rxd
               |                                                  descrambler, pattern checkers   |<--- tod_rx, ready
 APB4, irq <-->| csr <== status, event counts, configuration crossings ==> tx and rx               |
               +----------------------------------------------------------------------------------+
```

The RTL is in `rtl/xpcs/` with its file list `rtl/vp_xpcs.f` and the
definitions `rtl/include/vp_xpcs_defs.vh` and `vp_xpcs_regs.vh`. The
specification is `doc/xpcs/interface.rst`, the architecture and unit
interfaces `doc/xpcs/architecture.rst`, one document per unit beside them,
and the register header `sw/vp_xpcs_regs.h`. Its review rows (X1 to X5 and
V1 to V3) are in `doc/design_review.rst`.

### Features

- Clause 49 transmit and receive state machines, every block format, invalid
  XGMII words to error blocks and invalid or out-of-order blocks to error
  characters, with the errored blocks counted.
- Scrambler and descrambler, 66:64 and 64:66 gearboxes, block lock with bit
  slip, the BER monitor with its 125 us window, and local fault on the receive
  output while the link is not up.
- Test patterns: pseudo-random with seeds A and B and the data pattern
  select, PRBS31 and square wave, with the pseudo-random, PRBS31 and
  scrambled idle checkers and their error count.
- Two 32-word elastic FIFOs that insert or delete one column outside a frame,
  keep every gap at five octets or more with the terminate counted, delete
  repeated ordered sets and insert idles after ordered sets, and realign a
  start between lanes 0 and 4 with its mark or timestamp. An overflow or
  underflow ends the frame in flight with an error word, recentres and is
  counted.
- Timestamps of every start in both directions, normalized across a second,
  with the transmit and receive SerDes delays in registers. Every transmit
  request is answered once, in order, on a valid/ready port, with its time or
  a not-sent reason, and a lost flag after an answer dropped on a full FIFO.
- A low receive-ready resets the rx domain without a clock, and the xgmii side
  reports the rx side down from the ready, an rx clock activity monitor and the
  rx domain's own flag.
- APB4 registers with Clause 45 latched status, clear-on-read BER and
  errored-block counts, 17 saturating event counters and a level interrupt.

### Build and test

`make lint`, `make elab` and `make test` (and so `make ci`) include vp_xpcs:
`lint-xpcs` and `elab-xpcs` run Verilator `-Wall`, slang and Yosys on
`rtl/vp_xpcs.f`, `model-test` runs the self-test of its C model
(`dv/xpcs/model`), and its benches are the unit benches in `dv/xpcs/units` and
the top-level benches `dv/xpcs/top/xpcs_top` (C reference model over DPI,
a far-end transmitter, a bit-level line, a transmit line monitor, time-of-day
models exact at every edge, pcap capture decoded by tshark) and
`dv/xpcs/top/xpcs_reset` (directed resets and answer order). Its planted
faults (rows M70 to M99) run with the others in `make mutants`. Coverage in
`make coverage` counts the Vireo-PTP benches only. `make synth-xpcs`
synthesizes and times vp_xpcs (not in CI).

### Measured results

The simulation figures come from the runs named below (seeds in the runs
files), in one `make ci` run with the Vireo-PTP figures above. The figures of
`make synth-xpcs` come from one run on commit 9450c9d, with the RTL of this
version.

| Figure | Target | Measured | Make target (run) |
| --- | --- | --- | --- |
| line rate: one word a cycle both ways, frames 64 to 16,000 octets back to back with the deficit idle count, each pair of clocks at -200, 0 and +200 ppm | no frame lost, reordered or corrupted, no FIFO fault, every delivered gap five octets or more | 452 to 652 frames each way per run, none lost or corrupted, no FIFO fault, smallest gap 5 octets, up to 251 deletions per run | `make test` (`xpcs_top/x5_line_rate_nominal`, `_xgmii_fast`, `_xgmii_slow`, `line_rate_xgmii_p200`, `_m200`) |
| timestamps at every slip 0 to 65, every gearbox phase, both lanes, both directions, each clock at -100, 0 and +100 ppm, across a second | error against the line model within one unit of 2^-16 ns | -0.984 to 0 units over 7,542 receive and 9,389 transmit timestamps, all 64 bits of both lanes on receive and all 32 gearbox phases of both lanes on transmit, 66 relocks | `make test` (`xpcs_top/x1_ts_nominal`, `x1_ts_p100`, `x1_ts_m100`, `x1_ts_mixed`) |
| timestamps across a step of the time of day | 63 x the unit-interval error + 1 unit, 42 units at 100 ppm | 39.1 units worst of 21 | `make test` (`xpcs_top/ts_tod_steps`) |
| timestamp unit alone, exact integer truth at every bit, steps and the 2^48 s wrap | (-1, 0] units | passes, 21 runs | `make test` (`xpcs_ts/*`) |
| block lock from every starting bit offset | the bound of the gearbox document | 174 to 240 xgmii cycles from ready | `make test` (`xpcs_top/lock_every_offset`, `x1_ts_*`, `x2_cut_clock_stopped`) |
| loss of lock and relock at a new word boundary, cut with the rx clock stopped | no errored frame after lock; status, latched bits and interrupt report the loss | passes | `make test` (`xpcs_top/lock_loss_relock`, `x2_cut_clock_stopped`) |
| hi_ber by the Clause 49 rules and its 125 us window | set at 16 invalid headers in a window, cleared by a window with fewer | 15 headers set nothing, 16 set it, held 35,007 rx cycles | `make test` (`xpcs_top/hi_ber_window`, `xpcs_gear/ber*`) |
| test patterns through the line into their checkers | zero errors clean, injected errors counted as specified | 0 clean; PRBS31 30 errors for 10 bit errors; pseudo-random 18 for 10 | `make test` (`xpcs_top/tp_*`, `xpcs_gear/*`) |
| continuous local and remote fault streams at 200 ppm for 1 ms, past the FIFO drift time | no overflow or underflow | none, 52 to 63 column changes per run | `make test` (`xpcs_top/x3_fault_streams_xgmii_fast`, `_slow`) |
| every not-sent reason, answers in order, a held-off consumer | each tag answered once in order, lost flag seen | every reason seen, lost flag once, TS_LOST 4 | `make test` (`xpcs_top/x4_reasons`, `x4_fifo_fault_overflow`) |
| overflow and underflow forced at 2,000 ppm | frame in flight ends with an error word, counted | TX_OVERFLOWS 65, TX_UNDERFLOWS 17, every cut frame marked | `make test` (`xpcs_top/x4_fifo_fault_overflow`, `fifo_fault_underflow`) |
| each domain reset alone in mid-traffic, an access in the first cycle after | as the specification's Resets table | passes | `make test` (`xpcs_top/reset_xgmii`, `reset_tx`, `reset_rx`, `xpcs_reset/*`) |
| short xgmii reset pulses at every offset after a requested frame (V1) | no answer shifted | 328 pulses, none shifted; the FIFO read side down at least 10 takes against 7 needed | `make test` (`xpcs_reset/v1_pulses`, `v1_pulses_ppm`) |
| frames captured at the XGMII receive output | tshark decodes them with no malformed packet | every run, 0 problems | `make test` (`xpcs_top/*`) |
| unit benches | every run passes | elastic 32, codec 12, gear 16, timestamp 21, csr 10, count crossing 8 | `make test` (`xpcs_*`) |
| planted faults of vp_xpcs, 30 rows M70 to M99 | killed or proved equivalent, at most two waived | 26 killed, 4 proved equivalent (M70, M77, M89, M95), none waived | `make mutants` |

`make synth-xpcs` gives 94,384 cells and 2,211,534 um^2. Worst slack in ns
before clock-tree synthesis (crossings are the per-crossing maximum and
minimum delays):

| Clock | Corner | Setup | Hold | Setup, crossings | Hold, crossings |
| --- | --- | --- | --- | --- | --- |
| xgmii_clk | slow | 1.682 | -0.074 | 2.468 | 0.288 |
| xgmii_clk | fast | 2.840 | -0.203 | 2.840 | 0.123 |
| tx_clk | slow | 1.097 | -0.074 | 2.469 | 0.304 |
| tx_clk | fast | 2.842 | -0.203 | 2.842 | 0.130 |
| rx_clk | slow | 1.683 | 0.288 | 2.502 | 0.302 |
| rx_clk | fast | 2.856 | 0.123 | 2.856 | 0.129 |

### Known issues of vp_xpcs

- The block is 94,384 cells against the 20,000 to 40,000 of its plan. Most of
  it is storage built from flops behind `vp_ram_dp`: the two elastic FIFOs
  (about 14,000 cells each in words and items), the two rings of 16 times
  (about 4,200 cells each) and the receive timestamp unit's word delay. It has
  not been laid out, and at this size it is over the 40,000 cells up to which
  a block is laid out whole.
- Negative hold slack at output ports before clock-tree synthesis, as for
  Vireo-PTP (a flop driving a port against the port's minimum output delay).
- No coverage figures, formal proofs or gate-level test for vp_xpcs yet.
- The details of the test patterns (the control sync header of the
  pseudo-random pattern, its local fault data pattern, the seed loading and
  the inverted PRBS31) are as `doc/xpcs/interface.rst` states them. They were
  written from the field's knowledge of Clause 49, not checked against the
  standard's text, so a difference from another vendor's checker is possible.
- The V1 fix relies on the transmit FIFO's read side staying down longer
  than the 6 takes of the transmit pipeline. `vp_xpcs_top_checker` asserts 8
  takes and the runs saw 10 at least, about 3 takes to spare.
- The elastic FIFOs stop their level thresholds in the cycle in which the
  peer side's ready flag falls, as they stop their pops, so that a pointer
  view taken during the peer's reset cannot insert or delete a column. No
  run fails without this rule; it rests on reasoning about the crossing.
- Events that are still crossing when CTRL.COUNT_CLEAR is written can be
  counted after the clear (up to 8 xgmii cycles).
