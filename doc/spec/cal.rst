Calibration
-----------

vp_cal turns each exchange record into the one-way delay, the offset and the
phase setpoint. It takes one record at a time on ``rec_valid_i`` and
``rec_ready_o``, and answers every record with exactly one ``cal_valid_o`` or
one ``cal_reject_o`` pulse before it takes the next. All quantities are in
2^-16 ns unless a unit is given. Signed values are two's complement, and every
sum and difference below is taken modulo 2^64 unless another width is given.

Ports
~~~~~

====================  ===  =====  ===================================================
Port                  Dir  Width  Description
====================  ===  =====  ===================================================
cfg_dtx_i             in   32     own fixed transmit delay, unsigned
cfg_drx_i             in   32     own fixed receive delay, unsigned
cfg_alpha_i           in   32     fiber asymmetry alpha, signed, 2^-32 units
cfg_alpha_wr_i        in   1      one cycle, alpha was written
cfg_median_n_i        in   4      median length N
cfg_outlier_bound_i   in   32     outlier bound, unsigned
link_bitslide_i       in   5      own receive bit slide in UI
cfg_role_master_i     in   1      node is a master, so the peer trim is not used
cfg_trim_i            in   32     own trim, signed, 2^-16 ns per cycle
peer_trim_i           in   32     master's trim from the calibration TLV, same format
peer_trim_valid_i     in   1      ``peer_trim_i`` is valid
rec_valid_i           in   1      a record is offered
rec_ready_o           out  1      the record is taken when both are high
rec_t1_i .. rec_t4_i  in   94     stamps, ``{sec, ns, frac}``
rec_cf_ms_i           in   64     correction master to slave, signed
rec_cf_sm_i           in   64     correction slave to master, signed
rec_peer_dtx_i        in   32     master's fixed transmit delay, unsigned
rec_peer_drx_i        in   32     master's fixed receive delay, unsigned
rec_peer_slide_i      in   5      master's receive bit slide in UI
cal_valid_o           out  1      one cycle, a new result
cal_reject_o          out  1      one cycle, the record was an outlier
cal_delay_ms_o        out  64     one-way delay master to slave, signed
cal_fiber_mm_o        out  64     filtered fiber round trip (the median), signed
cal_offset_sec_o      out  48     offset seconds, signed
cal_offset_sub_o      out  64     offset sub-second or whole offset, signed
cal_offset_large_o    out  1      the offset is split into seconds and sub-second
cal_cycle_phase_o     out  20     time scale difference inside one ref cycle
cal_t2_o              out  94     ``t2`` of the result's record
cal_setpoint_o        out  LOG2   phase setpoint in DDMTD steps
cal_setpoint_valid_o  out  1      a calibration exists
cal_setpoint_upd_o    out  1      one cycle, ``cal_setpoint_o`` was loaded
cal_ratio_busy_o      out  1      the ratio divider is running
cal_ratio_done_o      out  1      one cycle, the ratio divider finished
====================  ===  =====  ===================================================

Every output except ``rec_ready_o`` and the pulses holds until it is loaded
again. ``cal_valid_o`` loads all of them at once. ``cal_reject_o`` loads none.

Record arithmetic
~~~~~~~~~~~~~~~~~

For a stamp ``t``, ``sub(t) = t.ns x 2^16 + t.frac``. A record is computed with
the configuration (the trim inputs included), the own bit slide ``b`` (``link_bitslide_i``) and the ratio
``R`` in force in the cycle in which it is taken.

==================  =======================================================================
Quantity            Definition
==================  =======================================================================
``d(a, b)``         ``(a.sec - b.sec) x 10^9 x 2^16 + sub(a) - sub(b)``, modulo 2^64. The
                    seconds difference is taken modulo 2^48, and since 10^9 x 2^16 x 2^48
                    is a multiple of 2^64 it needs no sign extension.
``delay_mm``        ``d(t4, t1) - d(t3, t2) - cf_ms - cf_sm``
``drx_m``           ``peer_drx + peer_slide x 52429``
``drx_s``           ``drx + b x 52429``
``fiber_mm``        ``delay_mm - (peer_dtx + drx_m + dtx + drx_s)``
``m``               median of the history after ``fiber_mm`` is added (see below)
``fiber_ms``        ``(m x R + 2^33) >>> 34``, an exact signed product, then a floor
``delay_ms``        ``peer_dtx + fiber_ms + drx_s``
==================  =======================================================================

One UI is 800 ps, which is 52428.8 units. The constant 52429
(``VP_UI_SUB``) rounds it up, an error of 0.2 units per UI (58 fs at 19
UI). ``fiber_mm`` contains neither bit slide, so the history stays valid
across a relock.

Median filter
~~~~~~~~~~~~~

The filter uses ``Ne`` = ``cfg_median_n_i`` with bit 0 forced to 1, so values
from 1 to 15 are odd (0 acts as 1, an even value as the next odd one). The
history holds the last ``Ne`` values of ``fiber_mm`` in registers kept in
ascending signed order. Let ``k`` be the number held and ``v[0..k-1]`` the
sorted values. The median is ``v[(k - 1) >> 1]``, the lower middle when ``k``
is even.

Each record is handled in this order:

#. If ``Ne`` differs from the value used for the previous record (or this is
   the first record since reset), the history is cleared first.
#. Outlier test. When ``k = Ne`` the record is an outlier if
   ``|fiber_mm - median| > cfg_outlier_bound_i``, with the median before this
   record and the difference taken as an exact 65-bit signed value. While
   fewer than ``Ne`` values are held no record is an outlier.
#. ``fiber_mm`` enters the history, outlier or not. When ``k = Ne`` the oldest
   value leaves first. An outlier enters so that a real change of the fiber
   delay is accepted after ``(Ne + 1) / 2`` records instead of being rejected
   for ever.
#. An outlier pulses ``cal_reject_o`` and gives no result. Any other record
   goes on with ``m`` = the median after insertion.

The filter takes 4 cycles per record when the history is full and 3 before.

Ratio
~~~~~

``R = (1 + alpha) / (2 + alpha)`` is held as an unsigned value with 34
fraction bits:

``R = floor(((2^32 + alpha) x 2^35 / (2^33 + alpha) + 1) / 2)``,

the exact quotient rounded to the nearest, a half rounded up. alpha lies in
-0.5 .. 0.5, so R lies from 1/3 to 0.6. A sequential divider finds 35
quotient bits, one per cycle, with ``cfg_alpha_i`` of the cycle of a
``cfg_alpha_wr_i`` pulse, or of the first cycle after reset. For a pulse in
cycle p, ``cal_ratio_busy_o`` is high in cycles p+1 to p+35, and in cycle
p+36 ``cal_ratio_done_o`` pulses and R takes the new value. After reset busy
is high in cycles 0 to 35 and done pulses in cycle 36. A write during a
division restarts it with the new alpha, and only the last one pulses done.
No record is taken while the divider is busy, so a record offered then waits.
A record taken in the cycle of a pulse, or earlier, is finished with the old
ratio.

Offset
~~~~~~

The offset is ``t2 - t1 - delay_ms - cf_ms`` (local time minus master time).
It is formed from ``sd = t2.sec - t1.sec`` (48-bit, signed) and
``u = sub(t2) - sub(t1) - delay_ms - cf_ms``.

========================  ===============================  ======================
Case                      ``cal_offset_sub_o``             ``cal_offset_sec_o``
========================  ===============================  ======================
-1 <= ``sd`` <= 1         ``u + sd x 10^9 x 2^16``         0
other ``sd``, u < 0       ``u + 10^9 x 2^16``              ``sd - 1``
other ``sd``, 0 <= u < S  ``u``                            ``sd``
other ``sd``, u >= S      ``u - 10^9 x 2^16``              ``sd + 1``
========================  ===============================  ======================

``cal_offset_large_o`` is high in the three cases with ``sd`` outside -1..1.
There the offset is ``cal_offset_sec_o`` seconds plus ``cal_offset_sub_o``,
and the sub-second part lies in 0 .. S - 1 whenever ``|delay_ms + cf_ms|`` is
below one second (S = 10^9 x 2^16). The seconds are taken modulo 2^48.

``cal_t2_o`` is ``t2``.

Cycle phase
~~~~~~~~~~~

``cal_cycle_phase_o`` is the difference of the two time scales inside one ref
cycle, the own time minus the master time at the master's ref edge that
carries t1. Both t1 and t3 are stamps of ref edges, but two corrections are
needed before their difference modulo 16 ns is exact. The fraction of t1
travels in ``cf_ms`` (Protocol engine, Frames sent), so the whole stamp is
t1 + ``cf_ms``. The own time of day advances by 2^20 + ``tr`` per cycle, where
``tr`` is the clamped trim of vp_tod, and t3 is taken ``n`` cycles after the
edge of t1, so the difference also holds ``n x tr``.

=====================  =======================================================================
Quantity               Definition
=====================  =======================================================================
``tr``                 ``cfg_trim_i``, plus ``peer_trim_i`` when ``cfg_role_master_i`` is low
                       and ``peer_trim_valid_i`` is high (33-bit signed sum), limited to
                       -2^19 .. 2^19 - 1
``n``                  ``(d(t3, t2) + delay_ms + 2^19) >>> 20``
``cal_cycle_phase_o``  ``{t3.ns[3:0], t3.frac} - {t1.ns[3:0], t1.frac} - cf_ms - n x tr``,
                       modulo 2^20
=====================  =======================================================================

Only the low 20 bits of ``cf_ms``, ``n`` and ``tr`` enter the result.
``d(t3, t2) + delay_ms`` is the own time that has passed from the edge of t1
to t3, because the Sync arrives ``delay_ms`` after t1. It is divided by 2^20
and not by 2^20 + ``tr``, so ``n`` can be off by about ``n x tr / 2^20`` and
the result by that many times ``tr`` units, about 0.4 ps for a trim of 20
units with t3 taken 1 ms after t1. A record whose exchange spans a change of
the trim is off by ``n`` times the change.

Phase setpoint
~~~~~~~~~~~~~~

``cal_setpoint_o = ((delay_ms mod 2^20) + 2^(19 - LOG2)) >> (20 - LOG2)``,
modulo 2^LOG2. It is ``delay_ms`` modulo 16 ns in DDMTD steps of 16 ns / N,
rounded to the nearest with a half rounded up, and a value within half a
step of 16 ns gives 0. It is loaded, with a ``cal_setpoint_upd_o`` pulse,
with every ``cal_valid_o``. The first result sets ``cal_setpoint_valid_o``,
which then stays high until reset.

The bit slide of the current setpoint is the ``b`` of its record. When, in a
cycle c with ``cal_setpoint_valid_o`` high and no record in progress,
``link_bitslide_i`` differs from it, a recompute starts. It goes ahead of a
waiting record, whatever the divider is doing. In cycle c+1 ``cfg_drx_i`` and
``link_bitslide_i`` are sampled and the delay is formed again as
``peer_dtx + fiber_ms + cfg_drx_i + link_bitslide_i x 52429`` with
``peer_dtx`` and ``fiber_ms`` of the last result. In cycle c+3 the setpoint
shows the new value, with ``cal_setpoint_upd_o``, and the sampled bit slide
becomes the bit slide of the setpoint. Only the setpoint changes.
``cal_delay_ms_o`` and the other results hold, and ``cal_valid_o`` does not
pulse.

Timing
~~~~~~

A record taken in cycle 0 gives its ``cal_reject_o`` in cycle 14, or its
``cal_valid_o`` in cycle 52 (51 when the history was not full).
``rec_ready_o`` is high only when no record or recompute is in progress, no
recompute is due and the divider is idle. It is high again in the cycle of
the answer pulse, so a waiting record can be taken in that cycle.

Reset
~~~~~

A ref reset clears the history, the results and ``cal_setpoint_valid_o``, and
starts the ratio divider again after release, so ``rec_ready_o`` stays low
in the first 36 cycles. A record in progress is lost without an answer, and
the next record finds an empty history.

Registers
~~~~~~~~~

=====================  ===============================================
Register               Use
=====================  ===============================================
DTX, DRX               ``cfg_dtx_i``, ``cfg_drx_i``
ALPHA                  ``cfg_alpha_i``, a write pulses ``cfg_alpha_wr_i``
MEDIAN                 ``cfg_median_n_i`` (bits 3:0)
OUTLIER_BOUND          ``cfg_outlier_bound_i``
DELAY_MS               ``cal_delay_ms_o``
OFFSET_SUB             ``cal_offset_sub_o``
OFFSET_SEC             ``cal_offset_sec_o``
FIBER_MM               ``cal_fiber_mm_o``
SETPOINT               ``cal_setpoint_o``
STATUS.RATIO_BUSY      ``cal_ratio_busy_o``
=====================  ===============================================
