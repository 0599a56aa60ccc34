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

Mutants
-------

``dv/mutants/mutants.tsv`` holds the planted faults, drawn once by
``dv/mutants/draw.sh`` with shuf across the units. ``make mutants`` applies
each row of a unit listed in ``dv/mutants/ci_units`` to a copy of the RTL and
runs the row's catching test on it.
