Design review
=============

The plan was reviewed before design by reviewers who had no part in it and
worked concrete cases through it. A second review of the plan added the cases
S1 to S6. Each row gives the failing case, its severity, the fix, and the test
or run that covers it. A run is named as ``bench/run`` of ``dv/run_bench``.
Where no run exists yet, the column says so.

================  ========  =============================================  ============================================  ==============================================
Case              Severity  Failing case                                   Fix                                           Covered by
================  ========  =============================================  ============================================  ==============================================
R1 time           high      The master has run 40 h and the slave starts   Cross-clock differences are signed seconds    ``cal/large``; ``two_node/r1`` (listed in the
differences                 at 0 s. A 64-bit difference of 2^-16 ns        plus sub-second parts, joined into 64 bits    known issues until it passes)
wrap                        overflows and the slave settles 2^48 ns off.   only within one second; a step is seconds
                                                                           plus sub-second.
R2 master step    high      The master steps 437 us while the slave        The master epoch counts master steps and      ``two_node/r2``
                            tracks. A record with t1 before and t4 after   master link-ups. Follow_Up and Delay_Resp
                            the step passes and the slave holds the        carry the epoch of their own stamp, the TLV
                            error. A Delay_Resp queued across a master     is resent after each change, and in track
                            link flap mixes bit slides.                    consecutive large offsets request a step.
R3 phase error    high      The setpoint wraps from 15.99 ns to 0.01 ns    The phase error is the LOG2-bit signed        ``servo/track_steps`` (bit-exact wrap);
modulo the beat             while the phase reads 16.01 ns, and the loop   difference modulo the beat in RTL and model.  two-node wrap run not written yet
                            slews a whole cycle.
R4 stale phase    high      After a 5 ms link loss a new bit slide moves   Link-down clears the rx average, stamps are   ``dmtd/link``; ``mac/rx_phase`` (coarse
after relock                the phase from 12.0 to 0.8 ns, and a Sync      coarse until 2^k samples after link-up, and   flag of another epoch)
                            stamped with the old average passes.           relock waits for a valid average.
R5 slew and ref   high      Manual writes inside one SPI frame each pass   Clamp and slew at the shifter against the     ``osc/manual_fast``, ``osc/ref_reset``
reset                       the slew check and the DAC steps 128 codes.    last code sent; the DAC output stage is on
                            A ref reset returns the last code to nominal.  the power-on reset only.
R6 step and       high      A residue of 7.99 ns rounds up in the step     The phase loop closes first and the step      ``servo/acquire`` (settle before step);
phase choose                while the phase loop corrects the other way,   comes only from an exchange taken after it    fiber sweep not written yet
the cycle                   ending 16 ns off with lock declared.           settles.
apart
R7 aliasing at    high      The helper 20 ppm off at N = 2^14 never        Wide tag counters and beat periods; both      ``dmtd/ppm``; two-node cold start at 2^14
2^14                        pulls in modulo N and can lock at half scale.  loops pull frequency from beat periods        not written yet
                                                                           first and ignore slips until then.
R8 external       medium    One ext sample per 25N/4 helper cycles         Ext frequency from beat periods, phase loop   ``servo/master_ext`` (frequency and phase
10 MHz                      aliases beyond 1.2 ppm, and locking modulo     within 1 ppm, the 4 ns slot from the 10 MHz   only)
                            4 ns leaves the second 0 to 12 ns off.         pattern and the PPS picking the edge.
R9 coarse         high      With coarse stamps no record is released, and  The phase path is part of every build; the    ``two_node/e2e``
alignment                   allowing them gives +/-24 ns.                  coarse check is made on the slave's first
                                                                           step.
R10 mutant run    medium    Mutants caught only by the two-node run cost   Unit benches and the single-node harness      ``make mutants`` run times
time                        about 28 minutes of CI.                        catch them, each run under a minute.
S1 coarse t4      high      With the master's dmtd domain in reset every   Delay_Resp carries a coarse flag for t4 and   ``ptp/coarse_t4``
                            t4 is coarse and 12 ns early, yet released.    the slave discards the record.
S2 master         high      After a master ref reset its sequenceId        Three consecutive in-order Syncs that are     ``ptp/restart``
restart                     restarts at 0 and the slave discards about     not newer than the last release mean a
                            20,000 exchanges as old.                       restart: slots, TLV and last id are cleared.
S3 frequency      high      A master trim of one unit for one second       The TLV carries the master trim, the slave    ``tod/trim`` (peer trim); ``servo`` step
trim                        leaves 6.33 ns that whole-cycle steps can      adds it, and steps carry a sub-cycle part     computation; two-node run not written yet
                            never remove.                                  from t1 and t3 modulo 16 ns.
S4 ref reset      high      A ref reset resets the SPI mode mid-frame and  Mode and divider are held per frame in the    ``osc/case4``
during a                    can corrupt the frame.                         output stage; loads are blocked before the
frame                                                                      feeding logic is reset.
S5 helper         medium    An unlocked helper gives a wrong phase scale   The rx average and its valid flag are         ``dmtd/unlock``
unlocked                    while stamps are marked fine.                  cleared while the helper is unlocked.
S6 holdover       medium    After master loss with the link up, the slave  Each holdover cause has its own exit: a       ``servo/holdover_master`` (listed in the
exit                        either leaves holdover with no master or       fresh Announce after master loss, a new bit   known issues until it passes)
                            never leaves it.                               slide only after a link loss.
================  ========  =============================================  ============================================  ==============================================
