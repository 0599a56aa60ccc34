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

The simulation figures below come from the last run of each named run on
the design as it stood before the final merge of this change set: the stamp
rule with rule F5 for the two-node targets, the first form of the stamp
rule for the stamp and accuracy runs, and the RTL before the stamp rule for
coverage. `make test` on the merged design did not finish in the session
that merged it, so no figure here is from it. The layout figure is from
`make pnr`'s sign-off table.

| Figure | Target | Measured | Make target (run) |
| --- | --- | --- | --- |
| 16-sample averaged phase error at 2^14, 10 ps rms jitter, 16 points | within +/-4 ps | 1.14 ps worst | `make test` (`dmtd/acc`) |
| raw sample error with a 20 ps metastability window | under 50 ps | 12.4 ps worst | `make test` (`dmtd_meta/acc_meta`) |
| slave PPS offset at 2^10, 10 us fiber, +/-20 ppm, 1% corrupted frames, 200 updates | mean within +/-150 ps, deviation under 40 ps | mean -2.6 ps, deviation 3.2 ps | `make test` (`two_node/target2`) |
| lock from cold start | 2,000 samples | 475 samples | `make test` (`two_node/target3`) |
| relock after a 5 ms link loss in holdover | 500 samples, no step | 83 samples, no step | `make test` (`two_node/target3`) |
| coarse alignment after the first step | within +/-16 ns | PPS within +/-4 ps after the first step | `make test` (`two_node/e2e`) |
| bad records reaching the servo over 10,000 exchanges with 5% faults | none | none (the run passes; every released record equals the model's) | `make test` (`single_node/robust`) |
| fine receive stamp error, rx clock 0.2 ppm off with the phase at the wrap (2^10 and 2^14) | within 1 ns plus one average step | -0.098 ns worst at 2^10, -0.214 ns at 2^14 | `make test` (`stamp/wrap`, `stamp_n14/wrap`) |
| fine receive stamps with the rx clock +/-20 ppm off | none | none of 3,152 and 3,146 stamps | `make test` (`stamp/ppm_p20`, `stamp/ppm_m20`) |
| slave PPS offset with a master trim of one unit | as the second target | mean 11.4 ps, deviation 3.4 ps | `make test` (`two_node/s3_trim`) |
| line and branch coverage of rtl/ | 90% each | lines 99.2%, branches 97.3%, one exclusion | `make coverage` |
| cover points of `doc/verification_plan.rst` hit | every point | 269 of 269 | `make coverage` |
| formal proofs | every proof passes | 15 passed and `afifo:clock_stop` failed before the receive FIFO fix; after it every afifo and osc task passes, run alone, with `afifo:clock_stop` taking 273 s of processor time, above the default limit of 240 s; the other tasks were not rerun; depths in `doc/verification_plan.rst` | `make formal` |
| planted faults killed or proved equivalent, units in `dv/mutants/ci_units` | every row, at most two waived | 34 rows; the 30 earlier rows gave 25 killed, 3 equivalent, 2 waived; the four vp_osc rows are killed; a full `make mutants` was not run on the merged design | `make mutants` |
| cells, full default design | | 135,730 (before this change set) | `make synth` |
| vp_osc layout | all nets routed, no DRC, no negative slack | 5,390 cells, 69,058 um^2, 36.3%, 0 DRC, 0 unrouted; ref setup 6.229 / 9.987 ns, hold 0.271 / 0.127 ns (slow / fast) | `make pnr UNITS=vp_osc` |

## Known issues

No release is claimed: the master's relock to the external reference fails
in the testbench, and the layout has not finished for seven of the eight
units.

- Failing runs, kept in the suite and listed in `dv/known_failures`
  (reported as XFAIL):
  - `two_node/r8_ext`, `r8_restart`: after a 1 ms outage of the external
    reference, or a servo restart with the reference moved, the master stays
    in EXT_SETTLE. The cause is in vp_tod: after a step the 10 MHz windows
    resume only at the next whole second, and the testbench's reference PPS
    repeats every 800 us, so no PPS capture follows the step. With a 1 Hz PPS
    the relock waits for the next second. Resuming the windows 400 ns after a
    step or set relocked both runs in a trial (14.4 ms and 18.3 ms), but it
    is not in the RTL, the specification or the vp_tod bench yet.
  - `single_node/rst_dmtd`: after the dmtd reset the run reports per-beat
    samples while the dmtd domain was in reset (cause not found) and no
    exchange discarded for a coarse stamp. The second follows from the
    slave's Delay_Req hold of the stamp rule (rule F5 and the calm output),
    which holds the Delay_Req while the DDMTD is down, so no exchange with a
    coarse stamp is built. The run passed before the hold was added.
- `two_node_n14/r7` (in `make test-long`, about 25 minutes) passed with the
  first form of the stamp rule: lock after 743 beats, time of day mean
  0.1 ps, deviation 3.6 ps. It has not been run with rule F5 and the record
  check.
- Layout: only vp_osc has finished (`make pnr UNITS=vp_osc`, 2.1 hours on one
  shared core). Layouts of vp_cal, vp_servo and vp_ptp were stopped in
  detailed routing after about three hours on a machine shared with the
  simulations, and vp_csr, vp_tod, vp_mac and vp_dmtd were not started, so
  the per-crossing constraints and the reset recovery and removal checks
  have been read after routing on vp_osc only. The netlist check
  (`make netlist`) has not been run on the merged design.
- The time of `make ci` on the merged design has not been measured on a
  quiet machine.
- Weaknesses found by review and reasoning, with no failing run yet:
  - Rule F5 and the calm output compare the local code only with the code of
    the newest record, so a ramp just under `VP_STAMP_STEP` per beat, or two
    loads that cancel within one beat, are not seen.
  - With `cfg_fup_timeout` at 0, a slot that holds t4 but no t1 can stay
    until its Sync sequenceId comes round, and a Follow_Up of the new Sync
    could then complete it as a mixed record.
  - `doc/spec/osc.rst` says the maximum wins when the clamp minimum exceeds
    the maximum. The RTL gives the minimum for requests at or below the
    maximum.
  - The cycle-phase rule of vp_cal assumes that the Sync correctionField
    carries only t1's fraction, which holds on this point-to-point link but
    not through a transparent clock.
  - The invariant checker's no-backward-time assertion fires on the legal
    wrap of the seconds modulo 2^48.
- The exchange protocol was model-checked after the vp_ptp RTL was written,
  not before. The three rules the models forced (M1 to M3 in
  `doc/design_review.rst`) are in the RTL and have their own runs. The models
  do not contain the later age timeout of a slot without a Delay_Req, nor
  the Delay_Req hold of the stamp rule.
- The reset value of CTRL.PPS_PERIOD is 0 and has no parameter, so a PPS at
  a programmed period needs one register write. Locking needs none
  (`two_node/noapb`).
