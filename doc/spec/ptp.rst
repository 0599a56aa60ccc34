Protocol engine
---------------

vp_ptp runs the message side of the core in the ref domain. A parser reads
the receive stream at two octets per cycle and never stalls it. A builder
sends one message at a time, field by field from registers, with no frame
buffer. A master answers Delay_Req and sends Sync, Follow_Up, Announce and the
calibration Signaling message. A slave follows one master, sends one Delay_Req
after each Sync and collects the four stamps of an exchange in an assembler
that hands a complete record to vp_cal or nothing.

The role is ``cfg_role_master_i``. With ``VP_MASTER_EN`` = 0 the engine is
always a slave, it never sends a master message, and a Delay_Req is dropped as
an unexpected type.

Frames sent
~~~~~~~~~~~

Every frame goes to the PTP primary multicast address 01-1B-19-00-00-00 from
the station address ``cfg_mac_addr_i``, with Ethertype 0x88F7 and no VLAN tag.
The frame on ``tx_data_o`` runs from the destination address to the last
octet of the message. Every message has an even length, so ``tx_last_one_o``
is always low. ``tx_tag_o`` carries the transmit tag of the message (Sync 0,
Delay_Req 1, Follow_Up 2, Delay_Resp 3, Announce 4, Signaling 5).
Multi-octet fields are sent most significant octet first.

The header is common to all messages.

===========  ======  ==================================================================
PTP offset   Octets  Value
===========  ======  ==================================================================
0            1       messageType in bits 3:0, majorSdoId 0 in bits 7:4
1            1       0x12 (minorVersionPTP 1, versionPTP 2)
2            2       messageLength: Sync, Delay_Req and Follow_Up 44, Delay_Resp 54,
                     Announce 64, Signaling 70
4            1       ``cfg_domain_i``
5            1       0 (minorSdoId)
6            2       flagField: 0x0200 (twoStepFlag) in Sync, 0 otherwise
8            8       correctionField: the fraction of t1 in Follow_Up, minus the
                     fraction of t4 plus the Delay_Req's own correctionField in
                     Delay_Resp, 0 otherwise
16           4       messageTypeSpecific: see below, 0 except in Follow_Up and
                     Delay_Resp
20           10      sourcePortIdentity: ``cfg_clock_id_i`` then ``cfg_port_num_i``
30           2       sequenceId
32           1       controlField: Sync 0, Delay_Req 1, Follow_Up 2, Delay_Resp 3,
                     Announce and Signaling 5
33           1       logMessageInterval: ``cfg_log_sync_i`` in Sync and Follow_Up,
                     ``cfg_log_delay_i`` in Delay_Resp, ``cfg_log_announce_i`` in
                     Announce, ``cfg_log_signal_i`` in Signaling, 0x7F in Delay_Req
===========  ======  ==================================================================

The correctionField is a signed count of 2^-16 ns. Timestamps in a message
hold only whole nanoseconds, so the sub-nanosecond part of t1 and t4 travels
in the correctionField as IEEE 1588-2019 provides for two-step clocks and for
Delay_Resp. A slave that adds the Sync and Follow_Up corrections to t1 and
subtracts the Delay_Resp correction from t4 gets both stamps whole.

In Follow_Up and Delay_Resp, messageTypeSpecific octet 16 is the master epoch
of the message's own t1 or t4. In Delay_Resp, bit 0 of octet 17 is set when
t4 was a coarse stamp. The other bits of the field are zero.

Each message type keeps its own sequenceId counter, which starts at zero after
a ref reset and advances by one for every message of that type sent.
Follow_Up takes the sequenceId of its Sync and Delay_Resp that of the
Delay_Req it answers.

================  ==========  ===============================================================
Message           PTP offset  Body
================  ==========  ===============================================================
Sync, Delay_Req   34          originTimestamp: seconds (6 octets) and nanoseconds (4 octets)
                              of the time of day in the cycle the message was chosen
Follow_Up         34          preciseOriginTimestamp: whole seconds and nanoseconds of t1
Delay_Resp        34          receiveTimestamp: whole seconds and nanoseconds of t4
                  44          requestingPortIdentity: sourcePortIdentity of the Delay_Req
Announce          34          originTimestamp, as for Sync
                  44          currentUtcOffset: ``cfg_quality2_i[31:24]``, zero-extended
                  46          reserved, 0
                  47          grandmasterPriority1: ``cfg_quality_i[23:16]``
                  48          clockClass: ``cfg_quality_i[7:0]``
                  49          clockAccuracy: ``cfg_quality_i[15:8]``
                  50          offsetScaledLogVariance: ``cfg_quality2_i[15:0]``
                  52          grandmasterPriority2: ``cfg_quality_i[31:24]``
                  53          grandmasterIdentity: ``cfg_clock_id_i``
                  61          stepsRemoved: 0
                  63          timeSource: ``cfg_quality2_i[23:16]``
Signaling         34          targetPortIdentity: all ones
                  44          calibration TLV
================  ==========  ===============================================================

The calibration TLV is an ORGANIZATION_EXTENSION TLV of 26 octets.

==========  ======  ============================================================
TLV offset  Octets  Value
==========  ======  ============================================================
0           2       tlvType 0x0003
2           2       lengthField 22
4           3       organizationId: ``cfg_tlv_org_i``
7           3       organizationSubType: ``cfg_tlv_subtype_i``
10          1       master epoch when the message was chosen
11          1       flags, 0
12          1       bit slide: ``link_bitslide_i`` in bits 4:0 when the message was
                    chosen
13          1       reserved, 0
14          4       transmit delay: ``cfg_dtx_i`` (2^-16 ns)
18          4       receive delay: ``cfg_drx_i`` (2^-16 ns)
22          4       frequency trim: ``cfg_trim_i`` (signed 2^-16 ns per cycle)
==========  ======  ============================================================

Every field of a message is taken in the cycle in which the message is
chosen. A configuration write therefore shows whole in the next message
chosen after it, and a message chosen before a disable carries the identity
in force at its choice. Role and identity change only while the engine is
disabled.

Scheduler
~~~~~~~~~

When no frame is open, the scheduler chooses the first eligible message in
this order, and the others wait.

==========  =================================================================
Message     Eligible when
==========  =================================================================
Follow_Up   the transmit stamp of a Sync has arrived and its Follow_Up has
            not been chosen
Delay_Resp  the queue holds an entry, the link is up and the calibration TLV
            of the current master epoch has been chosen
Delay_Req   the assembler holds a slot waiting for its Delay_Req whose age is
            below the Delay_Req wait limit, no receive commit is made in this
            cycle, and no Delay_Req transmit stamp arrives in this cycle or is
            held
Sync        the Sync interval has elapsed
Signaling   the link is up and either the Signaling interval has elapsed or
            no TLV has been chosen with the current master epoch
Announce    the Announce interval has elapsed
==========  =================================================================

The first word (``tx_sof_o``) is offered in the cycle after the choice. Once
the MAC accepts it, one word is offered in every cycle until the
``tx_eof_o`` word is accepted. The next choice is made in the cycle after.
Being chosen is what the rules below call sending, and the message takes its
sequenceId, time of day and epoch in that cycle.

Each interval (``cfg_sync_interval_i``, ``cfg_announce_interval_i``,
``cfg_signal_interval_i``, in ref cycles) is counted by its own timer while the
engine is enabled as a master. The timer makes its message due every interval
cycles, the first time one interval after enable, and the Signaling timer
restarts whenever a Signaling message is chosen. A message that is still due
when its timer fires again is sent once. An interval of zero sends no such
message (the TLV after an epoch change is still sent).

Receive checks
~~~~~~~~~~~~~~

A frame runs from its ``rx_sof_i`` word to its ``rx_eof_i`` word. Words
outside a frame are ignored, and a frame cut off by a new ``rx_sof_i`` is not
reported. The rx timestamp of the frame is the last ``rx_ts_valid_i`` pulse
seen up to and including the cycle of the sof word, provided its
``rx_ts_fnum_i`` equals the frame's ``rx_fnum_i``. Each stamp is used by at
most one frame.

The checks below run in this order, and the first that fails drops the frame
with that reason. A frame that passes them all is accepted. Lengths are
counted in octets of the frame without FCS.

==  =============  ==================================================================
#   Reason         The frame is dropped when
==  =============  ==================================================================
1   FCS, PHY,      ``rx_status_i`` of the eof word is not good (the reason follows
    RUNT, GIANT,   the status)
    OVERFLOW
2   NOT_PTP        the frame is shorter than 14 octets, the destination is neither
                   the PTP primary multicast address nor ``cfg_mac_addr_i``, or the
                   Ethertype is not 0x88F7
3   MALFORMED      the frame is shorter than 48 octets (no whole PTP header)
4   VERSION        versionPTP (octet 1, bits 3:0) is not 2, or domainNumber is not
                   ``cfg_domain_i``
5   TYPE           the engine is disabled, or messageType (bits 3:0) is not one that
                   the role receives: Sync, Follow_Up, Delay_Resp, Announce and
                   Signaling in a slave, Delay_Req in a master
6   MALFORMED      messageLength is below the type's length (44, Delay_Resp 54,
                   Announce 64, Signaling 44), or above the frame length minus 14,
                   or the nanoseconds of the timestamp at offset 34 of a message
                   other than Signaling are 10^9 or more, or the TLV chain of a
                   Signaling message is broken (below)
7   TS_MISMATCH    the frame has no rx timestamp
8   SOURCE         the source port identity is not the one the role expects
                   (Master and Slave), or a Delay_Resp's requestingPortIdentity is
                   not ``cfg_clock_id_i`` and ``cfg_port_num_i``
9   EPOCH          a Sync (slave) or Delay_Req (master) has a timestamp whose step
                   epoch is not ``tod_step_epoch_i`` or whose link epoch is not
                   ``link_epoch_i`` when the frame is committed
10  DUPLICATE      a Sync repeats the sequenceId of the last accepted Sync, a
                   Follow_Up is for a slot that has its Follow_Up, or a Delay_Resp
                   is for a slot that has its t4
11  SEQUENCE       a Sync is not newer than the last accepted Sync, a Follow_Up
                   matches no slot, or a Delay_Resp matches no slot
12  QUEUE_FULL     a Delay_Req finds two Delay_Resp held in the master
==  =============  ==================================================================

The TLV chain of a Signaling message starts at PTP offset 44 and is walked to
messageLength. It is broken when a TLV header (4 octets) or a TLV value ends
past messageLength, when a lengthField is odd, or when a TLV with tlvType
0x0003, organizationId ``cfg_tlv_org_i`` and organizationSubType
``cfg_tlv_subtype_i`` has a lengthField other than 22. Such a TLV with length
22 is the calibration TLV. When a message carries more than one, the last one
counts. Other TLVs are skipped.

Octets after messageLength (padding) are ignored. Sequence order uses 16-bit
serial arithmetic: ``a`` is newer than ``b`` when ``(a - b) mod 2^16`` is 1 to
0x7FFF.

Each frame gives exactly one result, two cycles after its eof word: one bit of
``ptp_drop_o`` or ``ptp_evt_o[0]``, together with ``ptp_evt_o[9]``. The
counters therefore satisfy RX_FRAME = RX_PTP + the sum of the drop counters.
The receive commit of checks 8 to 12 and of the accepted message's effect is
made in the cycle after the eof word.

Master
~~~~~~

The master epoch is ``(tod_step_epoch_i + link_epoch_i + offset) mod 256``. The
epoch of a stamp is its own step epoch plus the link epoch at its capture plus
the offset: for t1 the link epoch when its transmit stamp arrives, for t4 the
stamp's ``rx_ts_link_epoch_i``.

The offset is zero after a power-on reset (``rst_por_n_i``, the power-on reset
released in step with the ref clock), and only that reset clears it. A ref
reset restarts the step and link epochs, so without the offset the first
master epoch after it would usually repeat the last one before it, and a slave
could pair a t1 from before the reset with a t4 from after it. The engine
keeps the master epoch that was in force two cycles before the cycle in which
the ref reset is asserted (one cycle before it when the assertion falls within
the setup time of the next edge). When the reset is released, the offset is
set so that the master epoch is the kept one plus one, and every later step or
link-up advances it as usual. The kept copy is written until the reset has
passed a two-stage synchronizer and is taken from a delay line one stage
longer, so it is never written from values sampled while the reset arrives.
A frame chosen between that cycle and the reset is cut by the reset, because
the transmit MAC is reset with the engine. A ref reset that begins within
three cycles of the end of a power-on reset leaves the offset at zero.

Sync is sent at its interval with the twoStepFlag. When its transmit stamp
arrives (tag Sync), the Follow_Up becomes eligible with t1 and t1's epoch.
Announce is sent at its interval.

A Delay_Req is accepted from the first port identity that sends one and then
only from that port while the link stays up. The known slave is forgotten
while ``link_up_i`` is low and while the engine is disabled. An accepted
Delay_Req enters the Delay_Resp queue with its rx timestamp as t4, the epoch
and coarse flag of t4, its sequenceId, correctionField and sourcePortIdentity.
The queue holds two entries. An entry leaves it when its Delay_Resp's last
word is accepted by the MAC, so an entry being sent still counts, and a third
Delay_Req is dropped as QUEUE_FULL. Queued entries stay across a link loss and
keep the epoch of their own t4.

The calibration TLV carries the master epoch current when it is chosen. After
every change of the master epoch, and after enable, a TLV is sent before any
further Delay_Resp, because a Delay_Resp is eligible only when the last TLV
chosen carried the current epoch. Neither Delay_Resp nor Signaling is sent
while ``link_up_i`` is low.

Slave
~~~~~

The slave follows the first master whose Announce it accepts. That Announce
sets ``master_valid_o`` and ``master_port_id_o`` (clockIdentity in bits 79:16,
portNumber in bits 15:0) and pulses ``ptp_evt_o[8]``. From then on every
message must come from that port identity, and an Announce from it restarts
the Announce timer. When no Announce has been accepted for
``cfg_announce_timeout_i`` cycles the master is lost: ``master_valid_o`` falls,
``ptp_evt_o[5]`` pulses, and the slots, the stored TLV, the last accepted and
last released sequenceIds and the restart count are cleared. The next accepted
Announce, from any port, sets ``master_valid_o`` again. Before a master is
found every message other than Announce is dropped as SOURCE.

An accepted Signaling message with a calibration TLV replaces the stored TLV
(master epoch, bit slide, transmit and receive delay, trim), which drives
``tlv_valid_o``, ``peer_epoch_o``, ``peer_slide_o`` and ``peer_trim_o``. The
flags and reserved octets are ignored.

Exchange assembler
~~~~~~~~~~~~~~~~~~

The assembler has two slots. Each slot holds one exchange.

===========  ====================================================================
Field        Content
===========  ====================================================================
busy         the slot holds an exchange
seq          sequenceId of its Sync
t2           rx timestamp of the Sync with its coarse flag, step and link epochs
cf_ms        Sync correctionField, plus the Follow_Up correctionField once present
t1           preciseOriginTimestamp and master epoch of the Follow_Up, with a
             present flag
dreq         Delay_Req state: none, wanted, sent
t3           transmit stamp of its Delay_Req with step epoch and the link epoch
             at its arrival, with a present flag
t4           receiveTimestamp, correctionField, master epoch and coarse flag of the
             Delay_Resp, with a present flag
fup age      ref cycles since the slot was filled
===========  ====================================================================

A slot is outstanding when its Delay_Req is wanted, or sent and its t4 is not
present. At most one slot is outstanding. A Sync that arrives while the other
slot is outstanding gets no Delay_Req (dreq none), so its exchange can never
complete. A single Delay_Req age counter counts ref cycles since the last
Delay_Req was sent.

Writers
^^^^^^^

The assembler applies at most one event per cycle, chosen in this order. An
event that loses waits: a receive commit never loses, the scheduler simply
does not choose a Delay_Req in that cycle, a transmit stamp waits in its own
holding register, and timeouts and releases are conditions on the stored
state, evaluated again in every cycle.

#. Receive commit: the result of a received frame, in the cycle after its eof
   word, whether the frame is accepted or dropped.
#. Transmit stamp: a stamp with tag Delay_Req is held from the cycle after it
   arrives until it is applied. It becomes t3 of the outstanding slot when
   that slot's Delay_Req is sent and has neither t3 nor t4. Otherwise it is
   dropped.
#. Delay_Req sent: the scheduler chooses the Delay_Req of the wanted slot,
   but only while ``dmtd_calm_i`` is high and the slot's age is below the
   Delay_Req wait limit. The slot's dreq becomes sent with the next Delay_Req
   sequenceId, and the Delay_Req age counter restarts.
#. Timeout, the first of: Announce timeout, Delay_Resp timeout (the
   outstanding slot has been sent and the Delay_Req age reaches
   ``cfg_dresp_timeout_i``), age timeout of slot 0, of slot 1 (a busy slot
   without t1 or with dreq none whose age reaches ``cfg_fup_timeout_i``, or
   with dreq wanted whose age reaches the Delay_Req wait limit).
#. Release evaluation of one complete slot (t1, t3 and t4 present), the
   older one when both are complete.

Every event sees the state left by the events of earlier cycles. A timer
counts the cycles after its start event, so a timeout of T first holds T
cycles after the start, and a timeout of zero never holds. A holding register
that is full when a new transmit stamp arrives takes the new stamp.

``dmtd_calm_i`` comes from vp_dmtd (``rx_stamp_calm_o``) and is high once
no load of the local DAC has moved the code by more than ``VP_STAMP_STEP``
for six beats. The master stamps a Delay_Req with its
own DDMTD phase, which cannot see a change of the slave's frequency until
its next samples, so the slave holds a wanted Delay_Req back until its own
frequency has been steady that long (DDMTD phase detector, Stamp phase). The
slot stays wanted meanwhile and keeps later Syncs from getting a Delay_Req,
until the Delay_Req wait limit discards it (Delay_Req wait below).

The stamp goes before the Delay_Req choice, and the choice also waits while a
stamp arrives, so a stamp is always applied or dropped before the next
Delay_Req is sent. With the opposite order, a stamp held across an Announce
timeout could become t3 of a Delay_Req sent for a new Sync in the same slot.
A stamp normally arrives within eight cycles of its SFD, while the Delay_Req
frame keeps the builder busy for about 29 cycles, so the wait costs nothing.

Receive commit
^^^^^^^^^^^^^^

================  =========================================================================
Message           Effect when accepted
================  =========================================================================
Sync              fills a free slot (slot 0 first), or when both are busy, discards the
                  older one (``ptp_evt_o[2]``) and fills it. The other slot is discarded
                  too (``ptp_evt_o[2]``) when it is busy and the new seq is not newer
                  than its seq. The fup age starts. When no slot is outstanding after
                  that, the new slot's Delay_Req is wanted.
Follow_Up         the slot whose seq matches takes t1 and adds the correctionField
Delay_Resp        the slot whose Delay_Req was sent with the same sequenceId takes t4
Announce          restarts the Announce timer, or finds the master
Signaling         replaces the stored TLV when it carries a calibration TLV
================  =========================================================================

A Sync that fails the order check (SEQUENCE) is counted toward a master
restart when it is newer than the previous such Sync, and otherwise starts
the count again at one. An accepted Sync clears the count. The third counted
Sync is accepted as a restart instead of being dropped: ``ptp_evt_o[6]``
pulses, the slots, the stored TLV and the last released sequenceId are
cleared, and the Sync is then accepted as above into slot 0.

An accepted Sync that is not newer than the last released sequenceId clears
the last released sequenceId.

Sync order
^^^^^^^^^^

Two sequenceIds are kept for Syncs, with separate jobs. The last accepted
Sync decides every receive check on a Sync: DUPLICATE, SEQUENCE and the
restart count. The last released sequenceId only guards a release. Because an
accepted Sync is always newer than the last accepted one, a stale or repeated
Sync never reaches a slot, whatever the last release is.

The release check alone would fail after a long run of exchanges that are not
released. Once the accepted ids have moved half the id space past the last
release (for example a release at 0x0064, an exchange lost at 0x4064, then
Sync 0x8064), every complete exchange would be discarded as older until the
ids came round again. The last released sequenceId is therefore cleared when
an accepted Sync is not newer than it, and the exchange of that Sync can be
released. This cannot release out of order. A slot that was busy when the
last release was made and is not newer than it is discarded with that
release, so every slot held afterwards belongs to a Sync accepted later.

A slot can outlive half the id space when the Follow_Up timeout is off. A
slot with t4 but no t1 is never complete, and a Sync whose exchange is
discarded without a release (a coarse stamp, for example) frees its own slot
and leaves the other one alone. Had it stayed until its id came round, a
Follow_Up of the new Sync with that id would have matched both slots and
could have completed the old one with a t1 of the new exchange. A Sync that is
not newer than a slot's seq therefore discards that slot. Because every
accepted Sync is newer than the last accepted one by at most 0x7FFF, a slot is
discarded this way at the latest when the ids have moved half the id space
past it, before they can come round, so at most one slot matches a Follow_Up,
and the two slots never hold the same seq. A slot can then see at most 0x8000
Delay_Req ids, so no Delay_Resp can match it by a wrap of those ids either.

The rule leaves restart detection alone. The restart count grows only on
Syncs that fail the order check against the last accepted Sync, and the last
release takes no part in that check.

Release
^^^^^^^

A complete slot is released when all of these hold, and discarded
(``ptp_evt_o[2]``) otherwise.

* The step and link epochs of t2 and of t3 equal ``tod_step_epoch_i`` and
  ``link_epoch_i``.
* A TLV is stored, and the master epochs of t1, of t4 and of the stored TLV
  are equal.
* Neither t2 nor t4 is coarse. When the two epoch checks above hold and a
  stamp is coarse, the discard also pulses ``ptp_evt_o[7]``.
* No last released sequenceId is held (none since the master was found or
  restarted, or it was cleared by a Sync as described above), or seq is newer
  than it.

The sequenceIds and port identities of the four parts agree by construction,
because the receive checks match Follow_Up by seq and Delay_Resp by the
Delay_Req sequenceId and take both only from the followed master, and the
slots are cleared when that master changes.

A release waits while ``rec_valid_o`` is high and ``rec_ready_i`` is low. It
copies t1 to t4, ``cf_ms``, the Delay_Resp correctionField (``cf_sm``), the
stored TLV's delays and bit slide and seq into the record, raises
``rec_valid_o`` in the next cycle, pulses ``ptp_evt_o[1]``, frees the slot and
records seq as the last released. In the same event the other slot is
discarded (``ptp_evt_o[2]``) when it is busy with an older seq. The record
holds until ``rec_valid_o`` and ``rec_ready_i`` are both high. In the record,
t1 and t4 have a zero fraction, so the corrections carry their
sub-nanosecond parts.

Delay_Req wait
^^^^^^^^^^^^^^

The offset of a record is the mean of the offsets at t2 and at t3, so a record
is only as good as the local frequency was steady between them. The interval
from t2 to t3 of a released record is therefore bounded by four beats,
4(N+1) ref cycles (65.6 us at N = 2^10, 1.05 ms at N = 2^14), with N =
2^``VP_DMTD_LOG2``.

A Delay_Req leaves only while ``dmtd_calm_i`` is high, that is six beats
after the last load of the local DAC beyond ``VP_STAMP_STEP``, and t2 of a
released record is a fine stamp. The window from t2 to the Delay_Req, shorter
than six beats, then holds no such load, and the slope between the local and
the master clock is at most 2 x N/256 + 2 phase steps per beat (DDMTD phase
detector, Stamp phase). Over four beats the offset moves by at most
4 x (2 x N/256 + 2) phase steps, 0.625 ns at N = 2^10 and 0.51 ns at 2^14,
and the record's offset, taken against the offset at t3, is off by half of
that. This stays within the 1 ns of a fine stamp. Without the bound, a slot
could keep t1 and t2 of one Sync while ``dmtd_calm_i`` is low for any time and
pair them with a t3 and t4 taken after loads of any size.

The bound is enforced through the slot's age. A slot whose dreq is wanted
when its age reaches the Delay_Req wait limit of 3N ref cycles
(``VP_DREQ_WAIT_BEATS`` beats of N cycles) is discarded as an age timeout, and
its Delay_Req is not chosen from that age on. The age starts at the Sync's
receive commit, which follows t2 by the Sync frame and the receive path
(under 64 cycles), and t3 follows the Delay_Req choice by under 16 cycles, so
t3 - t2 of a released record is below 3N + 80 cycles, inside the bound at
every N from 2^7. The next Sync after the discard finds no slot outstanding
and wants its own Delay_Req.

Timeouts
^^^^^^^^

===================  ===========================================================
Timeout              Effect
===================  ===========================================================
Follow_Up            discards a busy slot without t1 whose age reaches
                     ``cfg_fup_timeout_i``, pulses ``ptp_evt_o[3]`` and ``[2]``
No Delay_Req         discards a busy slot with t1 and dreq none whose age
                     reaches ``cfg_fup_timeout_i``, pulses ``ptp_evt_o[2]``
Delay_Req wait       discards a busy slot with dreq wanted whose age reaches
                     3N, pulses ``ptp_evt_o[10]`` and ``[2]``
Delay_Resp           discards the outstanding slot, pulses ``ptp_evt_o[4]`` and
                     ``[2]``
Announce             loses the master as above, pulses ``ptp_evt_o[5]``
===================  ===========================================================

A slot discarded by its age pulses ``ptp_evt_o[3]`` when it has no t1 and
its age has reached ``cfg_fup_timeout_i``, and ``ptp_evt_o[10]`` when its
Delay_Req is wanted and its age has reached 3N, both when both hold.

With ``cfg_fup_timeout_i`` at zero no slot ages out by the Follow_Up or No
Delay_Req timeout, while the Delay_Req wait still applies. A slot with dreq
none is then freed when a second newer Sync takes its place, and a slot without t1
also when a newer slot is released. The Sync order rule above frees either
kind before its id can come round. Slots cleared by a master loss, a restart
or a disable do not pulse ``ptp_evt_o[2]``.

Events
~~~~~~

Every bit of ``ptp_drop_o`` and ``ptp_evt_o`` is a one-cycle pulse in the
cycle after the event that causes it. Bit i of ``ptp_drop_o`` is the drop
reason of event counter i (Registers, Counters), from FCS in bit 0 to
QUEUE_FULL in bit 14.

===  ====================================================================
Bit  ``ptp_evt_o``
===  ====================================================================
0    PTP frame accepted
1    exchange released
2    exchange discarded
3    Follow_Up timeout
4    Delay_Resp timeout
5    Announce timeout (master lost)
6    master restart
7    exchange discarded for a coarse stamp
8    master found
9    frame received
10   Delay_Req wait limit reached
===  ====================================================================

Enable, link and reset
~~~~~~~~~~~~~~~~~~~~~~

While ``cfg_enable_i`` is low the scheduler chooses nothing (a frame already
offered is finished), every PTP frame is dropped as TYPE, and the protocol
state is held clear: slots, outstanding Delay_Req, stored TLV, tracked master,
known slave, Delay_Resp queue, pending Follow_Up, due messages and timers.
The sequenceId counters keep their values. A record already offered on
``rec_valid_o`` stays offered until it is taken.

A slave takes no action when the link goes down. Slots whose t2 or t3 was
taken before a link-up then fail the epoch check, and the Announce timeout
reports the master lost if the link stays down. A master forgets its slave
and stops Delay_Resp and Signaling while the link is down, and the TLV of the
new epoch is sent first when it comes back.

A ref reset clears all state and every output at once, including
``rec_valid_o`` and a frame being offered (the MAC is reset with it). The
parser waits for the next sof word, and the sequenceId counters restart at
zero. Only the master epoch survives it, advanced by one as described under
Master.

Where requests meet
~~~~~~~~~~~~~~~~~~~

=========================================  =========================================
Requests                                   Outcome
=========================================  =========================================
several messages due in one cycle          the scheduler order decides, the rest wait
receive commit and Delay_Req choice        the commit is applied, the Delay_Req is
                                           chosen in a later cycle
Delay_Req stamp arriving or held and a     the stamp is applied or dropped, the
wanted Delay_Req                           Delay_Req is chosen in a later cycle
receive commit, transmit stamp and         the commit is applied, the stamp waits in
timeout in one cycle                       its holding register and the timeout is
                                           evaluated again in the next cycle
Follow_Up or Delay_Resp and its own        the message is applied, and the timeout no
timeout in one cycle                       longer holds in the next cycle
Sync into a full table and a release       the Sync discards the older slot, and
                                           release is evaluated afterwards
Announce timeout and a complete slot       the master is lost and the slot cleared
release and ``rec_valid_o`` still held     the release waits
=========================================  =========================================
