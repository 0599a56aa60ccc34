Design review
=============

The plan was reviewed before design by reviewers who had no part in it and
worked concrete cases through it (R1 to R10). A second review of the plan
added S1 to S6, and model checking of the exchange protocol added M1 to M4.
A review of the RTL found the stale stamp phase (R11). Its fix changed the
architecture, so the new rule was reviewed in the same way before it was
built, which added T1 to T5, and a later run of the stamp testbench found T6.
Reasoning about the assembler with the Follow_Up timeout off found U1, model
checking of the receive FIFO with a stopped clock found C1, and working
through the timing of the 10 MHz windows that resume shortly after a step
found R12. Reasoning on the exchange models found W1, and the rule that kept a
PPS capture already taken by an update across a time step gave W2. Reading
the RTL and constraints of release 1.0 again found E1 to E3.
Each row gives the failing case, its severity, the fix, and the runs that
cover it, named as ``bench/run`` of ``dv/run_bench``.

.. list-table::
   :header-rows: 1
   :widths: 14 8 30 30 18

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1 time differences wrap
     - high
     - The master has run 40 h and the slave starts at 0 s. A 64-bit difference of 2^-16 ns overflows, the slave steps by the wrapped value and settles 2^48 ns off with lock declared.
     - Cross-clock differences are signed seconds plus a sub-second part, joined into 64 bits only within one second. Steps are seconds plus a sub-second part.
     - ``cal/large``, ``two_node/r1``
   * - R2 master step
     - high
     - The master steps 437 us while the slave tracks. A record with t1 before and t4 after the step passes every check and the slave holds the error. A Delay_Resp queued across a master link flap mixes bit slides.
     - The master epoch counts master steps and master link-ups. Follow_Up and Delay_Resp carry the epoch of their own stamp, the TLV is resent after each change, and in track consecutive large offsets request a step.
     - ``two_node/r2_step``, ``two_node/r2_flap``, ``ptp/master_queue``
   * - R3 phase error modulo the beat
     - high
     - The setpoint wraps from 15.99 ns to 0.01 ns while the phase reads 16.01 ns, and the loop slews a whole cycle.
     - The phase error is the LOG2-bit signed difference modulo the beat in the RTL and the model.
     - ``servo/track_steps``, ``two_node/r3_drift``, ``two_node/r3_relock``
   * - R4 stale phase after relock
     - high
     - After a 5 ms link loss a new bit slide moves the phase from 12.0 to 0.8 ns, and a Sync stamped with the old average passes as fine.
     - Link-down clears the rx average, stamps are coarse until 2^k samples after link-up, and relock waits for a valid average.
     - ``dmtd/link_n14``, ``mac/rx_phase``, ``two_node/r4_stale``
   * - R5 slew and ref reset
     - high
     - Manual writes inside one SPI frame each pass the slew check against the previous request and the DAC steps 128 codes. A ref reset returns the last code to nominal and the next code jumps.
     - Clamp and slew at the shifter against the last code sent. The DAC output stage is on the power-on reset only.
     - ``osc/slew_fast_writes``, ``osc/ref_reset_mid_frame``, ``single_node/rst_ref``
   * - R6 step and phase loop choose the cycle apart
     - high
     - A residue of 7.99 ns rounds up in the step while the phase loop corrects the other way, ending 16 ns off with lock declared.
     - The phase loop closes first and the step comes only from an exchange taken after it settles.
     - ``servo_smoke/acquire_plus20``, ``servo_smoke/acquire_minus20``, ``two_node/r6_7800`` to ``r6_8200``
   * - R7 aliasing at 2^14
     - high
     - The helper 20 ppm off at N = 2^14 never pulls in modulo N and can lock at half scale.
     - Wide tag counters and beat periods. Both loops pull frequency from beat periods first and ignore slips until then.
     - ``dmtd/ppm``, ``servo/acquire_n14``, ``two_node_n14/r7`` (``make test-long``)
   * - R8 external 10 MHz
     - medium
     - One ext sample per 25N/4 helper cycles aliases beyond 1.2 ppm, and locking modulo 4 ns leaves the second 0 to 12 ns from the external PPS.
     - Ext frequency from beat periods, the phase loop only within 1 ppm, the 4 ns slot from the 10 MHz level pattern and the PPS picking the edge. After a step the 10 MHz windows resume on the 400 ns grid within 800 ns, so a relock does not wait for the next whole second.
     - ``servo_smoke/master_ext_plus20``, ``servo/master_align_n14``; ``tod/ext_step``, ``two_node/r8_ext``, ``two_node/r8_restart``
   * - R9 coarse alignment
     - high
     - With every stamp coarse no record is released, and allowing coarse stamps gives +/-24 ns.
     - The phase path is in every build, and the coarse check is made on the slave's first step.
     - ``two_node/e2e``
   * - R10 mutant run time
     - medium
     - Mutants caught only by the two-node run would cost about 28 minutes of CI.
     - Unit benches and the single-node harness catch them, each run under a minute.
     - ``make mutants``
   * - S1 coarse t4
     - high
     - With the master's dmtd domain in reset every t4 is coarse and 12 ns early, yet the records are released and the slave locks 6 ns off.
     - Delay_Resp carries a coarse flag for t4 beside the master epoch, and the slave discards the record.
     - ``ptp/slave_coarse``, ``single_node/coarse_t4``
   * - S2 master restart
     - high
     - After a master ref reset its sequenceId restarts at 0 and the slave discards about 20,000 exchanges as old.
     - Three consecutive Syncs in order among themselves but not newer than the last release mean a restart. Slots, TLV and the last released id are cleared.
     - ``ptp/slave_restart``, ``single_node/restart``
   * - S3 frequency trim
     - high
     - A master trim of one unit for one second leaves 6.33 ns that whole-cycle steps can never remove.
     - The TLV carries the master trim and the slave adds it. Steps carry a sub-cycle part taken from t1 and t3 modulo 16 ns.
     - ``tod/trim``, ``servo_smoke/subcycle_step``, ``two_node/s3_trim``
   * - S4 ref reset during a frame
     - high
     - A ref reset returns the SPI mode to its default in mid-frame and the DAC takes a shifted word.
     - Mode and divider are held per frame in the output stage. Loads are blocked before the feeding logic is reset.
     - ``osc/case4_mode_then_reset``
   * - S5 helper unlocked
     - medium
     - An unlocked helper gives a wrong phase scale while stamps stay marked fine.
     - The rx average and its valid flag are cleared while the helper is unlocked and the count restarts when it locks.
     - ``dmtd/unlock``
   * - S6 holdover exit
     - medium
     - After master loss with the link up, the slave either leaves holdover with no master or never leaves it.
     - Each holdover cause has its own exit: a fresh Announce after master loss, a new bit slide only after a link loss.
     - ``servo_smoke/holdover_master``, ``servo/holdover_master``
   * - M1 master epoch over a ref reset
     - high
     - Found by model checking. After a master ref reset the master epoch restarts and equals the last one before, so t1 from before and t4 from after the reset are released together.
     - The master epoch keeps an offset on the power-on reset and advances by one when a ref reset ends.
     - ``ptp/epoch_reset``
   * - M2 last release after a long loss
     - medium
     - Found by model checking. When accepted Sync ids move half the id space past the last release, every exchange fails the order check until the ids come round.
     - An accepted Sync that is not newer than the last release clears it.
     - ``ptp/release_wrap``, ``ptp_slave/release_wrap``, ``single_node/release_wrap``
   * - M3 stale transmit stamp
     - medium
     - Found by model checking. A held transmit stamp applied after a new Delay_Req is chosen becomes that Delay_Req's t3.
     - A held stamp is applied before the next Delay_Req is chosen.
     - ``ptp/stamp_order``
   * - M4 held Delay_Req over the id space
     - low
     - Found by model checking with the discard of U1 taken out of the assembler model, then worked through against the age timeout. A slot that has t1 and whose Delay_Req is held while ``dmtd_calm_i`` is low is not freed by the age timeout, and every later Sync gets no Delay_Req and ages out. With the Follow_Up timeout on, the slot could stay until the Sync ids come round to it. The Delay_Req wait limit of W1 discards it after 3N cycles, long before, and the slot that can still stay that long is the one of U1, with t4 and no t1.
     - None needed. The discard of U1 frees the slot when a Sync is not newer than its seq (counterexample 4 of the exchange protocol models, built on a slot with t4 and no t1).
     - ``ptp_slave/held_slot_wrap``
   * - R11 stale phase in fine stamps
     - high
     - A slave at N = 2^10 with k = 4 runs 20 ppm from its master before the frequency pull. The receive stamp takes its capture edge and phase from the block average, which is one to two blocks (up to 10 ns of phase) old. After the phase crosses the wrap the average still reads 15 ns, the falling capture and C = 112 ns are used while the counter change was caught a cycle earlier, and the stamp is 16 ns off and marked fine. A record 16 ns off reached the servo before lock (16 ns at 2^10, 14.9 ns at 2^14), and the master's t4 of such a slave's Delay_Req fails the same way.
     - A stamp is fine only while the phase at the stamp is known (Stamp phase, F1 to F5): the capture is chosen from the newest per-beat sample, the phase term is the average unwrapped about it, and the slope, the age, the distance between the two and the local DAC code must hold. A slave makes only coarse stamps until syntonized, and acquisition needs no record before that.
     - ``stamp/ppm_p20``, ``stamp/ppm_m20``, ``stamp/wrap``, ``stamp/drift``, ``stamp/f3_edge``, ``stamp_n14/wrap``, ``two_node/r6_7800``, ``two_node/r6_7950``, ``two_node/r6_8050``, ``two_node/r6_8200``, and the record check of every two-node run
   * - T1 frequency change after the newest sample
     - medium
     - The slope of a record is measured over the beat before it. At 2^14 the first SETTLE update loads +2,441 codes (3.7 ppm) just after a sample with a zero slope, and a stamp one beat later is 0.97 ns off (1.9 ns after two beats) while marked fine. A manual load of 10,000 codes moves the counter change across the chosen capture, 16 ns off. A master cannot see the slave's DAC at all.
     - Rule F5: each record keeps the local code, and a load of more than ``VP_STAMP_STEP`` makes the stamp phase unknown until the third record after it. The slave sends a Delay_Req only after F5 has held for 6(N+1) ref cycles, so the master's newest record is taken after the load.
     - ``stamp/dac_load``, ``stamp_n14/dac_load``, ``dmtd/stamp_calm_n10``, ``dmtd/stamp_calm_n14``, ``ptp/dreq_calm``, ``ptp_slave/dreq_calm``
   * - T2 age limit against the bound
     - low
     - An rx edge can be a whole beat older than its record, so the age limit of 4N gave 0.77 ns against the stated 0.75 ns, and an age counter that saturated at 4N - 1 never failed the limit when samples stopped.
     - The age limit is 3N and the counter saturates at 3N + 1. The bound is restated with the rx edge up to one beat old.
     - ``dmtd/stamp_age``, the model's self-test
   * - T3 averaging block too long for the first record
     - low
     - At k = 8 and N = 2^10 the frequency loop holds the slope only within FREQ_TOL (1 count), the average lags the newest sample by more than F4 allows, no stamp is fine, and FREQ waits for a record that never comes.
     - No logic change. The specification states the condition (k <= 5 at 2^10, k <= 8 at 2^14), and the shipped k is 4.
     - not covered by a run
   * - T4 capture table and the edge R
     - low
     - R was defined as the last rising edge before the counter change, which does not hold when the stamp phase is slightly negative for choice 00, and the table's rows did not say which L goes with which capture.
     - R is the ref edge the stamp phase is measured from, and the table gives L - T(R) per row.
     - ``stamp/wrap``, ``stamp_n14/wrap``, ``mac/rx_wrap``
   * - T5 stamp bounds and figures
     - low
     - A coarse stamp was up to 16.02 ns off under rx jitter, beyond the stated 16 ns, because the stamp places the counter change at exactly E + 48 ns. The second borrow did not say floor division, and three figures of the DDMTD section (reset hysteresis, beat period offset, pull-in slope) were wrong.
     - Both bounds include the rx clock's deviation over three cycles, the borrow uses the floor quotient, and the figures are corrected.
     - ``stamp/ppm_p20``, ``stamp/f3_edge``
   * - T6 load that returns within a beat
     - medium
     - At N = 2^14 the local code goes up by 4,000 and back 12,000 cycles later, and down by 4,000 and back in the next beat. Each load moves the phase by 1.17 ns. F5 compared only the code of the current cycle with the newest record's code, so after the return the stamps were marked fine with the phase from before the load, up to 1.29 ns off against the 1 ns bound. A record whose rx edge came before the return also passed, because its code was already back.
     - Rule F5 keeps a moved flag, set by any code more than ``VP_STAMP_STEP`` from the newest record's code and cleared by the next record, which then sets the calm count to zero. The stamp phase and the calm output stay low from the load until the second record after that one, whether or not the code has returned.
     - ``stamp_n14/cancel``, ``stamp/cancel``, ``dmtd/stamp_calm_n10``, ``dmtd/stamp_calm_n14``, the model's self-test
   * - U1 slot held until its Sync id comes round
     - medium
     - With ``cfg_fup_timeout_i`` at 0, a slot with t4 and no t1 in slot 1 stays while every later exchange is discarded without a release (coarse t4). When the Sync ids come round to its seq, the Follow_Up of the new Sync matches both slots, slot 1 takes it, and the old t2, t3 and t4 are released with the new t1.
     - A Sync that is not newer than the seq of the slot left beside it discards that slot. Every accepted Sync is at most 0x7FFF ahead of the last one, so the slot goes before its id can come round, at most one slot matches a Follow_Up, and the two slots never hold the same seq.
     - ``ptp_slave/fup_off_wrap``, ``ptp/fup_off_wrap``, ``ptp_slave:prove`` of ``make formal`` with repeated Sync ids allowed
   * - C1 receive FIFO after a clock stop
     - high
     - Found by model checking. The rx clock stops with both sides up, the ref side is reset and released during the stop, and the rx clock resumes with a word to write. The rx side still holds the old ready flag in its synchronizer and accepts the word. The ref side comes up on an echo of its reset and a zero write pointer that were both sampled before the rx side had seen the reset, reads that word, and then reads about 30 words that were never written, because the flushed write pointer is behind its own read pointer. A write session that the ref side never saw, followed by an rx reset while the ref clock is slow, leaves a stale write pointer in the ref side's synchronizer in the same way.
     - Each side toggles a beat flag while it is inactive, and a side leaving reset waits for three toggles of the other side's beat before it trusts the other side's pointer. By then the other side has taken the dropped ready flag and cleared its pointer (Resets of the Ethernet MAC).
     - ``afifo:clock_stop`` of ``make formal``, ``mac/ref_rx_stop``, ``mac/ref_reset``, ``mac/rx_reset``, ``mac/rx_reset_first``
   * - R12 PPS stamp across a time step
     - medium
     - A master in EXT_STEP takes a PPS stamp, and software steps the time by 300 ns before the next 10 MHz window. The window now resumes within about 800 ns, the servo pairs the stamp of the old time with the window of the new one, and the capture passes because the gap moved by whole 10 MHz periods. The step taken from it leaves the second 300 ns off the external PPS. A step that is not a whole number of periods can give a wrong 4 ns slot instead.
     - A step or set drops the waiting stamp and any capture not yet taken by an update, and a stamp that pulses with ``tod_stepped`` or one cycle later is ignored. A capture already taken by an update was kept, which W2 changes.
     - ``servo/master_tod_step``, ``servo/master_tod_step_2``, ``servo/master_tod_step_n14``
   * - W1 held Delay_Req without an age limit
     - medium
     - A slave at N = 2^10 tracks, and a local DAC load of 3,000 codes (beyond ``VP_STAMP_STEP``) comes just after a Sync, with more loads that keep ``dmtd_calm_i`` low while further Syncs arrive. The slot that holds t1 and waits for its Delay_Req has no age limit, because the age timeout covers only slots without t1 or without a Delay_Req. When calm returns, the record pairs t1 and t2 of that Sync with t3 and t4 taken after the loads, and the time between t2 and t3 is unbounded.
     - The interval from t2 to t3 of a released record is bounded by four beats, 4(N+1) ref cycles, which keeps the offset error within half of 0.625 ns at the slope that calm and fine stamps allow (Protocol engine, Delay_Req wait). A slot whose Delay_Req is still wanted at an age of 3N ref cycles is discarded, counted in ``ptp_evt_o[10]`` and counter 32 (DREQ_WAIT), and its Delay_Req is not chosen from that age on. The C model, both exchange models and the assembler proof carry the rule.
     - ``ptp_slave/dreq_wait``, ``ptp/dreq_wait``, ``two_node/dreq_wait`` and the t2 to t3 check of every two-node record, ``ptp_slave:prove`` of ``make formal``, ``assembler`` of ``make model``
   * - W2 PPS capture across a software step
     - medium
     - A master in EXT_STEP takes the capture that gives its step to the external PPS, and software steps the time by 300 ns while that update runs or while its step request waits for the acknowledge. The step from the capture was computed in the old time, so it adds to the software step and the second ends 300 ns off the external PPS, with the machine in TRACK, where no capture is used again.
     - A step of another source that shows after the start of the update that raised the step request and before its acknowledge leaves the machine in EXT_STEP at the acknowledge, and the step is taken again from the next usable capture. The request itself cannot be withdrawn once vp_tod holds it (Servo, External reference alignment).
     - ``servo/master_step_window``, ``two_node/r8_sw_step``, the model's self-test
   * - E1 frame fields from two configurations
     - high
     - A master sends Signaling while software writes DTX, and the write lands while the two words of the field leave: the TLV carries the old high half and the new low half, a delay that was never configured, which the slave uses in every record until the next Signaling. A disable while a Sync or Follow_Up is sent switches the identity and log interval to the registers written while enabled, so the frame carries a mixed sourcePortIdentity. TRIM, the TLV ids, the Announce quality words and the slave's Delay_Req are built the same way.
     - Every field of a message is taken in the cycle in which it is chosen, for every message type of both roles (Protocol engine, Frames sent).
     - ``ptp/cfg_pick``, ``ptp/disable_pick``, ``single_node/cfg_write_tlv``, ``single_node/cfg_write_announce``, ``single_node/cfg_disable_identity``, ``single_node/cfg_disable_identity_slave``
   * - E2 link rise from an rx reset
     - medium
     - The link goes up and down once, so the rx-side Gray level count is 11, and the rx reset is asserted alone. Both bits fall at once and reach the ref synchronizer at different times, so a capture reads 01 or 10. When the receive FIFO's ready flag arrives after them, the link is up for one ref cycle: a LINK_UP and a LINK_DOWN event, an extra link epoch and a bit slide of 0 until the next real link-up. Only routing delays show it.
     - The level count passes one register after its synchronizer, so it reaches the link logic a cycle after the ready flag, which the same reset clears (Ethernet MAC, Link). The other count crossings already had that stage. The elastic FIFOs of vp_xpcs now stop their level thresholds with their pops.
     - ``mac/rx_reset_skew``, ``mac/rx_reset_skew_wide`` (routing delays modelled in the bench)
   * - E3 DDMTD taps without a delay bound
     - high
     - The sampler flops of the DDMTD detector had a false path to their D pins and no delay bound in its place. The phase is the rx edge at its sampler minus the ref edge at its sampler, so a difference between the tap delays adds to every phase and to the slave's lock point, and its change over voltage and temperature is not removed by a calibration at one point. A layout with the taps a nanosecond apart passed. The SFD count bound left clock latency out against a margin that the same skew reduces.
     - Each tap has a maximum and a minimum delay, and the sign-off reports the rx and ext tap skews against the ref tap at both corners against the budget of the architecture (Alignment budget). The SFD count bound includes the rx and ref clock latencies.
     - ``make synth`` and ``make pnr`` (``syn/tap_check.sh``)

vp_xpcs
-------

The plan of ``vp_xpcs`` was reviewed before design by a reviewer who had no
part in it and worked concrete cases through it (X1 to X5). A review of the
RTL by a reviewer who had not written it found V1 to V3. Runs are named as
``bench/run`` of ``dv/run_bench``.

.. list-table::
   :header-rows: 1
   :widths: 14 8 30 30 18

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - X1 bit offsets turned into time with the nominal unit interval
     - high
     - With the tx clock at +100 ppm the true unit interval is 96.960 ps against the nominal 96.970 ps, so a lane 4 start whose timestamp point is bit 63 of its word is 0.61 ps (about 40 units of 2^-16 ns) off against a budget of one unit. Converting pipeline cycles with the nominal period adds about 40 units per cycle.
     - The time of an edge is always the time of day sampled at that edge and kept with its word count. The bit index is interpolated between that edge's time and the next edge's, floor(k x D / 64). The nominal unit interval is used only across a step of the time of day, with its bound stated.
     - ``xpcs_top/x1_ts_nominal``, ``xpcs_top/x1_ts_p100``, ``xpcs_top/x1_ts_m100``, ``xpcs_top/x1_ts_mixed``, ``xpcs_ts`` runs
   * - X2 a stopped rx clock freezes block lock
     - high
     - The fiber is pulled, receive-ready falls and the SerDes stops the rx clock. The lock state machine never leaves lock, status shows the link up, and no latched bit or interrupt reports the loss. On relock at a new word boundary, decoding resumes on the stale slip until 16 bad headers.
     - A low receive-ready asserts the rx domain reset asynchronously. The xgmii side sees the rx side down from the synchronized ready, an activity monitor of the rx clock and the rx domain's up flag, and the lock search restarts afresh.
     - ``xpcs_top/x2_cut_clock_stopped``
   * - X3 link-fault streams overflow the FIFOs
     - medium
     - A continuous remote fault stream from the partner carries no idles and no frames. With the rx clock at +100 ppm and the xgmii clock at -100 ppm, the receive FIFO gains 31,250 words a second and overflows after about 0.5 ms.
     - Either FIFO may delete one of two consecutive identical ordered-set columns and insert an idle column after an ordered set.
     - ``xpcs_top/x3_fault_streams_xgmii_fast``, ``xpcs_top/x3_fault_streams_xgmii_slow``
   * - X4 transmit timestamp requests lost without an answer
     - medium
     - The tx domain is in reset while a Sync with tag 9 is sent, or its start becomes an error block after a missing terminate, or a test pattern is on. Tag 9 is never answered, and a consumer pairing answers in order matches the next one to the wrong Sync.
     - Every accepted request is answered exactly once, in order, with a timestamp or marked not sent with its reason. An answer dropped on a full answer FIFO flags the next one.
     - ``xpcs_top/x4_reasons``, ``xpcs_top/x4_fifo_fault_overflow``, ``xpcs_ts`` runs
   * - X5 five idle octets rule starves deletion
     - medium
     - With the xgmii clock at +100 ppm and the tx clock at -100 ppm, back-to-back 15,999-octet frames with the deficit idle count give gaps of 8, 12, 12 and 12 idle octets. Forbidding deletion from the 8-octet gap caps deletion at 187 ppm, under the 200 ppm needed, and the FIFO overflows every 4 to 8 ms and cuts a jumbo frame.
     - The minimum gap is five octets with the terminate counted, the receive minimum of Clause 46, so every gap of nine octets or more allows one deletion.
     - ``xpcs_top/x5_line_rate_nominal``, ``xpcs_top/x5_line_rate_xgmii_fast``, ``xpcs_top/x5_line_rate_xgmii_slow``
   * - V1 stale transmit result after a short xgmii reset
     - high
     - A frame with a timestamp request leaves the transmit FIFO, and 17 to 24 xgmii cycles later the xgmii reset pulses for one cycle. The result FIFO's tx side restarts about 13 tx cycles later, while the frame's result is still in the encoder, gearbox and timestamp pipeline, so it is written into the restarted FIFO. The next request is paired with it, and every later answer is shifted by one.
     - While the transmit FIFO's read side is down, the transmit timestamp unit empties its queue, held entry and arithmetic and ignores every block. That read side falls within a few tx cycles of any xgmii reset and stays down for the whole restart handshake, longer than the pipeline, which a bound assertion checks.
     - ``xpcs_reset/v1_pulses``, ``xpcs_ts/flush1``, ``xpcs_ts/flush2``
   * - V2 start that shares its column with another control character
     - high
     - The tx side comes up and the first word taken holds a start in lane 0 and an error character in lane 1, with a request. The answer return marked the start, but the FIFO does not count such a column as a start and removed the mark in its cut, so the request was answered with the next request's time and every later answer was shifted.
     - A start counts only when it is the one control character of its column, as the FIFO and the encoder see it. Any other start character gets no mark and is answered ERROR_BLOCK at once, in order.
     - ``xpcs_reset/v2_first_word``, ``xpcs_ts/ret1`` to ``xpcs_ts/ret4``
   * - V3 spurious link interrupt at an rx reset
     - low
     - With hi_ber set, the rx reset clears lock and hi_ber at once. An xgmii edge during the change could see lock still high and hi_ber already low, so STATUS.RX_LINK rose for one cycle and raised LINK_UP and LINK_DOWN.
     - Lock and not hi_ber is registered in the rx domain and crosses as one bit.
     - ``xpcs_reset/v3_link``
