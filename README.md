# Vireo-PTP

Vireo-PTP is a hardware-only time-transfer core for one 1000BASE-X fiber
port. It runs a fixed-role, two-step subset of IEEE 1588-2019 in logic,
measures the phase between the recovered and the local clock with a DDMTD
detector (0.977 ps steps at N = 2^14), and steers a local and a helper VCXO
with fixed-point loops, so that a slave's time follows its master's. There is
no processor: a node leaves reset and locks with no register access.

```
                 +---------------------------- vp_top -----------------------------+
 GMII-16 rx ---->| vp_mac rx -[fifo]-> vp_mac -> vp_ptp -> vp_cal -> vp_servo -> vp_osc |--> 2 x SPI DAC
 GMII-16 tx <----| vp_mac tx <-------------------- vp_ptp             |  ^  |           |
                 |     ^ time of day, phase                           |  |  v           |
 ext 10M, PPS -->| vp_tod <----------------------------- step --------+  |  vp_tod ----->|--> pps_o
 clk_rx, clk_ref>| vp_dmtd (helper clock) -------- per-beat samples ------+              |
 APB4 ---------->| vp_csr: registers, counters, interrupts                              |--> irq_o
                 +---------------------------------------------------------------------+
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
  16-word asynchronous receive FIFO, receive timestamps taken on both ref
  edges, with the capture chosen from the newest DDMTD sample and refined by
  the averaged phase only while the phase at the stamp is known.
- Master: two-step Sync and Follow_Up, Delay_Resp with a queue of two,
  Announce, and a calibration TLV in Signaling with the master epoch, the
  fixed delays, the bit slide and the frequency trim.
- Slave: follows the first master, one Delay_Req per Sync (held back while
  its own frequency has just been moved), an exchange
  assembler with two Sync slots that releases a whole t1 to t4 record or
  nothing, timeouts, master-restart detection, and 15 drop reasons each
  counted.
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
- APB4 registers with reset values from top-level parameters, 32 saturating
  counters, and a level interrupt.
- Build options: `VP_MASTER_EN = 0` and `VP_EXTREF_EN = 0` give the
  slave-only build. `VP_DMTD_LOG2` sets the helper ratio (14 shipped).

## Build and test

The test command is `bash .ci/run`, which installs the Debian packages it
needs (tshark, zlib1g-dev) and runs `make ci`. The machine image provides
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with its solvers,
Icarus Verilog and the OpenROAD flow.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default and slave-only builds |
| `make elab` | Yosys on both builds: no latch, loop, undriven or multiply driven net |
| `make test` | the C model's self-test and every bench in `dv/units` and `dv/top`, built with line and user coverage |
| `make coverage` | merges the coverage data of `make test`, applies `dv/coverage/exclusions` and fails under 90% of lines or branches or on a cover point with no hit |
| `make formal` | the SymbiYosys proofs in `dv/formal` |
| `make mutants` | the planted faults of the units in `dv/mutants/ci_units` |
| `make ci` | lint, elab, mutants, test, coverage and formal |
| `make model` | the Murphi models of the exchange protocol (not in CI) |
| `make synth` | OpenROAD flow synthesis of the whole design for IHP SG13G2 and timing at both corners (not in CI) |
| `make pnr` | OpenROAD flow layout of each unit from `syn/config.mk` and `syn/constraint.sdc`, then the sign-off table of `syn/pnr_report.sh` (not in CI, hours; `UNITS="vp_osc vp_tod"` picks units) |
| `make netlist` | the two-node gate-level test `dv/gate/tb_gate.sv` on the netlist of `make synth` in Icarus from an unknown state, and the same test on the RTL with the output traces compared (not in CI) |
| `make test-long` | the cold start at N = 2^14 (not in CI) |

The closed-loop tests run at N = 2^10 with gains scaled for it (the values
are in `doc/spec/servo.rst`), because one beat at 2^14 is 16,384 helper cycles
and a lock would take too long to simulate in CI. The shipped build uses
N = 2^14, and the accuracy target at 2^14 runs on vp_dmtd alone.

The full design is about 135,000 cells, over the 40,000 up to which a block
is laid out whole, so `make synth` synthesizes and times the whole design and
`make pnr` lays out each of the eight units on its own from the one config
and SDC, at 62.5 MHz on the ref and rx clocks and 62.5 x 16384/16385 MHz on
the helper clock. In the layout of one unit, its ports that stay inside
vp_top get 30% of the period as maximum delay, 0.5 ns as minimum input delay
and 0 ns as minimum output delay. Paths between clocks are timed with a
maximum data path delay instead of being cut (see `doc/architecture.rst`,
Timing constraints).

## Measured results

| Figure | Target | Measured | Make target (run) |
| --- | --- | --- | --- |
| 16-sample averaged phase error at 2^14, 10 ps rms jitter, 16 points | within +/-4 ps | 1.14 ps worst | `make test` (`dmtd/acc`) |
| raw sample error with a 20 ps metastability window | under 50 ps | 12.4 ps worst | `make test` (`dmtd_meta/acc_meta`) |
| slave PPS offset at 2^10, 10 us fiber, +/-20 ppm, 1% corrupted frames, 200 updates | mean within +/-150 ps, deviation under 40 ps | mean -1.2 ps, deviation 3.1 ps | `make test` (`two_node/target2`) |
| lock from cold start | 2,000 samples | 475 samples | `make test` (`two_node/target3`) |
| relock after a 5 ms link loss in holdover | 500 samples, no step | 83 samples, no step, 18 ps drift | `make test` (`two_node/target3`) |
| coarse alignment after the first step | within +/-16 ns | -0.007 ns | `make test` (`two_node/e2e`) |
| lock with no register write, then 200 beats of time offset | | lock in 386 beats, mean -2.1 ps, deviation 10.2 ps | `make test` (`two_node/noapb`) |
| bad records reaching the servo over 10,000 exchanges with 5% faults | none | none: all 8,847 released records equal the model's, and every injected kind shows in its counter | `make test` (`single_node/robust`) |
| planted faults killed or proved equivalent, units in `dv/mutants/ci_units` | every row, at most two waived | 30 rows: 25 killed, 3 proved equivalent by eqy, 2 waived (reasons in `dv/mutants/waivers`) | `make mutants` |
| cells, full default design | | 135,730 | `make synth` |
| worst setup slack, slow corner | 0 or more | ref 7.55 ns, rx 11.01 ns, dmtd 10.36 ns | `make synth` |
| worst hold slack before clock-tree synthesis | 0 or more | -0.203 ns, on output ports only | `make synth` |

## Known issues

- Failing runs, kept in the suite and listed in `dv/known_failures` (reported
  as XFAIL):
  - `two_node/r6_7800`, `r6_7950`, `r6_8050`, `r6_8200`: with the slave's
    clock starting half a cycle from the master's, one record before lock
    is about 16 ns off the plant's truth. The cause is not found yet (a
    receive stamp taking the wrong ref cycle near the phase wrap is
    suspected).
  - `two_node/r8_ext`, `r8_restart`: the master locks to the external
    reference from +/-20 ppm with its PPS 8 ns after the external PPS, but
    after a 1 ms outage or a servo restart with the reference moved it stays
    in EXT_SETTLE and does not relock within 30 ms.
  - `two_node/s3_trim`: with a master trim of one unit the slave follows the
    trim, but its time is about -439 ps off (worst -870 ps) and it keeps
    stepping. The sub-cycle difference from t1 and t3 picks up the trim over
    the cycles between the two stamps.
  - `two_node_n14/r7` (in `make test-long`, about 12 minutes alone): the
    cold start at N = 2^14 with +/-20 ppm on the slave's oscillators gives a
    record 14.9 ns off the plant before lock, so no lock time is measured.
- `make coverage`, `make formal` and `make pnr` are not built yet and fail
  when called.
- `make ci` takes about 22 minutes on 8 cores, above the ten minutes
  aimed at, mostly in the two-node runs.
- The exchange protocol was model-checked after the vp_ptp RTL was written,
  not before. The three rules the models forced (M1 to M3 in
  `doc/design_review.rst`) are in the RTL and have their own runs. The models
  do not contain the later age timeout of a slot without a Delay_Req.
- The full design is 135,730 cells, so the layout will have to run unit by
  unit or at reduced size. Hold slack is negative on the output ports before
  clock-tree synthesis (-0.203 ns at the fast corner). Reset recovery and
  removal and the skew of multi-bit crossings are not timed yet.
- The reset value of CTRL.PPS_PERIOD is 0 and has no parameter, so a PPS at
  a programmed period needs one register write. Locking needs none
  (`two_node/noapb`).
