Verification plan
=================

The design is verified in simulation under Verilator with assertions on,
from random initial state (``+verilator+rand+reset+2``), with fixed seeds and
a cycle watchdog in every run. Expected values come from the C reference model
in ``dv/model`` (written from the specification), from zlib's crc32, or from
the truth of the plant models, never from the design. Every bench is a folder
with a ``bench.f`` and a ``runs`` file and is run by ``dv/run_bench``.
``make test`` runs the model's self-test and every bench. A run listed in
``dv/known_failures`` is reported as XFAIL and does not fail the target.

Benches
-------

=========================  =======================================================  ==================================
Bench                      What it checks                                           Expected values from
=========================  =======================================================  ==================================
``dv/units/mac``           framing, FCS, end status, FIFO limits, both-edge         zlib, the bench's timing model
                           timestamps across the phase, link, resets
``dv/units/ptp``,          codec of every message, every drop reason, line rate,    C model codec and assembler,
``dv/units/ptp_slave``     Delay_Resp queue, assembler rules, writers, timeouts     tshark on a pcap
``dv/units/tod``           trim, steps, set, PPS, external capture, 10 MHz window   bench model written from the spec
``dv/units/cal``           delay and offset arithmetic, median and outliers,        C model calibration
                           ratio divider, setpoint
``dv/units/dmtd``,         first target, slips, beat periods, ext channel, link     analytic truth of the bench clocks
``dv/units/dmtd_meta``     and helper-unlock clearing, resets
``dv/units/servo``         every DAC code and step request, bit for bit             C model servo
``dv/units/servo_smoke``   acquire, steps, holdover causes and exits, master paths  ideal plant in the bench
``dv/units/osc``           clamp, slew against the last code, SPI modes, holdover   bench model written from the spec
                           average, ref reset in mid-frame
``dv/units/csr``           every register, strobes, counters, interrupts, snapshot  ``sw/vp_regs.h`` and a cycle model
``dv/top/single_node``     robustness target, corner cases, registers and resets    C model codec and assembler
                           through the top level
``dv/top/two_node``        end to end, closed-loop targets, design review cases     plant truth, zlib, tshark
=========================  =======================================================  ==================================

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
(``two_node_n14/r7``) because it takes about 12 minutes.

An update is one servo update, started by one DDMTD sample (doc/spec/servo.rst).
The closed-loop runs use N = 2^10 with gains scaled for it. The shipped build
uses N = 2^14.

Cover points
------------

The cover points below are the events the runs are written to reach. They
are not yet collected as coverage data, because ``make coverage`` is not
built, so whether every point is reached is not measured.

=========================  ===========================================================
Unit                       Cover points
=========================  ===========================================================
vp_mac                     SFD in each lane, every end status, FIFO full, frames at
                           the minimum gap, each capture edge, a stamp carrying into
                           the next second, rx reset in mid-frame
vp_ptp                     every message type sent and received, every drop reason,
                           Delay_Resp queue full, Follow_Up after the next Sync,
                           sequenceId wrap, each timeout, master restart, three
                           writers in one cycle
vp_tod                     positive and negative trim, steps across a second, set and
                           step in one cycle, PPS at whole seconds and at a period
vp_dmtd                    phase on both sides of the wrap, slip on a missing and a
                           doubled edge, link-down and helper-unlock clearing
vp_cal                     each median size, an outlier, an alpha write during a
                           record, a bit slide change, a large offset
vp_servo                   every state of both machines, each holdover cause and its
                           exit, a step in acquire and in track, anti-windup
vp_osc                     clamp and slew limits in both directions, a replaced
                           request, each SPI mode, a ref reset in mid-frame
vp_csr                     every register, an event meeting a clear, a W1C meeting a
                           set, saturation, a snapshot during a step
=========================  ===========================================================

Invariants
----------

``dv/checkers/vp_invariant_checker.sv`` binds three checkers into every
top-level run: the time of day never moves backward except by a commanded
step, the servo consumes only complete and in-sequence exchanges, and every
DAC code respects the clamp and the per-update slew. Each unit also has its own
bound checker in ``dv/checkers``.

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
``afifo:clock_stop``     the same with the write clock free to stop                   abc pdr           unbounded, fails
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
                         accepted Sync, and each release is newer than the last
                         release still held
``ptp_slave:progress``   a complete slot is released or discarded within 6 cycles     smtbmc bitwuzla   unbounded, k = 10
``osc:prove``            vp_osc: every code loaded into either shifter is within      smtbmc bitwuzla   unbounded, k = 4
                         SLEW of the last code sent and within the clamp, unless the
                         slew still holds it on its way into the clamp, and the last
                         code output is the last code sent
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
                         (both clocks run at 62.5 MHz)
``hold_xfer:prove``      both sides start in reset, clocks and resets otherwise free
``gray_sync:prove``      source events at least two source cycles apart
``ptp_slave``            receive commits at least 2 cycles apart (8 for ``progress``),
                         a frame result is good only while the engine is enabled, a
                         Delay_Req is chosen only while requested with ids counting up,
                         its transmit stamp arrives after it and before the next one,
                         the master never repeats a Sync id while a slot holds it and no
                         slot lives through a wrap of the Delay_Req ids (the timeouts of
                         the exchange models), and for ``progress`` ``rec_ready_i`` high
``osc:prove``            power-on reset first, MIN never above MAX
``tod:prove``            reset first
=======================  ===================================================================

In the assembler proof the stamps, timestamps and transmit stamps carry their
own sequenceId, epochs and coarse flag in low bits that the assembler only
stores, so the released record shows where each part came from.

Resets make the FIFO proofs bounded. abc pdr did not converge within five
minutes on the two-clock model, and the helper assertions that close
``afifo:prove`` hold only after the handshake, so a reset of either side is
checked by ``afifo:bmc`` and ``afifo:startup`` alone. Depths are counted in
solver steps, in which each clock edge takes at least two steps.
``afifo:bmc`` starts in the state that the reset handshake leaves, with both
sides up and the FIFO empty, so that its depth is spent on traffic and on
later resets. Its cover task reaches a tracked word read back at step 11, a
full FIFO at step 16, and words read after a new handshake that follows a
write side reset at step 26 and a read side reset at step 29.
``afifo:startup`` checks the same properties through the handshake after the
power-up reset.

``afifo:clock_stop`` is listed in ``dv/formal/known_failures`` and reported as
XFAIL. When the write clock stops while both sides are up, the read side is
reset and comes up again, and the write clock then resumes with a write in its
first cycle, the write side still takes the old read side as up and accepts
the word. The read side becomes ready while that write pointer is still in its
synchronizer, reads the word, and then sees the flushed write pointer behind
its own, so it reads a full FIFO of words that were never written.

Each task runs within ``VP_FORMAL_TIMEOUT`` seconds (240 by default), two at a
time (``VP_FORMAL_JOBS``), in ``build/formal/PROOF/TASK``. The target prints
one line per task and fails when a task fails, is undecided, times out, ends
with an error or leaves no status file, unless it is listed as a known
failure.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the planted faults, drawn once by
``dv/mutants/draw.sh`` with shuf across the units. ``make mutants`` applies
each row of a unit listed in ``dv/mutants/ci_units`` to a copy of the RTL and
runs the row's catching test on it.
