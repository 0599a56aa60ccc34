Exchange protocol models
------------------------

The exchange rules of the protocol engine are checked with two Murphi models
in ``dv/model/murphi``. ``vp_exchange.m`` follows the messages between one
master and one slave over a link that can lose, duplicate, delay and reorder
them. ``vp_assembler.m`` follows the slave's exchange assembler cycle by
cycle, with its writers and tables. ``run.sh`` builds and runs both with rumur
(``make model``) and fails when a model finds an error or does not finish
within five minutes. With the argument ``probes`` it runs the rule probes
(Results).

Message model
~~~~~~~~~~~~~

The master sends Sync, Follow_Up with the master epoch of t1, Delay_Resp with
the master epoch of t4 and the calibration TLV with the current epoch. It holds
up to two Follow_Ups, so a Follow_Up can leave after the next Sync, and keeps
a queued Delay_Resp's own epoch across an epoch change. After every epoch
change it sends the TLV before any further Delay_Resp, and it sends neither
while its receive link is down. The slave implements the assembler rules of
the protocol engine section: two slots, one outstanding Delay_Req with its own
sequenceId, Sync order against the last accepted Sync, the restart count, the
release conditions, the discard of an overtaken slot and of a slot whose id a
new Sync has come round to, the age timeout of a slot without a Delay_Req
and the Delay_Req wait limit. The age timeout can fire at any time, because
such a slot is never owed a release. The wait limit discards a slot whose
Delay_Req is still wanted, and it ends a good run like a timeout, because it
is reached only while the stamp block has stayed not calm for three beats.
The Delay_Req hold while the stamp block is not calm needs no rule of its own
here, because the slave may leave a wanted Delay_Req unsent for any number of
steps.

Each direction holds two messages in flight. The link can drop, duplicate or
deliver out of order any message, and the master can step its time, lose and
regain its receive link or restart. The slave can step its own time, see its
own link flap and lose the master by Announce timeout. Every message kind is
handled in every slave state, and a kind without a rule is an error.

Ghost fields give the truth that the checks compare with. Each message
carries the master incarnation that sent it, and the model tracks how many
Syncs ago the last release was made. The chosen faults per run are limited
(see Results), and each of them, like a timeout, ends a good run. A good run
starts at a Sync sent over an empty link while the slave holds the TLV of the
current master epoch. Every slot filled during it is owed a release until a
second newer Sync is accepted, after which its exchange is no longer in time.

=======================================  ===================================================
Check                                    Fails when
=======================================  ===================================================
one exchange per record                  t1, t2, t4 or the stored TLV of a released record
                                         come from different master incarnations
release order                            a record is released that is not newer in real
                                         time than the previous release
nothing lost on a good link              a slot owed a release is discarded
one slot per id                          both slots hold the same sequenceId
=======================================  ===================================================

Assembler model
~~~~~~~~~~~~~~~

One rule firing is one ref cycle. The environment chooses in each cycle a
receive commit (Sync, Follow_Up or Delay_Resp by id, or Signaling), whether
the transmit stamp of the Delay_Req in flight arrives, whether the
transmitter is free for a Delay_Req and ``dmtd_calm_i`` is high, which timer
reaches its timeout and whether ``rec_ready_i`` is high. The assembler then
applies at most one event in the order of the protocol engine section, with
the stamp holding register, the Delay_Req hold while ``dmtd_calm_i`` is low,
the age timeout of a slot without t1 or with dreq none, the Delay_Req wait
limit of a slot whose Delay_Req is wanted, the Delay_Resp and
Announce timeouts, the record handshake, the discard of a slot whose id a new
Sync has come round to, and the clearing of the last released sequenceId.
The age of a slot reaches its timeout, and its Delay_Req wait limit, at
cycles of the environment's choosing and stays reached, so every timeout
value and either order of the two limits are covered, including the Follow_Up
timeout being off.

The environment keeps to the timing of the real link: no receive commits in
back-to-back cycles, a transmit stamp arrives after its own Delay_Req and
before the next one is chosen, and a Delay_Resp commit comes at least two
cycles after the stamp of its Delay_Req. A ghost owner on each stamp tells
whether its slot has been freed or filled again since the Delay_Req was sent.

=======================================  ===================================================
Check                                    Fails when
=======================================  ===================================================
t3 ownership                             a held stamp becomes t3 of a slot other than the
                                         one that sent its Delay_Req
no lost stamp                            a stamp is dropped while its own slot waits for it,
                                         or a new stamp overwrites a held one
whole record                             a release is made without t1, t3 and t4
record handshake                         a release overwrites a record not yet taken
release order                            a released seq is not newer than the last, or
                                         its Sync was accepted before the last release
at most one outstanding slot             two slots want or wait for a Delay_Resp
calm hold                                a Delay_Req is chosen while ``dmtd_calm_i`` is low
Delay_Req wait                           a Delay_Req is chosen from a slot past its wait
                                         limit, or a cycle whose event is a release, or that
                                         has no event, ends with a wanted slot past it
age timeout                              a cycle whose event is a release, or that has no
                                         event, ends with a slot past its age timeout that
                                         lacks t1 or has dreq none
one slot per id                          both slots hold the same seq, or a Follow_Up
                                         matches both
id distance                              a busy slot's seq is neither the last accepted
                                         Sync's nor older than it
=======================================  ===================================================

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

Both models leave out the parser checks before the commit, the port
identities (one master, one slave), coarse stamps (a discard like an epoch
mismatch) and the correction fields. The message model has one Delay_Resp
queue entry instead of two, because one slave never has two Delay_Reqs at the
master except through a duplicate, and a full queue is then one more loss. It
takes the periodic TLV only on an empty link. The assembler model leaves out
the master restart count and epochs, which the message model covers.

Both models assume that the link delay is far below the Sync interval and that
the Follow_Up and Delay_Resp timeouts are at most one Sync interval. The master
therefore never sends a Sync id while the slave still holds a slot for the
same id, and a message still in flight when its id is reused is lost.

Rules the models decided
~~~~~~~~~~~~~~~~~~~~~~~~

#. The master epoch must change across a ref reset of the master. As
   specified, it is the sum of the step and link epochs, both of which restart
   after the reset, so the first epoch after the reset usually repeats the
   last one before it. The model then releases a record whose t1 precedes the
   restart and whose t4 follows it (counterexample 1). The models run with the
   epoch kept over a ref reset and advanced at its release, which needs state
   on the power-on reset in vp_ptp.
#. Sync order is checked against the last accepted Sync, as specified, and
   not against the last release, which would let the restart count fire and
   clear a good slot after a run of failed exchanges. The last released id
   must also be forgotten when a Sync is accepted that is not newer than it.
   Otherwise, once the accepted ids have moved half the id space past the last
   release, every complete exchange fails the order check until the ids come
   round again (counterexample 2). The models run with this rule.
#. An exchange is owed a release only when its Sync arrives after the
   Delay_Resp of the previous one and it completes before a second newer Sync
   arrives. A Sync that finds another slot outstanding gets no Delay_Req, so
   its exchange is lost. Such a slot is freed by its age timeout or by the
   second newer Sync. Because the age timeout can free it first, the second
   newer Sync may find a free slot and leave an older slot in place, so the
   message model ends the debt of a slot when the second newer Sync is
   accepted and not when that Sync discards it.
#. A held transmit stamp must be applied before the next Delay_Req is chosen.
   With the Delay_Req choice ahead of the stamp, a stale stamp becomes t3 of
   the next Delay_Req (counterexample 3). The order is safe only because a
   stamp arrives within eight cycles of its SFD while the frame keeps the
   transmitter busy for about 29 cycles. The assembler model runs with the
   stamp ahead of the Delay_Req choice.
#. A slot can outlive half the id space. With the Follow_Up timeout off, a
   slot with t4 and no t1 never completes and never ages out, and a later
   exchange that is discarded without a release frees only its own slot.
   Without the discard of a slot whose id a new Sync has come round to, such
   a slot stays until the ids come round to it, and the Follow_Up of the new
   Sync with that id matches both slots (counterexample 4). The models run
   with the discard. The probe without it stops at a slot whose Delay_Req is
   still wanted, because the models reach the Delay_Req wait limit at a cycle
   of their choosing. The design discards such a slot at the wait limit of
   3N ref cycles, at most 49,152, while 0x8000 Sync frames of at least 29
   words take over 950,000 cycles, so counterexample 4 holds a slot with t4
   and no t1 instead.
#. A slot that has t1 and whose Delay_Req is held while ``dmtd_calm_i`` is
   low needs an age limit of its own. Without one, its record pairs t2 with a
   t3 taken any time later, after loads of the local DAC (design review W1).
   The models run with the Delay_Req wait limit, which discards such a slot
   and keeps its Delay_Req from being chosen, and each half of the rule has
   its probe.

Results
~~~~~~~

The runs use rumur 2025.02.02 with two threads (``MODEL_THREADS``), with
``dv/model/murphi/run.sh``, which gives each run five minutes. The machine was
shared with seven other jobs of the same size, at a load of 12 to 15 on eight
cores, so the times below, as ``make model`` prints them, are wall times of a
loaded machine.

==============  ==================================================  ===========  =========  ========
Run             Size                                                States       Wall time  Result
==============  ==================================================  ===========  =========  ========
exchange        ids 0 to 7, Delay_Req ids 0 to 3, two chosen        5,427,637    38 s       no error
                faults, two master epoch changes, one restart,
                one slave epoch change, depth 26
exchange_small  ids 0 to 5, Delay_Req ids 0 to 2, one chosen        16,979,809   144 s      no error
                fault, one master epoch change, no restart, no
                slave epoch change, full state space
assembler       ids 0 to 3, Delay_Req ids 0 to 2, depth 26 cycles   292,030      95 s       no error
==============  ==================================================  ===========  =========  ========

The two threads share the work of a run with a depth bound in an order that
varies, so the state counts of the bounded runs differ a little from run to
run (5,379,469 and 5,427,637 for the full-size run, 288,604 and 292,030 for
the assembler in two runs). The complete run gives the same count every time.

Both message runs are cut to fit the five minutes. The full-size run stops at
a depth of 26 steps: at 28 it had explored 7 million states after three
minutes with a quarter of a million still queued, and at 34 it had explored
19 million after twelve minutes with 1.7 million queued. Runs longer than 26
steps of the full-size configuration are therefore not checked. The complete
run leaves out the slave's own epoch changes (a time step or a link flap of
the slave), which the full-size run covers only to its depth. With them, the
complete run took 27,400,587 states and 290 s, too close to the limit on a
shared machine. Earlier versions of the message model, without the Sync
wrap discard, the age timeout without a Delay_Req and the Delay_Req wait
limit, explored 19,696,326 states to a depth of 38 and the smaller
configuration with slave epoch changes completely (13,399,956 states) on
eight threads.

With ids 0 to 3 in the assembler model a Sync is newer than another only by
one, so the discard of a slot whose id a new Sync has come round to leaves
only the last two accepted Syncs in the slots. Rumur's liveness pass proved
about 11,000 of 40 million constraints a second on the smaller configuration,
so the models carry no liveness property. Freedom from deadlock rests on the
good-run check instead: a slave that could stop releasing would discard an
exchange it owes.

Rule probes
~~~~~~~~~~~

``run.sh probes`` takes one rule out of a copy of a model and passes only
when the copy fails with the named check. The first three probes give
counterexamples 1 to 3 below, and the probe without the discard of a slot
whose id has come round takes out the rule of counterexample 4.

======================  ====================================  ==========================================  ========
Probe                   Rule taken out                        Check that fails                            States
======================  ====================================  ==========================================  ========
no_epoch_kept           master epoch advanced over a ref      one exchange per record                     136,202
                        reset (message model, depth 38)
no_release_forget       last release cleared by an older      nothing lost on a good link                 284,284
                        Sync (message model, depth 38)
no_stamp_first          held stamp before the Delay_Req       t3 ownership                                1,013
                        choice (assembler)
no_age_without_dreq     age timeout of a slot with t1 and     age timeout                                 1,842
                        dreq none (assembler)
no_calm_hold            Delay_Req hold while                  calm hold                                   17
                        ``dmtd_calm_i`` is low (assembler)
no_sync_wrap_discard    discard of a slot whose id a new      id distance                                 1,841
                        Sync has come round to (assembler)
no_wait_choice          no Delay_Req chosen past its wait     Delay_Req wait                              20
                        limit (assembler)
no_wait_discard         discard of a wanted slot at its wait  Delay_Req wait                              17
                        limit (assembler)
======================  ====================================  ==========================================  ========

The counts are from one run of ``run.sh probes`` with two threads, and like
the bounded runs they vary from run to run. With two threads the copy without
the stamp ahead of the Delay_Req choice can also stop first at the check that
a new stamp overwrites a held one (3,101 states in one run), and the probe
then fails. With one thread (``MODEL_THREADS=1``) it stops at t3 ownership
after 3,372 states.

The calm hold adds no sequence of assembler states, because the model
already lets the transmitter refuse a Delay_Req for any number of cycles.
Its probe fails only at the check of the input itself. With the id distance
check also removed, the same copy fails at one slot per id after 8,383
states: both slots hold the same id.

Counterexamples
~~~~~~~~~~~~~~~

Each counterexample is a test case that the protocol engine testbench must
include.

.. list-table::
   :header-rows: 1
   :widths: 4 40 28 28

   * - #
     - Stimulus
     - Expected
     - Seen in the model
   * - 1
     - Master role. Run with the link up until a TLV with master epoch E has
       been sent, with one Delay_Req answered. Apply a ref reset of the master
       alone, bring the link up and send a Delay_Req before the first Sync.
     - Every TLV, Follow_Up and Delay_Resp after the reset carries a master
       epoch other than E, and a slave never releases a record that spans the
       reset.
     - With the epoch restarted, the Delay_Resp after the reset carries E and
       the slave releases t1 from before the reset with t4 from after it.
   * - 2
     - Slave role. Release an exchange with Sync id 0x0064. Send Sync
       0x4064 with its Follow_Up and withhold its Delay_Resp until the
       Delay_Resp timeout. Then run a good exchange with Sync id 0x8064.
     - The exchange of Sync 0x8064 is released.
     - The exchange is discarded because 0x8064 is not newer than 0x0064,
       and so is every exchange until the ids pass 0x0064 again.
   * - 3
     - Slave role. Send a Delay_Req and hold its transmit stamp. Expire the
       Announce timeout, then deliver the stamp in the cycle of a Sync commit
       that fills the same slot, and offer ``tx_ready_i`` so that the next
       Delay_Req is chosen in the following cycle.
     - The old stamp is dropped and the new exchange takes its own t3.
     - With the Delay_Req choice ahead of the stamp, the old stamp becomes t3
       of the new Delay_Req.
   * - 4
     - Slave role with ``cfg_fup_timeout_i`` and ``cfg_dresp_timeout_i`` at
       zero. Run Sync 0xFFFF and then Sync 0, each with its Delay_Req and
       Delay_Resp, the first with a coarse t4, and then send the Follow_Up of
       Sync 0xFFFF, so that only the slot of Sync 0 is left, in slot 1, with
       t4 and no t1. Run Syncs 1 to 0x8000 in turn, each with its Follow_Up
       and a Delay_Resp with a coarse t4, then Sync 0xFFFF in the same way
       and a whole exchange of Sync 0.
     - Each coarse exchange discards only its own slot. Syncs 1 to 0x7FFF
       leave the slot of the first Sync 0 alone, and Sync 0x8000 discards it
       (``ptp_evt_o[2]`` with the Sync's result). The exchange of the second
       Sync 0 is released with its own t1 and t4.
     - Without the discard, the first Sync 0 keeps its slot, both slots hold
       id 0, and the last Follow_Up matches both.
