vp_xpcs_elastic
===============

``vp_xpcs_elastic`` is the asynchronous FIFO of XGMII words between the xgmii
domain and a SerDes domain. One instance sits in each direction. Its read side
compensates the difference of the two clocks by inserting or deleting one
column of four lanes at a time outside frames. Each word carries two start
marks, and a marked start carries an item (a transmit request on transmit,
with ``ITEM_W`` = 1, and a receive timestamp on receive, with ``ITEM_W`` =
``VPX_TS_W``). Its ports are listed in the vp_xpcs architecture, section
Unit interfaces.

The unit is split into these modules.

=========================  =================================================
Module                     Contents
=========================  =================================================
``vp_xpcs_elastic``        the two stores and the two sides
``vp_xpcs_elastic_wr``     input stage, occupancy, overflow and cut, write
                           pointers
``vp_xpcs_elastic_rd``     read pointers, fetch, word stage, level
``vp_xpcs_elastic_col``    column queue, rate compensation, output word
``vp_xpcs_elastic_start``  restart handshake of one side
``vp_xpcs_elastic_class``  kind of one column
=========================  =================================================

Storage
-------

A stored word has 75 bits: the 64 data bits, the 8 control bits, the two
marks and a cut flag. The 32 words are kept in two banks of 16 (even and odd
words), each a ``vp_ram_dp``, so that the read side can take two words in one
cycle. The items are kept the same way in two banks of 8 entries. An item is
written in the cycle its word is written, and it is read in the cycle the word
moves from the fetch registers into the word stage. The read of a word and of
its item use their own read pointers, and both pointers cross back to the write
side in Gray code.

Write side
----------

Every offered word first enters an input stage, and it is stored in the next
cycle. ``wr_accept_o`` is a register that says whether a word offered in the
current cycle is taken into the input stage. It is computed one cycle ahead
from the write pointer, the read pointer seen through ``vp_sync2`` and one more
register, the word already in the input stage and the word offered in that
cycle, so it never counts on a read it has not seen. It is low while the side
is not up, while the write side drops words after an overflow, and when the
next word could find the word store or the item store full.

The write side tracks whether the offered stream is inside a frame. A start
column enters a frame, and a terminate, idle or ordered-set column leaves it.
After reset the stream counts as inside a frame, because the side can start in
the middle of one.

======  ==============================================================================
State   Behaviour
======  ==============================================================================
CUT     Entered when the side comes up and after a drop. Every taken word is stored,
        but a column that is not a start, an idle or an ordered set is stored as an
        idle column, and its mark is removed. The column after a start in lane 0 is
        kept. The state ends after a taken word that holds a start or ends outside a
        frame.
PASS    Every taken word is stored unchanged.
DROP    Entered on an overflow. Nothing is taken or stored. The state ends when the
        occupancy seen by the write side is at most ``VPX_FIFO_CENTRE`` (16).
======  ==============================================================================

An overflow is a word offered while the side is up, ``wr_accept_o`` is low and
the state is not DROP. ``wr_overflow_o`` pulses once for it. The first word
stored after a drop carries the cut flag, which tells the read side that
words are missing before it.

``wr_accept_o`` stays high in CUT, so a taken start is always stored with its
mark. The columns of the cut frame are stored as idle columns rather than
dropped, so the level holds while the rest of that frame arrives.

Read side
---------

The read side pops up to two words a cycle while the column queue has room,
one from each bank. The words pass one register stage in which each column is
classified and compared with the column before it in the stored stream, and
their items are read. The column queue holds up to eight columns and takes the
two fetched words at once when both fit. Every cycle with ``rd_en_i`` high, the
queue gives the output word its two columns, and one column may be removed
from the queue or one idle column added to the word. The outputs are
registers and change only at the end of a cycle with ``rd_en_i`` high.

Each column carries its mark and, when marked, its item. ``rd_mark_o`` has the
marks of the two output columns and ``rd_item_o`` the item of the marked one,
so a start that moves between lane 0 and lane 4 keeps its mark and item. With
starts at least two columns apart, as on any XGMII, an output word never has
two marks.

The read side level is the number of words seen in the store plus the words
already fetched (fetch registers, word stage and whole words in the column
queue). It is registered, and only its comparisons with the thresholds enter
the column logic.

Column kinds
~~~~~~~~~~~~

============  ==============================================================
Kind          Column
============  ==============================================================
start         control 0001, lane 0 holds 0xFB
terminate     a lane with control set holds 0xFD (the first such lane counts)
idle          control 1111, all lanes 0x07
ordered set   control 0001, lane 0 holds 0x9C or 0x5C
other         anything else, data included
============  ==============================================================

The output stream state after each column is the frame flag and the gap
count, the octets sent since the last terminate or ordered set, saturated at
``VPX_GAP_MIN`` (5).

============  ============  =================================================
Kind          Frame flag    Gap count
============  ============  =================================================
start         set           0
terminate     cleared       4 minus the lane of the terminate
idle          cleared       0 inside a frame, else previous count plus 4
ordered set   cleared       0
other         unchanged     0
============  ============  =================================================

Rate compensation
~~~~~~~~~~~~~~~~~

c0, c1 and c2 are the first three columns in the queue, and "before c0" is
the state after the last column sent.

=================  ==========================================  ============
Change             Rule                                        Output word
=================  ==========================================  ============
delete c0          three columns queued, and c0 is idle with   c1, c2
                   gap count 5 before it, or c0 is an ordered
                   set equal to the column sent before it
delete c1          three columns queued, and c1 is idle with   c0, c2
                   gap count 5 after c0, or c1 is an ordered
                   set equal to c0
insert before c0   the column sent before is idle, terminate   idle, c0
                   or ordered set
insert after c0    c0 is idle, terminate or ordered set        c0, idle
=================  ==========================================  ============

The read side deletes while its level is above ``VPX_FIFO_HIGH`` (20) and
inserts while it is below ``VPX_FIFO_LOW`` (12), with the changes tried in
the order of the table. Otherwise it sends c0 and c1. When fewer than two
columns are queued, it inserts by the same rules whatever the level. Every
change pulses ``rd_delete_o`` or ``rd_insert_o`` once.

Since an idle column is deleted only when at least five gap octets have left,
a gap that enters with five octets or more leaves with five or more. Every gap
of nine octets or more, the terminate counted, allows one deletion, because
its second idle column follows at least five gap octets.

Read states
~~~~~~~~~~~

======  ============================================================================
State   Output word
======  ============================================================================
DOWN    The side is not up. Local fault words (``VPX_WORD_LOCAL_FAULT``), after one
        error word when the output was inside a frame. The queue is empty.
FILL    Idle words until the level is at least ``VPX_FIFO_CENTRE`` (16).
CUT     Idle words, while up to two columns a cycle that are not a start, an idle
        or an ordered set are removed from the queue. The state ends at the first
        other column.
RUN     Columns from the queue with rate compensation.
======  ============================================================================

The read side starts in DOWN and passes FILL and CUT each time it comes up.

Faults
------

=================  =====================================================================
Fault              Outcome
=================  =====================================================================
overflow           ``wr_overflow_o`` pulses. The write side drops words until its
                   occupancy is back at 16 and then stores the rest of the frame in
                   flight as idle columns. When the read side meets the cut flag in c0
                   or c1 inside a frame, it sends one error word (``VPX_WORD_ERROR``,
                   control 0xFF) in place of c0, unless c0 is a start or the flagged
                   column, and goes to CUT.
underflow          The read side in RUN has fewer than two columns queued and may not
                   insert. ``rd_underflow_o`` pulses, an error word is sent when the
                   output is inside a frame and an idle word otherwise, and the read
                   side goes to FILL and then CUT, which removes the rest of the frame.
other side down    The read side goes to DOWN. The write side refuses words.
=================  =====================================================================

A start is never removed by the read side, so the frame that follows a fault
starts whole. An overflow outside a frame sends no error word.

Restart
-------

Each side leaves reset with its ready flag low, and a side is up when its own
ready flag and the other side's, seen through ``vp_sync2``, are both high.
The up flag is a register. While a side is not up its pointers are held at zero
and its beat register toggles every cycle. A side raises its ready flag when
seven cycles have passed since its reset, it has seen three toggles of the
other side's beat, and a later view of the other side's pointers reads zero,
which is the rule of ``vp_afifo``. A side therefore restarts only after both
sides have flushed, also when the other clock was stopped during the reset. A
word offered or a read in the first cycle after a reset finds the side not up.

Decisions that could act on a pointer caught in the middle of a peer reset use
the ready flags directly: the write side's ``wr_accept_o`` and the read side's
pops stop in the cycle the synchronized peer flag falls, and the read side's
level thresholds count as not met from the next cycle on.

Pipeline
--------

A word taken in cycle n is stored at the end of cycle n+1. The read side can
pop it three read cycles after the pointer moves (two synchronizer stages and
one register), and its level counts it one cycle later. On the read side a popped word takes one cycle in the
store's output register, one in the word stage and at least one in the column
queue before it enters the output register. The delay through the unit
therefore depends on the level and is not fixed, and no timestamp depends on
it.

Verification
------------

The unit bench ``dv/xpcs/units/xpcs_elastic`` runs both configurations on the
same stimulus, the receive one (``ITEM_W`` = 94) checked against a reference
and the transmit one (``ITEM_W`` = 1) compared word by word with it. The
reference in the bench matches the output column stream with the accepted
input column stream and allows only the changes of the rate compensation
rules. It checks marks and items with their starts, gaps of at least five
octets, the insert and delete counts before every start, and the outcome of
each fault. The bound checkers in
``dv/xpcs/checkers/vp_xpcs_elastic_checker.sv`` hold the level, store,
output and restart invariants.

==================  ====================================================================
Runs                Conditions
==================  ====================================================================
``*_same``          both clocks nominal, random frames
``*_fast_write``,   clocks 200 ppm apart either way, random frames of 64 to 16,000
``*_slow_write``    octets with the deficit idle count
``*_short_*``,      frames of 64 to 127 octets, and of 15,000 to 16,000 octets
``*_jumbo_*``
``*_sweep_*``       every length from 64 to 1,600 octets and from 15,850 to 16,000
``*_short_gaps_*``  gaps of 5 to 15 octets instead of the deficit idle count, 200 ppm
``*_fault_*``       continuous local and remote fault streams, 200 ppm either way
``*_mixed_*``,      frames mixed with fault streams
``*_random_2``
``*_overflow``,     clocks 2% apart, then nominal again
``*_underflow``
``*_reset``         each side reset alone in traffic, with the other clock running or
                    stopped, and with the own clock stopped during the reset
==================  ====================================================================

The transmit runs (``tx_*``) read on 32 of every 33 cycles of the faster
clock. The receive runs (``rx_*``) write on 32 of every 33 cycles of the faster
clock and read every cycle.
