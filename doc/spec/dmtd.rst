DDMTD phase detector
--------------------

vp_dmtd is the DDMTD phase detector. It samples the ref clock, the rx clock
and the external 10 MHz input with flops on the helper clock, finds the edges
of the resulting beat signals, and measures the phase of the rx and 10 MHz
beats against the ref beat. Every ref beat produces one per-beat sample, and
blocks of 2^k rx and ext phases give the averaged phases. All measurement
logic runs in the dmtd (helper) domain. Samples and averages cross to the ref
domain through a holding-register handshake, and the configuration, link and
helper-lock state cross the other way through a second one.

In this section N is 2^``VP_DMTD_LOG2``, a phase step is 16 ns / N, and a tag
step is one helper cycle. When the helper runs at exactly 62.5 x N/(N+1) MHz
the ref beat is N helper cycles long and one tag step of the rx channel is one
phase step.

Parameters
~~~~~~~~~~

=================  ==================  =========================================================
Parameter          Default             Meaning
=================  ==================  =========================================================
``VP_EXTREF_EN``   1                   0 removes the 10 MHz sampler and channel. The ext outputs
                                       are then tied to zero and ``smp_ext_10m_i`` is unused.
``VP_DMTD_LOG2``   14                  log2 of N, 10 to 14
``VP_STAMP_STEP``  156 x 2^(14-LOG2)   largest change of the local DAC code over two per-beat
                                       samples that leaves the stamp phase usable (rule F5),
                                       in codes. The default suits the reference VCXO of the
                                       testbench (about 1.5 ppb per code).
=================  ==================  =========================================================

Ports
~~~~~

Widths use ``LOG2`` for ``VP_DMTD_LOG2`` and ``AVG_W`` for
``VP_DMTD_LOG2 + VP_AVG_FRAC_W``.

====================  ===  ==============  ======  ======================================================
Port                  Dir  Width           Domain  Meaning
====================  ===  ==============  ======  ======================================================
``clk_dmtd_i``        in   1                       helper clock
``rst_dmtd_n_i``      in   1               dmtd    reset, asserted asynchronously, released synchronously
``clk_ref_i``         in   1                       ref clock
``rst_ref_n_i``       in   1               ref     reset, as above
``smp_ref_clk_i``     in   1               none    ref clock, sampled as data
``smp_rx_clk_i``      in   1               none    rx clock, sampled as data
``smp_ext_10m_i``     in   1               none    10 MHz input, sampled as data
``cfg_hyst_i``        in   ``VP_HYST_W``   ref     deglitcher hysteresis in samples
``cfg_avg_log2_i``    in   4               ref     k, the log2 of the averaging block
``link_up_i``         in   1               ref     link state from vp_mac
``link_epoch_i``      in   ``VP_EPOCH_W``  ref     link epoch from vp_mac
``hlp_locked_i``      in   1               ref     helper lock from vp_servo
``loc_last_i``        in   ``VP_DAC_W``    ref     last code sent to the local DAC, from vp_osc
``smp_valid_o``       out  1               ref     one-cycle pulse per per-beat sample
``smp_ref_tag_o``     out  ``VP_TAG_W``    ref     tag of the ref edge of this sample
``smp_ref_period_o``  out  ``VP_PER_W``    ref     ref beat period
``smp_ref_slip_o``    out  1               ref     ref slip flag
``smp_rx_ok_o``       out  1               ref     the rx channel gave an edge for this sample
``smp_rx_phase_o``    out  ``LOG2``        ref     rx-to-ref phase in phase steps
``smp_rx_period_o``   out  ``VP_PER_W``    ref     rx beat period
``smp_rx_slip_o``     out  1               ref     rx slip flag
``smp_ext_ok_o``      out  1               ref     the ext channel gave an edge for this sample
``smp_ext_phase_o``   out  ``LOG2``        ref     ext-to-ref phase modulo 4 ns in phase steps
``smp_ext_period_o``  out  ``VP_PER_W``    ref     ext beat period
``smp_ext_slip_o``    out  1               ref     ext slip flag
``rx_avg_o``          out  ``AVG_W``       ref     averaged rx phase, four fraction bits
``rx_avg_valid_o``    out  1               ref     ``rx_avg_o`` may be used
``rx_avg_epoch_o``    out  ``VP_EPOCH_W``  ref     link epoch of ``rx_avg_o``
``ext_avg_o``         out  ``AVG_W``       ref     averaged ext phase, four fraction bits
``ext_avg_valid_o``   out  1               ref     ``ext_avg_o`` may be used
``rx_stamp_fine_o``   out  1               ref     the stamp phase is known (see Stamp phase)
``rx_stamp_sel_o``    out  2               ref     capture choice, top two bits of the newest rx phase
``rx_stamp_phase_o``  out  ``AVG_W + 2``   ref     stamp phase, signed, four fraction bits
``rx_stamp_epoch_o``  out  ``VP_EPOCH_W``  ref     link epoch of the stamp phase
``rx_stamp_calm_o``   out  1               ref     F5 has held for the last 6(N+1) ref cycles
``dmtd_up_o``         out  1               ref     the dmtd domain is out of reset and delivering
====================  ===  ==============  ======  ======================================================

The ``smp_*`` outputs change only in the cycle of an ``smp_valid_o`` pulse and
hold until the next one. Every output is zero while the ref-side half of the
sample crossing is in reset.

Sampling and tags
~~~~~~~~~~~~~~~~~

Each input passes through its own sampler cell (``vp_dmtd_sampler``): one
helper-clock flop that takes the clock as data, followed by a two-flop
synchronizer. The cell is kept as a separate module so that constraints and
placement can treat it alone. A free-running tag counter of ``VP_TAG_W`` bits
counts helper cycles from zero after a dmtd reset and wraps. The tag of a
sample is the value of the tag counter in the cycle the sample leaves the
synchronizer, so every channel sees the same fixed latency and it cancels in
every phase.

The ref and rx channels use every sample. The ext channel uses every 25th
sample, picked by a modulo-25 counter that leaves the dmtd reset at zero
together with the tag counter. Because 62.5 MHz is 6.25 times 10 MHz, that
subsequence beats at N/4 samples per 10 MHz period and places the ext edge at
the 10 MHz phase modulo 4 ns, with 25 phase steps per ext sample.

Deglitcher
~~~~~~~~~~

Each channel has a deglitcher that works on its own sample stream. Its state
is the declared level (reset low), a window flag, the window start tag, an
old-level count and a run count. Let H be ``cfg_hyst_i``, or 1 when it is zero.
For every sample s of the channel, in order:

1. If s differs from the declared level and no window is open, a window opens.
   The window start is the tag of s and the old-level count is zero.
2. If s differs from the declared level, the run count increases by one. When
   it reaches H, an edge is declared: the declared level becomes s, the window
   closes and the run count returns to zero.
3. If s equals the declared level, the run count returns to zero and, when a
   window is open, the old-level count increases by one. A window whose
   old-level count would reach N/16 is closed with no edge declared.

Only rising edges are used. The tag of a rising edge is the centre of its
glitch window::

    tag = window start + S x (old-level count) - (S - 1) / 2      (modulo 2^VP_TAG_W)

with S = 1 for the ref and rx channels and S = 25 for the ext channel, so the
ext correction is 12. The tag is the first transition moved on by the number
of old-level samples inside the window, not the first transition itself,
which is biased early and noisy under jitter. The correction of 12 places an
ext sample in the middle of the 25 helper cycles it stands for, as a full-rate
sample is placed in the middle of its one cycle.

The estimate is good only when H is larger than any run of new-level samples
that can occur before the last old-level sample of the window. At N = 2^14
with 10 ps rms jitter the window is about 60 samples wide, and H = 4 then
declares some edges twice, which shows as slips.

The deglitchers start when the first configuration has arrived from the ref
side after a dmtd reset (see Configuration crossing). A change of H takes
effect on the next sample and can cause one slip on each channel.

Beat periods
~~~~~~~~~~~~

The period of a channel's rising edge is its tag minus the tag of the same
channel's previous rising edge, modulo 2^``VP_TAG_W``. When no rising edge of
that channel was declared in the previous 2^``VP_PER_W`` - 1 helper cycles
(including the first edge after a dmtd reset) the period is all ones. The
per-beat sample reports the ref period of its own ref edge, and for rx and ext
the period of the last edge paired with it.

Pairing and phase
~~~~~~~~~~~~~~~~~

Every rx and ext edge is paired with one ref edge, the nearest one, and its
phase is the tag difference taken modulo the channel's range M (N for rx, N/4
for ext)::

    phase = (tag - paired ref tag) mod M

Let R be the tag of the last ref edge and P its period when a channel edge with
tag X is declared, and d = X - R as a signed ``VP_TAG_W``-bit value.

* If a ref edge has been seen since the dmtd reset and d <= floor(P/2), the
  edge is paired with R at once.
* Otherwise the edge waits. When the next ref edge (tag R') is declared, the
  waiting edge is paired with R' if R' - X < d, or if no earlier ref edge
  exists, and with R otherwise.
* A waiting edge that is followed by another edge of the same channel before
  the next ref edge is discarded, and the newer edge waits in its place.

When the helper runs on frequency the two candidates give the same phase
modulo M. Away from it, pairing with the nearest ref edge keeps the error of a
scale that is not N to the smaller of the two distances.

An edge declared in the same helper cycle as a ref edge is treated as declared
before it. The rx phase is in phase steps (0 to N - 1). The ext phase is also
in phase steps but modulo 4 ns (0 to N/4 - 1), and moves in steps of 25 unless
jitter dithers the ext samples.

Slip flags
~~~~~~~~~~

A slip flag marks a missing or doubled edge. Let P be the period of the last ref edge
declared before the channel edge (for the period check) or before the
sample's own ref edge (for the missing-edge check). The expected period E is
P for rx and ``6 x P + floor(P/4)`` for ext.

===========  ========================================================================
Channel      Slip flag of a per-beat sample is set when
===========  ========================================================================
ref          the ref period or the previous ref period is all ones, or the two differ
             by more than floor(previous / 8)
rx, ext      an edge paired since the previous sample has a period of all ones or a
             period that differs from E by more than floor(E/8), or no edge was
             paired since the previous sample and more than E + floor(E/8) helper
             cycles have passed since the channel's last rising edge was declared
===========  ========================================================================

The period check works on the channel's own edges, so jitter at any phase
(including around the wrap) gives no slip. At N = 2^14 an rx clock 20 ppm off
the ref clock gives a beat period about 25 % (at +20 ppm) or 49 % (at -20 ppm)
away from the ref period, so every rx
edge then carries a slip until the frequency has been pulled in. The first two
ref samples and the first rx and ext edges after a dmtd reset carry slips,
because their periods are all ones. With no signal on the 10 MHz input,
``smp_ext_slip_o`` is set in every sample.

Per-beat samples
~~~~~~~~~~~~~~~~

A per-beat sample is formed when the ref channel declares a rising edge. It
carries the ref tag, period and slip of that edge, and for each of rx and ext:

* ``ok``: at least one edge of the channel was paired since the previous
  sample (including an edge paired by this ref edge),
* ``phase`` and ``period`` of the last such edge, or the values of the previous
  sample when ``ok`` is low,
* ``slip`` as defined above.

When the rx phase is within the jitter of zero, an rx edge can be declared
just before or just after the ref edge it pairs with. One sample then has
``ok`` low and the next carries two paired edges. Only the later one is
reported, but both enter the average, and neither sets a slip. The ext
channel gives an edge about every 6.25 samples.

The sample crosses to the ref domain and appears with an ``smp_valid_o``
pulse 5 dmtd cycles plus 3 to 4 ref cycles after the cycle in which the ref
edge was declared.
If a new sample is formed while the previous one is still crossing (ref edges
closer than about 10 helper cycles, which happens only on a ref slip), the
newer sample replaces the one not yet sent.

Averaging
~~~~~~~~~

The rx and ext phases are averaged over blocks of 2^k paired edges, k =
``cfg_avg_log2_i`` (0 to 15). An edge with a slip is not averaged (see
Clearing). Within a block, each phase enters the sum as its signed distance
from the first phase of the block, modulo M::

    dev  = ((phase - first) mod M), taken as a two's complement value in [-M/2, M/2)
    sum  = sum of dev over the block
    avg  = (16 x first + ((16 x sum + r) >>> k)) mod 16M,   r = 2^(k-1) for k > 0, else 0

The shift is arithmetic, so the fraction is rounded half up. When the block
completes, ``avg`` replaces the channel's average, its valid flag is set, and
a new block starts with the next edge. Because every phase is measured from a
member of its own block, jitter across the wrap gives deviations on both sides
of it and never a whole period, and a phase step between blocks of any size
is followed exactly. (An unwrap against the previous average would stay on
the wrong side after a step of about half a period.)

``rx_avg_o`` is the averaged rx phase in units of 16 ns / 2^(LOG2+4), from 0 to
16N - 1. It is the delay from a rising ref edge to the next rising rx edge.
``ext_avg_o`` is the averaged ext phase in the same units, modulo 4 ns (0 to
4N - 1).

Clearing and validity
~~~~~~~~~~~~~~~~~~~~~

A clearing event empties a channel's block, sets its average to zero and its
valid flag low. The next paired edge starts a new block, so a valid average
always holds 2^k edges taken after the last clearing event.

============================================================  ====  ====
Clearing event (as seen in the dmtd domain)                   rx    ext
============================================================  ====  ====
dmtd reset                                                    yes   yes
ref-side half of the configuration crossing in reset          yes   yes
``hlp_locked_i`` low (every cycle while low)                  yes   yes
``link_up_i`` low (every cycle while low)                     yes   no
``link_epoch_i`` changed                                      yes   no
``cfg_avg_log2_i`` changed                                    yes   yes
a paired edge with a period slip (not averaged)                yes   yes
a sample with a missing-edge slip of the channel              yes   yes
============================================================  ====  ====

A clearing event and a paired edge in the same cycle clear, and the edge is
not averaged. The dmtd domain sees ``link_up_i``, ``link_epoch_i``,
``hlp_locked_i`` and the configuration through the configuration crossing,
within one ref cycle plus 5 dmtd cycles of a change. A link flap shorter than that still changes
the epoch, so it still clears. The average and its valid flag cross with the
next per-beat sample, with the link epoch of the block, which is
``rx_avg_epoch_o``. An average completed by an edge that a ref edge pairs when
it is declared crosses with the sample of the next ref edge.

On the ref side the outputs are registered one ref cycle after the
``smp_valid_o`` pulse that carried them, and gated so that no stale average is
shown during the crossing:

* ``rx_avg_valid_o`` is high when the last sample carried a valid rx average,
  ``link_up_i`` and ``hlp_locked_i`` were high in the previous cycle, and
  ``rx_avg_epoch_o`` equals the ``link_epoch_i`` of the previous cycle.
* ``ext_avg_valid_o`` is high when the last sample carried a valid ext average
  and ``hlp_locked_i`` was high in the previous cycle.

So ``rx_avg_valid_o`` falls one ref cycle after the link goes down, the helper
unlocks or the epoch changes, and rises again only with a sample that carries
2^k edges taken after the dmtd domain saw the new state.

Stamp phase
~~~~~~~~~~~

vp_mac refines each receive stamp with the phase of the rx clock against the
ref clock at the moment of the stamp. The average alone cannot give it: it is
replaced once per block of 2^k edges, so at a stamp it describes the phase one
to two blocks earlier, and while the two clocks are not syntonized the phase
has moved on by then (about 5 ns per block at N = 2^10 and 20 ppm, and more
than a cycle at N = 2^14). The ref side therefore keeps the newest usable rx
sample and gives a stamp phase only while the phase is known to hold.

The newest record is updated in the cycle of every ``smp_valid_o`` pulse:

* a sample with ``smp_rx_ok_o`` high and neither ``smp_rx_slip_o`` nor
  ``smp_ref_slip_o`` set becomes the newest record. It keeps
  p = ``smp_rx_phase_o``, the slope s = ``smp_rx_period_o`` -
  ``smp_ref_period_o`` (signed, in tag steps per beat) and the code c =
  ``loc_last_i``, and its age restarts at zero. The calm count becomes zero
  when the moved flag is set or \|``loc_last_i`` - c of the previous newest
  record\| exceeds ``VP_STAMP_STEP``, and otherwise counts up to 2. The moved
  flag is cleared;
* a sample with ``smp_rx_ok_o`` high and either slip flag set marks the
  newest record unusable until the next sample of the first kind and sets
  the calm count to zero;
* a sample with ``smp_rx_ok_o`` low leaves the record and its age as they are.

A new record holds from the cycle after the pulse, with age zero, and its age
then counts ref cycles and saturates at 3N + 1. A reset of the ref side, a
cycle with ``dmtd_up_o`` low (a dmtd reset seen there) and a cycle in which
``rx_avg_valid_o`` is low after a cycle in which it was high mark the record
unusable and set the calm count to zero, also when a sample of the first
kind arrives in the same cycle. A reset of the ref side also sets c to zero.

The moved flag remembers a load beyond ``VP_STAMP_STEP`` between two
records. It is set from the cycle after any cycle in which
\|``loc_last_i`` - c\| exceeds ``VP_STAMP_STEP`` and no record is taken, and
it stays set until the next record is taken or the ref side is reset. A slip
or a loss leaves it as it is.

Let dev be ``rx_avg_o`` - 16 p taken modulo 16N as a two's complement value
in [-8N, 8N). The stamp phase is known (``rx_stamp_fine_o`` high) in a cycle
when all of the following held in the previous cycle:

=====  ======================================================  ===========================
Rule   Condition                                               At N = 2^10 / 2^14
=====  ======================================================  ===========================
F1     ``rx_avg_valid_o`` high                                 (link epoch current)
F2     the newest record is usable and its age is at most 3N   3,072 / 49,152 ref cycles
       ref cycles
F3     \|s\| <= ``S_MAX`` = N/256 tag steps per beat           4 / 64 (3.8 ppm / 0.24 ppm)
F4     \|dev\| <= ``D_MAX`` = N/4 (0.25 ns)                    256 / 4,096 average units
F5     the calm count is 2, the moved flag is clear, and       2,496 / 156 codes (default)
       \|``loc_last_i`` - c\| <= ``VP_STAMP_STEP``
=====  ======================================================  ===========================

In that cycle ``rx_stamp_sel_o`` is the top two bits of p,
``rx_stamp_phase_o`` is 16 p + dev, and ``rx_stamp_epoch_o`` is
``rx_avg_epoch_o``, all from the previous cycle's values. The stamp phase is
the average unwrapped about the newest sample, in units of 16 ns / 2^(LOG2+4)
as ``rx_avg_o``. It ranges from -N/4 to 16N + N/4 - 1 and is measured from
the rising ref edge that p is measured from, so it is slightly negative, or a
little over 16 ns, when the average and the newest sample lie on opposite
sides of the wrap. When ``rx_stamp_fine_o`` is low the three other outputs
read zero.

Bound. F3 limits the measured slope to N/256 tag steps per beat (0.0625 ns
per beat at every N). The slope of a record is measured over the beat before
it, so it cannot show a change of the local frequency made after that beat.
F5 covers the changes made by this node. A load of the local DAC that moves
the code by more than ``VP_STAMP_STEP`` from the code of the newest record
makes the stamp phase unknown at once, and the moved flag keeps it unknown
when the code returns before the next record. Such a load and return still
move the phase by the frequency change times the time in between (1.17 ns
for 4,000 codes held for 12,000 cycles with the testbench's VCXO), while the
code, the slope and the phase of the newest record show nothing of it. The record that
follows the load sets the calm count to zero, so the stamp phase stays
unknown until the second record after that one. The phase and the slope of
the second record are measured at rx edges after the record that followed
the load, and so after every code beyond ``VP_STAMP_STEP``. From the last
such code the stamp phase is therefore unknown for two to three beats, and
for longer when a sample carries no rx edge or a slip.
``VP_STAMP_STEP`` is the code change that moves the slope by N/256 steps per
beat, so while the stamp phase is known the true slope is at most
2 x N/256 + 2 steps per beat, with 2 steps for the jitter of the two periods.

The phase p was measured at an rx edge up to one beat before its record was
taken, and F2 limits the age to three beats, so the phase moves by at most
4 x (2 x N/256 + 2) phase steps between that edge and a stamp: 0.625 ns at
N = 2^10 and 0.51 ns at 2^14. A raw sample is within 50 ps of its edge (the
first target), and F4 keeps the average within 0.25 ns of p. The stamp phase
is therefore within 1 ns of the true phase at the stamp, and the newest
sample within 0.7 ns, so its top two bits choose a capture that is sampled
at least 3.3 ns away from the counter change. The specification of the
receive stamp in vp_mac states the stamp error that follows.

A master cannot see the far node's DAC, so a large load in the slave would
leave the master's stamps of the slave's frames marked fine with the old
slope. A calm counter counts the consecutive ref cycles in which F5 held in
the previous cycle, saturating at 6(N+1), and returns to zero in every cycle
in which it did not. ``rx_stamp_calm_o`` is high while the counter is at
6(N+1), and the slave sends a Delay_Req only while it is high (Protocol
engine, Writers). A Delay_Req therefore leaves the slave at least six beats
after its last large load, also when the code has since returned. By then
the master's newest record was taken at least two beats after the load, even
with one sample without an rx edge, so its slope is measured wholly after
it, and the bound holds for the master's t4 as well.

F3 and F4 together hold only after the frequency has been pulled in. After a
step of the slope the average needs about 2^k beats to come within F4, so at
k = 4 the first fine stamp needs the slope within about N/480 (2.0 ppm at
N = 2^10, 0.13 ppm at N = 2^14) for a whole block. Before the phase loop
closes, the frequency loop only holds the slope within FREQ_TOL, so fine
stamps, and with them the records that acquisition waits for, need
(2^k - 1)/2 x FREQ_TOL <= N/64, that is k <= 5 at N = 2^10 and k <= 8 at
2^14 with the FREQ_TOL values of the servo specification. A slave that is
not yet syntonized therefore makes only coarse stamps, and so does a master
for the frames of such a slave.

Configuration crossing
~~~~~~~~~~~~~~~~~~~~~~

The ref side sends ``{cfg_hyst_i, cfg_avg_log2_i, link_up_i, link_epoch_i,
hlp_locked_i}`` through a holding register whenever that value differs from
the last one sent, and once after every reset of the crossing. Values that
change while a transfer is in flight are sent with the next transfer, so the
dmtd domain always ends with the current value.

While the ref-side half of this crossing is in reset, the dmtd domain treats
the link as down and the helper as unlocked, and it keeps its last H and k.

Registers
~~~~~~~~~

``DMTD_CFG`` in vp_csr drives the two configuration inputs. Its reset value is
the top-level parameter ``VP_RST_DMTD_CFG`` (0x0000_0420).

=======  ========  ==================================================
Bits     Field     Meaning
=======  ========  ==================================================
7:0      hyst      H, hysteresis in samples (0 acts as 1)
11:8     avg_log2  k, log2 of the averaging block
=======  ========  ==================================================

The reset value gives H = 32 and k = 4. A hysteresis of 4 is too small at
N = 2^14 with 10 ps rms jitter, where the glitch window is about 60 samples
wide.

Resets
~~~~~~

=====================  ==================================================================
Reset alone            Outcome
=====================  ==================================================================
dmtd                   Tag counter, deglitchers, pairing, averages and both crossings are
                       cleared at once. On the ref side ``smp_valid_o`` stops, the
                       ``smp_*`` outputs, averages and valid flags read zero, and
                       ``dmtd_up_o`` is low within one ref cycle of the reset reaching
                       the ref side, and the stamp outputs read zero one cycle later.
                       After the release the configuration is sent again, the
                       deglitchers start, and ``dmtd_up_o`` rises in the cycle after
                       the first per-beat sample. The averages are valid again 2^k
                       edges later.
ref                    Both crossings are flushed and every ref-side output reads zero.
                       The tag counter and deglitchers keep running. The dmtd domain
                       sees the link down and the helper unlocked, so both averages are
                       cleared. After the release the configuration is sent again and
                       ``dmtd_up_o`` rises with the next per-beat sample.
=====================  ==================================================================

A crossing leaves reset 2 to 3 cycles of each of its clocks after both resets
are released, and it accepts its first transfer in the cycle after that.

No per-beat sample reaches the ref side while the dmtd reset is asserted, and
the ref side gives no valid average, no stamp phase and no calm flag from a
domain that is in reset or has just left it. The first sample after the
release carries the ref slip, because its ref period is all ones, and it
arrives while ``dmtd_up_o`` is still low, so it never becomes the newest
stamp record. ``rx_stamp_calm_o`` is low from the second cycle after
``dmtd_up_o`` falls and rises again no earlier than 6(N+1) ref cycles after
the second usable record, so a Delay_Req wanted in that time is held
(Protocol engine, Writers).
The stamp phase is known again only once the average is valid, 2^k edges
after the release.

Sampler model in benches
~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench can replace ``vp_dmtd_sampler`` with a model of the same
name and ports (``vp_dmtd_sampler_meta``). When an edge of the sampled clock
falls within a metastability window centred on the rising helper edge, the
sampling flop takes a random value. The window is 20 ps wide (10 ps each side),
set by the parameter ``META_WINDOW_PS`` or the plusarg ``+meta_window_ps``.
The model decides the value 10 ps after the helper edge, well before the
synchronizer samples it.
