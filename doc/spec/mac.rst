Ethernet MAC
------------

vp_mac frames the GMII-16 receive stream in the rx domain, checks it and
hands every frame to the ref domain through a 16-word asynchronous FIFO. It
timestamps each start-of-frame delimiter (SFD) against the time of day, keeps
the link state and the bit slide, and builds transmit frames from the vp_ptp
stream in the ref domain. Both directions carry two octets per cycle, with
lane 0 (bits 7:0, ``dv[0]``, ``er[0]``) first in time.

Ports
~~~~~

====================  ===  ==========  ======  ================================================
Port                  Dir  Width       Domain  Description
====================  ===  ==========  ======  ================================================
pcs_rx_data_i         in   16          rx      received octets
pcs_rx_dv_i           in   2           rx      data valid per lane
pcs_rx_er_i           in   2           rx      receive error per lane
pcs_rx_sync_i         in   1           rx      PCS synchronized
pcs_rx_bitslide_i     in   5           rx      comma aligner bit slide
pcs_tx_data_o         out  16          ref     transmitted octets
pcs_tx_en_o           out  2           ref     transmit enable per lane
pcs_tx_er_o           out  2           ref     transmit error per lane
tod_sec_i             in   48          ref     time of day, seconds
tod_ns_i              in   30          ref     time of day, ns
tod_frac_i            in   16          ref     time of day, 2^-16 ns
tod_step_epoch_i      in   8           ref     step epoch of the time of day
dmtd_stamp_fine_i     in   1           ref     the stamp phase is known
dmtd_stamp_sel_i      in   2           ref     capture choice
dmtd_stamp_phase_i    in   LOG2 + 6    ref     signed stamp phase, four fraction bits
dmtd_stamp_epoch_i    in   8           ref     link epoch of the stamp phase
link_up_o             out  1           ref     link is up
link_epoch_o          out  8           ref     count of link-ups, modulo 256
link_bitslide_o       out  5           ref     bit slide latched at the last link-up
rx_valid_o            out  1           ref     receive word valid
rx_data_o             out  16          ref     receive word, bits 7:0 first
rx_sof_o              out  1           ref     first word of a frame
rx_eof_o              out  1           ref     last word of a frame
rx_last_one_o         out  1           ref     last word holds one octet, in bits 7:0
rx_status_o           out  3           ref     end status, valid with ``rx_eof_o``
rx_fnum_o             out  4           ref     frame number, valid with ``rx_sof_o``
rx_ts_valid_o         out  1           ref     one cycle per receive timestamp
rx_ts_fnum_o          out  4           ref     frame number of the timestamp
rx_ts_o               out  94          ref     ``{sec, ns, frac}``
rx_ts_coarse_o        out  1           ref     stamp known to one ref cycle only
rx_ts_step_epoch_o    out  8           ref     step epoch at the capture
rx_ts_link_epoch_o    out  8           ref     link epoch at the capture
tx_valid_i            in   1           ref     transmit word valid
tx_data_i             in   16          ref     transmit word, bits 7:0 first
tx_sof_i              in   1           ref     first word of a frame
tx_eof_i              in   1           ref     last word of a frame
tx_last_one_i         in   1           ref     last word holds one octet, in bits 7:0
tx_tag_i              in   3           ref     message tag, valid with ``tx_sof_i``
tx_ready_o            out  1           ref     transmit word accepted
tx_ts_valid_o         out  1           ref     one cycle per transmit timestamp
tx_ts_tag_o           out  3           ref     tag of the frame
tx_ts_o               out  94          ref     ``{sec, ns, frac}``
tx_ts_step_epoch_o    out  8           ref     step epoch at the SFD
mac_evt_o             out  3           ref     one-cycle events: [0] frame sent,
                                               [1] link up, [2] link down
====================  ===  ==========  ======  ================================================

LOG2 is ``VP_DMTD_LOG2``. Outputs that come with a one-cycle valid hold
their value until the next one.

Receive framing
~~~~~~~~~~~~~~~

Outside a frame the receiver looks for an octet 0xD5 with ``dv`` high whose
predecessor in time is 0x55 with ``dv`` high. That octet is the SFD, and it
can sit in either lane. An SFD is not accepted in the rx cycle that follows an
accepted SFD. The frame is every octet after the SFD up to, and not including,
the first octet with ``dv`` low. Octets that follow the end in the same rx
cycle do not belong to the frame, though a 0x55 in lane 1 there can precede an
SFD in lane 0 of the next cycle. Frames may therefore follow each other with
one idle octet and one preamble octet between them, and every one is received,
provided each frame has at least one octet after its SFD. After an empty frame
the next SFD must come at least two rx cycles later, or it is ignored.

The frame length n counts the octets after the SFD, FCS included. The FCS
is removed, and the remaining n - 4 octets are delivered in
ceil((n - 4) / 2) words. A frame with n of 4 or less is delivered as a single
word with ``rx_sof_o``, ``rx_eof_o`` and ``rx_last_one_o`` high and data
0x0000. The end status is the first that applies in this table.

========  ==========  ==============================================================
Value     Status      Condition
========  ==========  ==============================================================
5         overflow    at least one word of the frame did not fit in the FIFO
2         PHY error   ``er`` was high on the SFD or on any octet of the frame
3         runt        n < 64
4         giant       n > 1522
1         FCS         CRC-32 over the n octets is not the residue 0xDEBB20E3
0         good        none of the above
========  ==========  ==============================================================

The CRC is the IEEE 802.3 CRC-32, bit-reflected, preset to all ones and
without the final inversion, so a frame with a correct FCS leaves the residue
in the register. Frames of any length are delivered in full. The length
counter saturates at 2047.

Receive FIFO
~~~~~~~~~~~~

Every frame whose SFD was accepted while the FIFO was active is written with
its end status. The FIFO holds 16 words. A data word is written only when at
least two entries are free as seen from the rx side, so the last entry is
kept for an end word. Once a word of a frame has been dropped, no further
data word of that frame is written, and its end word carries the overflow
status. That end word carries ``rx_sof_o`` too when no earlier word of the
frame was written. An end word that finds the FIFO full waits in a one-entry
holding register and is written at the first free entry, and data words that
arrive while it waits are dropped as overflow of their own frame. If a second
end word arrives while the first still waits, its frame is lost with no word
at all. That needs a ref clock that reads far slower than the rx clock writes,
and the timestamp of the lost frame then lets the next start of frame leave
the FIFO early.

The ref side reads a word in every cycle in which one is available, with one
exception: a word with ``sof`` is held until the timestamp of its SFD has been
presented. The read side counts one credit for each ``rx_ts_valid_o`` and
spends one for each start of frame, and a start of frame is read only while
the count is above zero. Each word read appears on the ``rx_*`` outputs in the
next cycle, so ``rx_sof_o`` is always at least one cycle after the timestamp
of the same frame. There is no backpressure, and the stream can pause between
any two words.

``rx_fnum_o`` and ``rx_ts_fnum_o`` both number SFDs modulo 16, starting at 0
after each flush of the FIFO (see Resets).

Receive timestamp
~~~~~~~~~~~~~~~~~

Call E the rising rx edge that launches the SFD word on
``pcs_rx_data_i``, one rx cycle before vp_mac samples it. The stamp is
T(E) + 8 ns for an SFD in lane 0 and T(E) + 16 ns in lane 1, the time at
which the octet after the SFD begins.

An rx counter, incremented at E + 3 rx cycles, crosses to the ref domain
through two captures: one synchronizer clocked on the rising ref edge and one
on the falling edge, each followed by change detection that latches the time
of day. The falling-edge path assumes a 50% ref clock duty cycle. Let R be the
rising ref edge that the stamp phase is measured from (the last rising ref
edge at or before the counter change for a coarse stamp, and within the
stamp phase's error of it for a fine one), and phi the delay from R to the
change. vp_dmtd gives phi as the stamp phase
phi = ``dmtd_stamp_phase_i`` x 16 ns / 2^(LOG2 + 4), and the capture choice
``dmtd_stamp_sel_i``, the top two bits of the newest rx phase, picks the
capture that is sampled at least 3.3 ns away from the counter change (DDMTD
phase detector, Stamp phase). Both are known only while
``dmtd_stamp_fine_i`` is high.

===========  ==================  ==========================  ======  ========
Capture      phi of the newest   Capture used                C       L - T(R)
choice       sample
===========  ==================  ==========================  ======  ========
00           0 to 4 ns           falling edge, R + 8 ns      96 ns   48 ns
01, 10       4 to 12 ns          rising edge, R + 16 ns      96 ns   48 ns
11           12 to 16 ns         falling edge, R + 24 ns     112 ns  64 ns
coarse       unknown             rising edge                 96 ns   48 ns
===========  ==================  ==========================  ======  ========

L is the time of day latched by the chosen capture, with L - T(R) as in the
table when the time of day advances by exactly 16 ns per cycle. Because the
stamp phase is measured from the same R as the newest sample, it can be
slightly negative for choice 00 or a little over 16 ns for choice 11, and it
enters the stamp with its sign.
The stamp is computed in units of 2^-16 ns as follows.

#. ``mag = (C - 8 x (lane + 1)) x 2^16 - (coarse ? 0 : dmtd_stamp_phase_i x 2^(16 - LOG2))``,
   with the stamp phase taken as a signed value, which lies between 80 ns and
   104 ns less phi.
#. ``sub = L.ns x 2^16 + L.frac - mag``.
#. If ``sub`` is negative, the stamp is ``{L.sec - 1, floor(sub / 2^16) + 10^9, sub mod 2^16}``,
   seconds modulo 2^48, with the floor quotient and a remainder from 0 to
   2^16 - 1. Otherwise it is ``{L.sec, sub / 2^16, sub mod 2^16}``.

A fine stamp is within 1 ns of the true value, the bound of the stamp
phase, plus one average step (16 ns / 2^(LOG2 + 4)) for the truncation of
phi. A frequency trim of the time of day adds mag / 16 ns times the trim per
cycle, at most 6.5 times, because the stamp is formed back from L over mag.
Both bounds, this one and the coarse one below, also take in the deviation of
the rx clock from its nominal period over the three rx cycles from E to the
counter change (about 0.06 ns with 10 ps rms jitter), because the stamp places
the change at exactly E + 48 ns.

``rx_ts_coarse_o`` is high, and the phase term is left out, when
``dmtd_stamp_fine_i`` is low or ``dmtd_stamp_epoch_i`` differs from
``link_epoch_o`` in the same cycle as the registered stamp inputs. A coarse
stamp is within 16 ns of the true value on either side. Coarse stamps are expected while the local clock is not syntonized to
the far one: a slave makes only coarse receive stamps until its frequency has
been pulled in, and a master makes coarse stamps of that slave's frames for
the same time. ``rx_ts_step_epoch_o`` and ``rx_ts_link_epoch_o`` are latched
together with L.

The stamp inputs are registered, and a stamp is formed in the first cycle in
which the capture named by the registered inputs (the coarse row when they
are not fine) has latched its SFD. The capture choice, the stamp phase, its
fine flag and epoch are therefore those of the cycle before, which is the
cycle in which L is latched while the inputs hold. They cannot be taken from
the cycle of L in every case, because the chosen capture itself decides when
L is latched. When the choice changes between the latches of the two
captures, the stamp uses L of the newly chosen capture, which has also seen
the SFD, and every SFD is still stamped exactly once.

``rx_ts_valid_o`` is high four cycles after the cycle in which the stamp is
formed, which is five cycles after the cycle in which L is latched while the
capture choice holds.
Timestamps come in SFD order, one per counted SFD, at up to one per cycle.
Because two SFDs are at least two rx cycles apart, the counter changes at most
once per two rx cycles, and every SFD is seen by both captures while the ref
clock runs at more than half the rx frequency.

Link
~~~~

The rx side registers ``pcs_rx_sync_i`` and records each change of its level,
at most one change per two rx cycles, so a change that comes sooner is
recorded a cycle late. The bit slide is latched from the registered
``pcs_rx_bitslide_i`` in the rx cycle in which a rise is recorded. An rx
activity bit toggles every two rx cycles, and the rx clock counts as alive
while the ref side has seen it change within the last 15 ref cycles.

``link_up_o`` is high while the recorded level is high, the rx clock is alive
and the receive FIFO is active on the ref side, all as seen through their
synchronizers. In the cycle in which ``link_up_o`` rises, ``link_epoch_o``
increments and ``link_bitslide_o`` takes the latched bit slide, and
``mac_evt_o[1]`` pulses. ``mac_evt_o[2]`` pulses in the cycle in which it
falls. A sync drop of any length down to one rx cycle gives a link-down and a
link-up with a new epoch.

The recorded level crosses to the ref side as a two-bit Gray count of its
changes, which passes one register after its synchronizer. While the rx clock
is alive and the FIFO is active, a recorded change reaches ``link_up_o`` at the
fourth rising ref edge after it, or at the fifth when the change comes too
close to the first of those edges to be captured there. An rx reset clears the
count and the FIFO's rx-side ready flag together and can move the count by two
steps at once, so a capture in between can read a level that was never
recorded. The extra register delays that reading until the FIFO is inactive
on the ref side (Architecture, Timing constraints), so an rx reset never makes
the link rise.

Transmit
~~~~~~~~

A frame starts when ``tx_valid_i`` and ``tx_sof_i`` are high, no frame is in
progress and the gap after the last frame has passed. The first word is not
accepted at once: ``tx_ready_o`` stays low while three preamble words go out,
and rises in the cycle in which the SFD word is on ``pcs_tx_data_o``. From
then on it stays high until the word with ``tx_eof_i`` is accepted, and the
source must present a word in every cycle. Outside a frame ``tx_ready_o`` is
high only for a valid word without ``tx_sof_i``, which is dropped.

=====================  ==========  ===================================================
Word                   en          data
=====================  ==========  ===================================================
preamble (3 words)     11          0x5555
SFD                    11          0xD555, the SFD in lane 1
frame words            11          as accepted, one cycle later
padding                11          0x0000 until 60 octets have been sent
FCS                    11 or 01    ~CRC, least significant octet first
=====================  ==========  ===================================================

A last word of one octet is followed directly by padding or by the first FCS
octet in lane 1. The FCS covers the frame and its padding. After the last
word at least six idle cycles (12 octets) pass before the next preamble.

If ``tx_valid_i`` is low in a cycle in which a frame's ``tx_ready_o`` is high,
the frame is aborted: the next word on the line has ``en`` and ``er`` at 11
and data 0x0000, the line then goes idle for the gap, and words are accepted
and dropped until one with ``tx_eof_i``.

The transmit timestamp is T(c) + 16 ns, where c is the cycle in which the SFD
word is on ``pcs_tx_data_o``, normalized so that ns stays below 10^9. It comes
with the tag and the step epoch of cycle c, three cycles after c, for every
frame whose SFD was sent, aborted frames included. ``mac_evt_o[0]`` pulses in
the cycle in which the last word of a frame (FCS or abort) is on the line.

Resets
~~~~~~

The receive FIFO crosses between the domains with a handshake. Each side
publishes a ready flag, and a side is active while its own flag and its view
of the other side's flag are both set. A side whose view of the other side's
flag falls flushes its pointers and its state at once. The SFD counter is
cleared while the write side is flushed.

Each side also has a beat flag, which toggles in every cycle of its own
clock in which that side is not active. A side leaving reset stays flushed
until it has seen three toggles of the other side's beat and then finds the
other side's pointer at zero. The rx clock stops whenever the link's
recovered clock goes away, and either clock can run slow, so the other side
can hold a stale ready flag and pointer in its synchronizers for as long as
its clock is stopped. Three toggles are enough for the other side to have
taken the dropped ready flag through its synchronizer and to have cleared its
pointer, because it toggles only while inactive and clears its pointer in
every such cycle. A word of an ended session is therefore never read in a new one,
and a reset of any length on either side is always seen. When the ref side is reset while the
rx clock is stopped, the rx side can still accept up to two words in the
first cycles after its clock resumes. Those words belong to the ended session
and are flushed with it, and the frame they belong to is dropped.

==========================  ==================================================================
Event                       Outcome
==========================  ==================================================================
rx reset alone, mid-frame   Within three ref cycles the FIFO goes inactive on the ref side:
                            its contents and any timestamp not yet presented are discarded,
                            ``link_up_o`` falls, and a frame already started on ``rx_*``
                            is closed by an end word with data 0x0000, ``rx_last_one_o`` low
                            and status PHY error. No partial frame ends with status good.
frame right after rx reset  The write side becomes active once the handshake is done. With
                            ``rst_rx_n_i`` low for five ref cycles or more and the ref side
                            out of reset, the first SFD accepted is one whose word is
                            launched at the sixth rx edge after the edge at which
                            ``rst_rx_n_i`` rises, or later. A frame whose SFD word is
                            launched before then is dropped whole, with no word and no
                            timestamp. A shorter reset can delay the first accepted SFD
                            further. Later frames are delivered, numbered from 0. A frame is
                            never delivered in part.
ref reset alone             Every ref output returns to its reset value (link down, epoch
                            0). The rx side drops the frame in progress and every frame
                            until the handshake is done. The link then rises with epoch 1
                            and the bit slide latched at the last rise of sync, which the
                            rx side keeps. A transmit frame offered in the first cycle after
                            the reset starts at once.
==========================  ==================================================================

Transmit is entirely in the ref domain, so an rx reset does not affect it.
