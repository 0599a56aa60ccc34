Servo
-----

vp_servo runs two state machines on the per-beat samples of vp_dmtd. The
helper machine locks the helper VCXO to the local ref clock in every role. The
main machine steers the local VCXO: in a slave to the recovered rx clock and
the master's time, in a master to the external reference or not at all. All
arithmetic is two's complement and every value below is exact, so the
reference model reproduces every DAC code and every step request.

Notation
~~~~~~~~

``N`` is 2^LOG2 with LOG2 = ``VP_DMTD_LOG2``. ``wrap(x, b)`` is ``x`` modulo
2^b read as a signed b-bit number. ``sat(x, b)`` clamps ``x`` to the signed
b-bit range. Codes are unsigned 16-bit DAC codes. Integrators and loop terms
are signed values in units of 2^-16 code.

Updates
~~~~~~~

Every ``smp_valid`` pulse starts one update, and the update ends within 256
ref cycles (``VP_UPDATE_CYCLES``) with its DAC requests and any step request.
This is what the closed-loop targets count as an update. The RTL takes under
90 cycles, and a ``smp_valid`` that arrives while an update runs is ignored
(the shortest beat is 1,025 cycles). An update uses the sample, the setpoint
(``cal_setpoint``) as it stands at ``smp_valid``, and the most recent
calibration result whose ``cal_valid`` pulse came before ``smp_valid`` and
after the previous update started. Each calibration result is therefore used
by exactly one update, and when two arrive between samples only the later one
counts. The same holds for an external PPS capture, which is complete at its
``ext10_valid`` pulse, unless a step of the time of day drops it. The osc
limit flags and last codes, the time of day and the status inputs
(``link_up``, ``link_epoch``, ``master_valid``, ``rx_avg_valid``) are read as
they stand when the update starts. Both DAC requests of an update are issued
in its last cycle, each as a one-cycle pulse.

Each update runs the loops of the states in force when it starts and makes the
transitions of those states in its last cycle, so a new state takes effect
from the next update. The rules marked *at once* below are instead checked in
every cycle in which no update runs, including the cycle of ``smp_valid``,
where they apply before the update. A level that comes and goes while an
update runs is not seen by them.

The four products of an update (helper proportional and integral, main
proportional and integral) share one sequential multiplier in that order. The
schedule changes timing only, never values. Each product reads its gain
register when it is formed, so a gain written while an update runs can apply
to it. A loop that does not run in an update leaves its integrator and the DAC
alone.

Loop arithmetic
~~~~~~~~~~~~~~~

A gain register holds an unsigned mantissa ``m`` (bits 15:0) and a shift
``s`` (bits 21:16). The gain of error ``e`` (signed, 32 bits) is

* ``p = e * m`` (signed, 49 bits),
* ``g = p << (16 - s)`` when ``s <= 16``, else
  ``g = (p + 2^(s - 17)) >>> (s - 16)``,
* the result is ``sat(g, 40)``.

So a gain is ``m * 2^-s`` codes per error unit. One loop update with
proportional gain ``KP``, integral gain ``KI``, integrator ``I`` and nominal
code ``C0`` is

#. ``pt = gain(e, KP)`` and ``it = gain(e, KI)``,
#. ``it = 0`` when ``it > 0`` and the DAC's last load was limited upward, or
   ``it < 0`` and it was limited downward (anti-windup),
#. ``I = sat(I + it, 40)``,
#. ``code = C0 + ((pt + I + 2^15) >>> 16)``, clamped to 0 to 65535.

The code is the request. vp_osc applies the clamp registers and the slew limit
when it loads the code.

Errors
~~~~~~

=====================  ==========================================================  ===========
Loop                   Error                                                       Gains
=====================  ==========================================================  ===========
helper frequency       ``e = N - smp_ref_period``                                  FREQ_KP/KI
helper phase           ``e = wrap(HLP_SETPOINT - smp_ref_tag, LOG2)``              HLP_KP/KI
main frequency         ``e = smp_ref_period - smp_rx_period``                      FREQ_KP/KI
main phase             ``e = wrap(cal_setpoint - smp_rx_phase, LOG2)``             PHASE_KP/KI
ext frequency          ``e = ((25 * smp_ref_period - 4 * smp_ext_period) * 41)``   FREQ_KP/KI
                       ``>>> 10``
ext phase, settle      ``e = wrap(0 - smp_ext_phase, LOG2 - 2)``                   PHASE_KP/KI
ext phase, aligned     ``e = wrap(ext_sp - ext_pos, LOG2)``                        PHASE_KP/KI
=====================  ==========================================================  ===========

A positive error always asks for a higher code. One count of a beat period is
about 10^6 / N^2 ppm, the same for the helper, main and scaled ext
frequency errors, which is why they share one pair of gains. The ext
frequency error is scaled by 41/1024 (close to 1/25) with a constant multiply.

Every error is a signed 32-bit value. The helper loop drives the helper DAC
with integrator ``I_hlp`` and nominal code HLP_NOMINAL. The frequency and phase loops of the main machine share
integrator ``I_loc`` and drive the local DAC with nominal code LOC_NOMINAL.

Helper state machine
~~~~~~~~~~~~~~~~~~~~

==========  ====================================================================
State       Behaviour
==========  ====================================================================
OFF         No helper request. Every update sets
            ``I_hlp = (hlp_last - HLP_NOMINAL) << 16`` and goes to FREQ when
            ``dmtd_up`` and CTRL.SERVO_EN were high at its start.
FREQ        Helper frequency loop. After ``VP_FREQ_HOLD`` (8) consecutive
            updates with ``|e| <= FREQ_TOL`` it loads
            ``I_hlp = (code of this update - HLP_NOMINAL) << 16`` and goes to
            PHASE. Slip flags are ignored.
PHASE       Helper phase loop. After LOCK.count consecutive updates with
            ``|e| <= LOCK.threshold`` it goes to LOCKED.
LOCKED      Helper phase loop, ``srv_hlp_locked`` high. After LOCK.count
            consecutive updates with ``|e| > LOCK.threshold`` it goes to
            PHASE. An update with ``|e| >= N/4`` goes to FREQ. Leaving LOCKED
            for any reason pulses the helper-unlock event.
==========  ====================================================================

``dmtd_up`` low, the servo disabled (CTRL.SERVO_EN low) or a restart
(CMD.SERVO_RESTART) returns the machine to OFF at once, whatever the state.
Every count of consecutive updates in this section restarts at zero on every
state change, and a count register of 0 acts as 1.

Main state machine, slave
~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ===================================================================
State           Behaviour
==============  ===================================================================
IDLE            No local request. Every update sets
                ``I_loc = (loc_last - LOC_NOMINAL) << 16``, so the servo
                restarts from the code the DAC holds, and goes to WAIT_HELPER
                when CTRL.SERVO_EN was high at its start.
WAIT_HELPER     No local request. Left for FREQ when the helper is LOCKED,
                ``link_up`` and ``master_valid`` are high and the sample has
                ``smp_rx_ok``.
FREQ            Main frequency loop on every sample with ``smp_rx_ok``. After
                ``VP_FREQ_HOLD`` consecutive such updates with ``|e| <=
                FREQ_TOL`` and with ``cal_setpoint_valid`` high, it loads
                ``I_loc = (code of this update - LOC_NOMINAL) << 16`` and goes
                to SETTLE.
SETTLE          Main phase loop. After SETTLE.count consecutive updates with
                ``|e| <= LOCK.threshold`` it records the time of day of that
                update's start as the settle time and goes to STEP.
STEP            Main phase loop. The first calibration result whose ``cal_t2``
                is later than the settle time (seconds and nanoseconds compared)
                gives the step below. A zero step goes to TRACK. Otherwise
                ``step_req`` is raised at the end of the update and the machine
                goes to TRACK at once when ``step_ack`` arrives.
TRACK           Main phase loop, lock detection and the step rule below.
HOLDOVER        The local request is ``hold_avg`` on every update and
                ``I_loc = (hold_avg - LOC_NOMINAL) << 16``. The main loops are
                frozen. Exit to RELOCK by the table below.
RELOCK          Main phase loop closed at once on the current setpoint, lock
                detection and the step rule. It goes to TRACK in the update in
                which ``srv_locked`` rises.
==============  ===================================================================

FREQ needs no calibration result to pull in, and its loop keeps running while
it waits for ``cal_setpoint_valid``, so it makes progress although no record
is released while the receive stamps are coarse, because with the gains of
either column below the loop holds the rx phase slope well inside the 1.6 ppm
at N = 2^10 and 0.1 ppm at 2^14 within which both nodes make fine stamps
(DDMTD phase detector, Stamp phase).

A sample without ``smp_rx_ok`` updates no main loop and counts towards no
consecutive count, nor does it clear one. The servo disabled or a restart
returns the machine to IDLE at once. In the acquire states (WAIT_HELPER to
STEP), the helper leaving LOCKED, ``link_up`` low or ``master_valid`` low
returns the machine to WAIT_HELPER at once with ``I_loc`` kept, and this rule
wins over a ``step_ack`` in the same cycle. A step request already raised stays
up until its acknowledge whatever the state does. A restart pulse or an
acknowledge that arrives while an update runs is kept and acted on in the
cycle after the update ends.

Lock detection
  ``srv_locked`` rises after LOCK.count consecutive updates with ``|e| <=
  LOCK.threshold`` of the main phase loop and falls after LOCK.count
  consecutive updates with ``|e| > LOCK.threshold``. It is low outside TRACK
  and RELOCK, and every rise and fall, including the fall on leaving TRACK,
  pulses the lock or unlock event. In an update that enters HOLDOVER,
  ``srv_locked`` does not rise and no lock event pulses, even when the count
  is reached. ``srv_track`` is high in TRACK while
  ``srv_locked`` is high, and only then does vp_osc update the holdover
  average.

Step computation
  A calibration result gives the offset ``off`` (local minus master) and the
  sub-cycle difference ``d = wrap(cal_cycle_phase, 20)``. With
  ``cal_offset_large`` low, ``k = (off - d + 2^19) >>> 20`` and the step is
  ``-(k * 2^20 + d)`` (2^20 units are one 16 ns ref cycle). When its
  magnitude is 10^9 x 2^16 or more, one second is moved into ``step_sec`` so
  that ``step_sub`` stays below one second in magnitude. With
  ``cal_offset_large`` high the same rule is applied to ``cal_offset_sub``
  and ``-cal_offset_sec`` is added to ``step_sec``. The phase loop has already
  aligned the clock edges, so ``k`` counts whole cycles and ``d`` is the exact
  difference of the two time scales inside a cycle.

Step rule in TRACK and RELOCK
  A calibration result asks for a step when its step is non-zero and either
  ``k`` is zero (a sub-cycle step only), ``step_sec`` is non-zero or the
  magnitude of ``step_sub`` is at least STEP_THRESHOLD. After STEP_COUNT
  consecutive results that ask, the step of the last one is requested. Any
  result that does not ask clears the count, and so does an acknowledged step.
  No result asks while a request is up.

Holdover
  TRACK and RELOCK enter HOLDOVER on any of the causes below, which are
  collected in a mask while in HOLDOVER. The link, master and helper causes
  act at once, and entering at once issues one local request of ``hold_avg``
  in that cycle. The slip cause acts at the end of an update. The exit to
  RELOCK, at the end of an update, needs the helper LOCKED, ``link_up``,
  ``rx_avg_valid``, ``master_valid`` and ``smp_rx_ok``, and for each cause in
  the mask its own condition.

  ==============  ==========================================  ===============================
  Cause           Entry                                       Extra exit condition
  ==============  ==========================================  ===============================
  link            ``link_up`` low                             ``link_epoch`` differs from its
                                                              value at entry (a new bit slide
                                                              was latched)
  master          ``master_valid`` low                        none beyond ``master_valid``
                                                              high again (a fresh Announce)
  helper          helper machine leaves LOCKED                none
  slip            SLIP.burst slip flags in one window of      none
                  SLIP.window updates
  ==============  ==========================================  ===============================

  The slip windows are counted in TRACK and RELOCK only. A window starts on
  entry to either state and after every SLIP.window updates, and a sample
  with ``smp_rx_slip`` or ``smp_ref_slip`` adds one to the window's count and
  pulses the slip event. Entering HOLDOVER pulses the holdover event.

Main state machine, master
~~~~~~~~~~~~~~~~~~~~~~~~~~

A master (``VP_MASTER_EN`` = 1 and CTRL.ROLE_MASTER set) leaves WAIT_HELPER
when the helper is LOCKED, for FREE, or for EXT_FREQ when CTRL.EXTREF is set
and the build has ``VP_EXTREF_EN``. FREE issues one local request of
LOC_NOMINAL at the end of the update that enters it and then none, so only the
helper loop runs. The ext loops run only on samples with ``smp_ext_ok``; a
PPS capture is taken as the EXT_SETTLE and EXT_STEP rows say.

==============  ===================================================================
State           Behaviour
==============  ===================================================================
EXT_FREQ        Ext frequency loop. After ``VP_FREQ_HOLD`` consecutive updates
                with ``|e| <= FREQ_TOL`` it loads ``I_loc`` from the code of
                this update and goes to EXT_SETTLE. FREQ_TOL must be set so
                that this means within 1 ppm, because the ext phase aliases
                beyond it.
EXT_SETTLE      Ext phase loop on the 4 ns phase. Once SETTLE.count consecutive
                updates had ``|e| <= LOCK.threshold``, the first usable PPS
                capture gives the slot ``q`` below, sets ``ext_sp = q * N/4``
                and ``ext_pos = q * N/4 + wrap(smp_ext_phase, LOG2 - 2)``, and
                the machine goes to EXT_STEP. The capture is taken by the
                first update after it, with or without ``smp_ext_ok``, with
                the ``smp_ext_phase`` of the newest sample that had
                ``smp_ext_ok``.
EXT_STEP        Ext phase loop on ``ext_pos``. Once ``ext_sp`` has reached N/2
                and SETTLE.count consecutive updates after that had ``|e| <=
                LOCK.threshold``, the first usable PPS capture with ``q`` = 2
                gives the step below. A zero step goes to TRACK, otherwise
                ``step_req`` is raised and the machine goes to TRACK at once on
                ``step_ack``, unless another step came first (External
                reference alignment). The capture is taken by the first
                update after it, with or without ``smp_ext_ok``.
TRACK           Ext phase loop on ``ext_pos`` and lock detection.
HOLDOVER        As in the slave. Entered from EXT_FREQ to TRACK after
                ``VP_EXT_LOST_BEATS`` (32) consecutive updates without
                ``smp_ext_ok`` (ext-lost event). Left for EXT_FREQ once
                ``VP_FREQ_HOLD`` ext samples (updates with ``smp_ext_ok``)
                have come with the helper LOCKED. An update without
                ``smp_ext_ok`` neither counts nor clears, and one with the
                helper outside LOCKED clears the count.
==============  ===================================================================

The helper leaving LOCKED returns a master in EXT_FREQ to EXT_STEP to
WAIT_HELPER at once, and takes it from TRACK to HOLDOVER at once. The slave
rules for disable and restart apply unchanged.

In EXT_SETTLE, EXT_STEP and TRACK of a master, every comparison with
LOCK.threshold (settling, the alignment count and lock detection) uses
LOCK.threshold + 24 instead. The ext phase moves in steps of 25
(``VP_EXT_PHASE_STEP``) and receiver jitter is too small to dither it, so the
locked error alternates between two levels up to 25 steps apart. At N = 2^10
one such step (390 ps) is wider than the lock threshold, and without the
allowance the count would never complete.

External reference alignment
  The ext phase locks the 10 MHz to the ref clock only modulo 4 ns, so each
  10 MHz rising edge then lies 0, 4, 8 or 12 ns after a ref edge. The servo
  moves the ref clock until the edge that carries the external PPS lies 8 ns
  after a ref edge, where both the PPS and the 10 MHz level are sampled with
  margin, and then steps the time of day so that this edge is the second.
  Every lock therefore ends with ``pps_o`` 8 ns after the external PPS.

  A PPS capture is the ``ext_pps_ts`` of one ``ext_pps_valid`` pulse (P, the
  last ref edge before the PPS edge) with the ``ext10_pattern`` of the next
  ``ext10_valid`` pulse, whose window started at W, the time of day in the
  cycle of that pulse minus 416 ns (26 cycles). With the ext phase near zero
  the 10 MHz rising edges lie at W + 4s + 100i ns for one slot ``s`` from 0
  to 24, and bit ``j`` is then 1 exactly when ``(4j - s) mod 25`` is 12 or
  less. The bit with ``(4j - s) mod 25`` equal to 0 sees a rising edge on its
  sample and is not compared. With ``g = W - P`` in whole nanoseconds (the
  fractions of W and P are ignored, and the difference is taken modulo one
  second into -0.5 s to 0.5 s) the PPS edge lies ``o = (g + 500 + 4s) mod
  100`` ns after P. A capture is usable when exactly one slot matches the
  pattern this way, ``g + 500`` lies in 0 to 1500 and ``o`` is at most 18.
  Its slot inside the ref cycle is ``q = ((o + 2) >> 2) mod 4``.

  A capture must pair a stamp and a window of one time base. A step or set
  of the time of day therefore drops, in the cycle of its ``tod_stepped``
  pulse, a stamp still waiting for its pattern and a capture that no update
  has taken yet. An update that starts in that cycle sees no capture, and a
  pattern that pulses in that cycle completes none, because its window was
  sampled in the old time while W is read in the new one. A stamp whose
  ``ext_pps_valid`` pulses in the cycle of ``tod_stepped`` or in the cycle
  after it is ignored, because vp_tod took it two cycles before its pulse,
  still in the old time. The servo's own step to the PPS drops them in the
  same way, which costs nothing because the machine is then in TRACK, where
  no capture is used.

  A step or set also discards a capture that an update in EXT_STEP has
  already taken. The step of such an update is computed from the capture at
  the update's start and requested at its end, and vp_tod may hold the
  request before the other step shows, so the request is not withdrawn.
  Instead, when a ``tod_stepped`` pulse without ``step_ack`` comes after the
  start of the update that raised the request and before its acknowledge,
  the acknowledge leaves the machine in EXT_STEP with its counts, and the
  step is taken again from the next usable capture with ``q`` = 2, which
  pairs a stamp and a window of the new time. The second therefore ends on
  the PPS edge whatever step comes between the capture and the acknowledge.
  A step that comes after the acknowledge finds the machine in TRACK and
  moves the time of day as software asked.

  ``ext_pos`` follows the PPS edge modulo 16 ns in DDMTD steps. Every ext
  sample in EXT_STEP and TRACK first adds ``wrap(smp_ext_phase - p, LOG2 -
  2)``, where ``p`` is the ``smp_ext_phase`` of the previous ext sample, and
  moves ``ext_sp`` by N/64 towards N/2 (upward when ``(N/2 - ext_sp) mod N``
  is N/2 or less, downward otherwise) until it gets there. The error is then
  formed from the new values. The ramp keeps the phase change per ext sample
  far below the 2 ns at which the 4 ns phase aliases.

  The step puts the second on the PPS edge, which now lies 8 ns after P.
  With ``x`` the nanoseconds and fraction of ``ext_pps_ts`` plus 8 ns, modulo
  one second, the step is ``-x`` when ``x`` is below 0.5 s and ``1 s - x``
  otherwise, with ``step_sec`` zero.

Events
~~~~~~

``srv_evt_o`` bits: 0 a slip flag seen in TRACK or RELOCK, 1 holdover
entered, 2 lock, 3 unlock, 4 helper unlock, 5 ext lost. ``srv_phase_err``
is the main (or ext) phase error of the last update that ran a phase loop,
sign-extended. ``srv_state`` is the main state in the encoding below, and
``srv_holdover`` is high in HOLDOVER.

State encoding
~~~~~~~~~~~~~~

STATUS.STATE and SERVO_STATUS bits 3:0 show ``srv_state``. Codes 12 to 15 are
not used.

====  ===========  ====  ===========
Code  Main state   Code  Main state
====  ===========  ====  ===========
0     IDLE         6     HOLDOVER
1     WAIT_HELPER  7     RELOCK
2     FREQ         8     FREE
3     SETTLE       9     EXT_FREQ
4     STEP         10    EXT_SETTLE
5     TRACK        11    EXT_STEP
====  ===========  ====  ===========

Registers
~~~~~~~~~

===============  ================  ===============================================
Register         Fields            Use
===============  ================  ===============================================
HLP_KP, HLP_KI   mant 15:0,        helper phase loop
                 shift 21:16
FREQ_KP,         same              helper, main and ext frequency loops
FREQ_KI
PHASE_KP,        same              main and ext phase loops
PHASE_KI
LOCK             threshold 15:0,   phase error threshold in DDMTD steps, count in
                 count 31:16       updates
SETTLE           count 15:0        updates within threshold before the step
STEP_THRESHOLD   31:0              step size in 2^-16 ns (at least 8 ns)
STEP_COUNT       7:0               consecutive results that ask for a step
FREQ_TOL         15:0              beat period counts
HLP_SETPOINT     15:0              helper phase setpoint, low LOG2 bits used
SLIP             burst 7:0,        slip burst detection
                 window 31:16
===============  ================  ===============================================

Gains and thresholds
~~~~~~~~~~~~~~~~~~~~

The values below suit the reference plant: VCXOs pulled +/-50 ppm over the
full code range around 0x8000 (1.526 ppb per code) and a helper at 62.5 x
N/(N+1) MHz. One beat-period count and one DDMTD step of phase drift per
update both equal a frequency error of 1/N^2, so a code moves either by
``K = 1.526e-9 x N^2`` counts or steps per update (0.0016 at N = 2^10, 0.4096
at 2^14). The frequency loops are integral only with a loop gain of 0.5. The
phase loops have ``K x KP = 1/8`` and ``K x KI = 1/256``, which puts both
closed-loop poles at 0.9375 (critically damped). From +/-20 ppm each loop
pulls in and holds LOCK.count updates within about 160 updates at either N.
The gains scale with N^2, so every shift moves by 8 between the two columns.

================  =====================  ============  ============
Register          Value at N = 2^14      Reset value   N = 2^10
================  =====================  ============  ============
HLP_KP, PHASE_KP  40000 x 2^-17 (0.305)  0x0011_9C40   0x0009_9C40
HLP_KI, PHASE_KI  40000 x 2^-22          0x0016_9C40   0x000E_9C40
FREQ_KP           0                      0x0000_0000   0x0000_0000
FREQ_KI           40000 x 2^-15 (1.22)   0x000F_9C40   0x0007_9C40
LOCK              256 steps, 64 updates  0x0040_0100   0x0040_0010
SETTLE            64 updates             64            64
FREQ_TOL          2 counts (7.5 ppb)     2             1 (0.95 ppm)
STEP_THRESHOLD    12 ns                  786432        786432
STEP_COUNT        3                      3             3
SLIP              4 in 64 updates        0x0040_0004   0x0040_0004
================  =====================  ============  ============

The lock threshold is 250 ps at both N. At N = 2^10 one count is already
0.95 ppm, so FREQ_TOL of 1 is the finest setting there.
