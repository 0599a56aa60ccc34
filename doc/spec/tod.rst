Time of day
-----------

vp_tod keeps the time of day in two registers, 48-bit seconds ``sec`` and a
46-bit sub-second count ``sub = ns x 2^16 + frac`` in 2^-16 ns. ``sub`` is
always below S = 10^9 x 2^16. ``tod_sec_o``, ``tod_ns_o`` and ``tod_frac_o``
are these registers, so the value seen in a cycle is the time of the rising
ref edge that started it. Below, T(c) is the time seen in cycle c.

Ports
~~~~~

===================  ===  =====  ====================================================
Port                 Dir  Width  Description
===================  ===  =====  ====================================================
cfg_role_master_i    in   1      node is a master, so the peer trim is not used
cfg_trim_i           in   32     own trim, signed, 2^-16 ns per cycle
peer_trim_i          in   32     master's trim from the calibration TLV, same format
peer_trim_valid_i    in   1      ``peer_trim_i`` is valid
cfg_pps_period_en_i  in   1      PPS at every period instead of every second
cfg_pps_period_i     in   30     PPS period in ns
cfg_pps_width_i      in   32     PPS pulse width in ref cycles
srv_step_req_i       in   1      servo step request, held until the acknowledge
srv_step_sec_i       in   48     servo step, signed seconds
srv_step_sub_i       in   48     servo step, signed sub-second part in 2^-16 ns
srv_step_ack_o       out  1      one cycle, in the first cycle with the new time
sw_set_req_i         in   1      software set, one-cycle pulse
sw_set_sec_i         in   48     time to set, seconds
sw_set_ns_i          in   30     time to set, ns
sw_step_req_i        in   1      software step, one-cycle pulse
sw_step_sec_i        in   48     software step, signed seconds
sw_step_sub_i        in   48     software step, signed sub-second part in 2^-16 ns
ext_pps_i            in   1      external PPS, asynchronous
ext_10m_i            in   1      external 10 MHz, asynchronous
tod_sec_o            out  48     seconds
tod_ns_o             out  30     nanoseconds, below 10^9
tod_frac_o           out  16     fraction of a nanosecond in 2^-16 ns
tod_step_epoch_o     out  8      count of applied steps and sets, modulo 256
tod_stepped_o        out  1      one cycle, in the first cycle with a new time
tod_pps_evt_o        out  1      one cycle, at every PPS due instant
pps_o                out  1      PPS output
ext_pps_valid_o      out  1      one cycle, a new external PPS stamp
ext_pps_ts_o         out  94     external PPS stamp, ``{sec, ns, frac}``
ext10_pattern_o      out  25     10 MHz levels of the last window
ext10_valid_o        out  1      one cycle, a new pattern
===================  ===  =====  ====================================================

Increment
~~~~~~~~~

Every cycle the time advances by the increment register ``inc``:
T(c+1) = T(c) + inc(c), carried into the seconds when ``sub`` reaches S. The
trim passes two registers, so a trim seen in cycle c sets inc(c+2), the
advance from cycle c+2 to c+3.

====================  ===================================================================
Quantity              Value
====================  ===================================================================
effective trim        ``cfg_trim_i``, plus ``peer_trim_i`` when ``cfg_role_master_i`` is
                      low and ``peer_trim_valid_i`` is high (33-bit signed sum)
clamped trim          effective trim limited to -2^19 .. 2^19 - 1
``inc``               2^20 + clamped trim, so 8 ns to 24 ns - 2^-16 ns per cycle
``inc`` after reset   2^20 (16 ns)
====================  ===================================================================

The slave adds the master's trim so that its time runs at the master's rate,
including the master's own correction. Because ``inc`` is always positive,
the time never moves backward except by a step or set.

Steps and set
~~~~~~~~~~~~~

Three sources can change the time: the servo step, the software step and the
software set. Each has one waiting register. A request is taken into its
register at the end of the cycle in which it is seen, and one waiting request
is applied per cycle. Waiting requests are applied in order of arrival, and
requests that arrive in the same cycle are applied in the order set, software
step, servo step. The new time of a request therefore shows 2 to 4 cycles
after its request cycle (2 when nothing waits ahead of it), and none is
lost.

Taking a step into its register, the sub-second part ``u`` is first clamped
to -(S - 1) .. S - 1. A set's ``ns`` at or above 10^9 is reduced by 10^9
with one second added to ``sec``.

When a request is applied at the end of cycle a, the new time shows in cycle
a+1:

=============  ===============================================================
Request        T(a+1)
=============  ===============================================================
step           T(a) + inc(a) + ``step_sec`` s + ``u`` x 2^-16 ns, normalized
               (``sub`` below S, the seconds modulo 2^48)
set            ``{set_sec, set_ns, 0}`` exactly, with no increment added
=============  ===============================================================

In cycle a+1 ``tod_stepped_o`` pulses and ``tod_step_epoch_o`` shows the
incremented epoch. For the servo step ``srv_step_ack_o`` pulses in the same
cycle. ``srv_step_req_i`` is taken when it is high and no servo step is
waiting or being acknowledged, so the servo must drop it in the cycle after
the acknowledge. A request still high then is a new step.

A software request that arrives while an earlier one of the same kind still
waits replaces it and is ordered as a new arrival. The register port issues
at most one command per two cycles, so this can happen only when a set, a
software step and a servo step all wait at once and software repeats the
same command at once.

PPS output
~~~~~~~~~~

Due instants are the whole seconds and, when the period mode is on, every
``k x P`` ns after a whole second, for ``k`` >= 1 and ``k x P`` < 10^9. P is a
divisor of 10^9 in normal use. A P that does not divide it gives a shorter
last interval, and a P of 0 or of 10^9 and above gives whole seconds only.
The period mode (``cfg_pps_period_en_i``) and P are sampled in the cycle
before each whole second shows and hold for that second.

A due instant fires in the first cycle c whose time T(c), fraction
included, is at or past it. Two nodes whose times agree to within a fraction
of a cycle therefore fire in corresponding cycles. In that cycle
``tod_pps_evt_o`` pulses and ``pps_o`` rises, and ``pps_o`` stays high for
``cfg_pps_width_i`` cycles (none when it is 0). The width is sampled in cycle
c - 1, and a later change of ``cfg_pps_width_i`` does not alter a pulse in
progress. A due instant that fires while ``pps_o`` is still high restarts the
width count. At most one due instant fires per cycle, and the next one is the
previous one plus P. A due instant still pending when a whole second fires is
dropped.

A step or set never fires a due instant. After one, the period sequence stops
and the next due instant is the first whole second after the new time, so the
sequence restarts from there. A pulse in progress keeps its width. After reset
the first due instant is second 1.

External PPS capture
~~~~~~~~~~~~~~~~~~~~

``ext_pps_i`` passes a two-flop synchronizer. In the cycle d in which the
synchronized level is first seen high after being low, T(d) is captured, and
two cycles later ``ext_pps_valid_o`` pulses with

``ext_pps_ts_o = T(d) - 32 ns``, normalized.

The 32 ns remove the two synchronizer stages, so with ideal sampling the
stamp is the time of the last ref edge before the PPS edge, and the PPS edge
lies from 0 to 16 ns after the stamp. The stamp holds until the next capture.

10 MHz level pattern
~~~~~~~~~~~~~~~~~~~~

``ext_10m_i`` passes a two-flop synchronizer, and windows of 25 samples (400
ns, four 10 MHz periods) are taken from it. A window starts in the first
cycle s whose time T(s) is at or past a boundary. Boundaries are the whole
seconds and every 400 ns after each. Bit ``j`` of the pattern is the level of
``ext_10m_i`` sampled at the ref edge that starts cycle s + j, and
``ext10_valid_o`` pulses in cycle s + 26 with the pattern, which then holds
until the next one. Because 16 ns and 100 ns share only 4 ns, the 25 bits
fall in 25 different 4 ns slots of the 100 ns period.

A boundary reached before the current window has its 25th sample starts no
window. A step or set drops the window in progress. With ``n`` the
nanoseconds of the new time, the next boundary is then
``400 x (floor(n / 400) + 2)`` ns of the same second, which is the first
boundary more than 400 ns after the new time. When this value would reach
10^9 (``n`` at or above 999 999 200), the next boundary is the next whole
second, even if that is less than 400 ns away. The margin of one window
covers the 13 cycles that the boundary takes to compute, in which the time
advances by less than 320 ns. After reset the first window starts in the
first cycle (T = 0).

Build without external reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``VP_EXTREF_EN`` = 0, ``ext_pps_valid_o``, ``ext_pps_ts_o``,
``ext10_pattern_o`` and ``ext10_valid_o`` are constant zero and
``ext_pps_i`` and ``ext_10m_i`` are ignored.

Reset
~~~~~

A ref reset returns the time to zero, the increment to 16 ns and the epoch to
0. It drops waiting requests without an acknowledge, ends a PPS pulse, and
clears the external PPS stamp and the 10 MHz pattern. The first cycle after
reset shows T = 0, and a request in that cycle is taken as usual.

Registers
~~~~~~~~~

=================  ===================================================================
Register           Use
=================  ===================================================================
TRIM               ``cfg_trim_i``
PPS_PERIOD         ``cfg_pps_period_i`` (bits 29:0)
PPS_WIDTH          ``cfg_pps_width_i``
CTRL.PPS_PERIOD    ``cfg_pps_period_en_i``
SET_SEC, SET_NS    time for CMD.TOD_SET (``sw_set_req_i``)
STEP_SEC           step seconds for CMD.TOD_STEP (``sw_step_req_i``)
STEP_SUB           step sub-second part for CMD.TOD_STEP
=================  ===================================================================
