Design review
=============

The plan was reviewed twice before design work by reviewers who had no part
in it. Each row below is a fault shown with a concrete case. The fix is now part of the Loudi-EMB
interface specification, Loudi-EMB arithmetic or the Microarchitecture, and
the last column names the test or run that has to show it. A row reading "not
yet written" has no test yet and stays on the known-issues list until it has
one.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - R1
     - LB BACKWARD at dim 8 evicts row A twice about 30 cycles apart. The
       second read of A leaves before the first update of A is written, so
       the first update is lost. SELECT_PACK at N = 32 read words whose acc
       writes were still queued in the write engine.
     - high
     - The hazard table covers a write from its acceptance by the write
       engine to its response. The optimizer holds a row from its read to
       its acknowledged write-back and never holds one row twice.
       (Microarchitecture, Write engine and hazard table.)
     - Read-engine bench hazard tests and Murphi model; top-level
       ``train_repeat_evict`` (one set thrashed at dim 8 with wait
       states) and ``select_basic``, ``select_equal``,
       ``select_invariants`` (small regions); bounded formal check
       ``gather hazard`` (``make formal``). LB: ``train_repeat_evict``
       (dims 8, 40 and 128 with slow memory, and a thrashed set at dim 8).
   * - R2
     - The first BACKWARD after power-up reads a tag-store set that was never
       written. A random valid bit evicts a phantom row or adds into stale
       slot data.
     - high
     - Valid and pointer bits are reset flops. Only row tags sit
       in RAM, and a tag is used only under its valid bit.
     - Top-level ``train_first_after_reset`` (BACKWARD first after reset from
       random initial state, and after a mid-job reset); slot bench
       ``first_job_after_reset``.
   * - R3
     - LB dim 8, four lanes. Lookup A hits slot s and the next lookup evicts
       A within four cycles. The read-out of s overtakes A's last
       read-modify-write, and row A is updated without that contribution.
     - high
     - The slot interlock blocks read-outs and flushes as well as
       contributions while an earlier read-modify-write of the slot is in
       flight.
     - Top-level ``train_repeat_evict`` at dims 8, 16, 32 and 128; slot bench
       repeat and thrash tests; formal proofs ``gacc interlock`` and
       ``interlock_lb`` over any number of jobs (``make formal``).
   * - R4
     - Keys alternating between bins 5 and 9. The histogram forwarded only
       from the adjacent increment, and with the registered macro output
       half of the increments were lost.
     - high
     - Each increment forwards from every older increment still between the
       bin's read and its write.
     - Top-k bench tests with keys over two and three alternating bins and all
       equal; top-level ``select_equal``.
   * - R5
     - The pointer left at way 1 by one round made the next round evict
       another row than the model's oldest-first rule.
     - medium
     - One rule for both: lowest free way on a miss, the pointer's way in a
       full set, pointers cleared by UPDATE (Loudi-EMB interface specification,
       Deduplication).
     - Slot bench against the training model; top-level ``rounds_short`` and
       ``make rounds`` (200 seeded rounds).
   * - R6
     - A BACKWARD failing in bag 50 threw away slots that held an earlier
       job's gradients. A SELECT_PACK aborted after its delta pass had
       overwritten the residuals in place, so a rerun counted every delta
       twice.
     - high
     - BACKWARD keeps its slots and reports how far it got. SELECT_PACK reads
       residual-in and writes residual-out, and its packets are numbered so
       that a receiver drops repeats.
     - Top-level ``train_errors`` (bus error and abort in mid-BACKWARD,
       continued from the reported bag and lookup), ``select_abort`` and
       ``select_bus_error`` (rerun checked bit-exact).
   * - R7
     - An LB row of 33 beats in three bursts gets SLVERR on its first burst
       while the next row is half issued. The second row is left torn and
       unreported.
     - high
     - A row and its state word issue as one unit, no row starts after an
       error or abort, and the first failing row is reported with a failure
       count. Every other row that fails is held and reported by the next job
       that reaches its slot (W2).
     - Top-level ``train_errors`` (row write-back error on LQ, every other row
       exact). LB: ``train_row_write_error_lb`` (SLVERR and DECERR in mid-row
       during UPDATE) and ``train_eviction_error_lb`` (on an eviction, then
       continued). Both builds: ``update_write_error_recovery`` and its
       Adagrad, reversed-response (LB) and last-burst (LQ) cases, two rows
       whose write-backs would fail, recovered by restoring each reported
       row until an UPDATE completes; the held-row tests of W2.
   * - R8
     - A reset with eight reads and two writes outstanding left the memory
       model owing responses, which later landed on reused IDs.
     - high
     - One reset for the engine and its bus partners, as AMBA requires, and
       the testbench resets the bus models with the engine (Loudi-EMB interface
       specification, Clock and reset).
     - Top-level ``reset_mid_gather`` and ``train_first_after_reset`` with the
       bus model reset too, then an access in the first cycle after
       reset; read-engine bench ``reset_mid_traffic``. LB top-level
       ``reset_traffic`` (every LB port offered a transfer in the first
       cycle after reset).
   * - R9
     - A failed LB BACKWARD left the rest of its gradients at the
       accelerator, and the next BACKWARD took them as its own. An aborted
       GATHER left a pooled vector without TLAST.
     - high
     - A started vector is finished, with TUSER INVALID on its last beat
       after a failure. Gradient input is flushed after a failed BACKWARD
       (see S4).
     - LB top-level ``r9_packet_boundary`` (abort and index error in
       mid-GATHER, then a clean job). Mid-BACKWARD: LB ``r9_backward_flush``
       and ``train_stream_error_lb``, and the LB slot bench's
       ``stream_tlast_early``, ``stream_tlast_missing`` and
       ``two_jobs_and_flush``.
   * - R10
     - After a failed last job the Q-channel accepted, and the power-off lost
       the halt, the captured error and the pending interrupt.
     - medium
     - Deny, and keep QACTIVE high, while the ring is halted, STATUS.FLUSH
       is set or an enabled interrupt status bit is set. The flush flag
       outlives a resume, so it is a condition of its own.
     - Top-level Q-channel tests: ``q_deny_halted``, ``q_deny_irq``,
       ``q_deny_bursts``, ``q_deny_fence``, ``train_q_slots``, and
       ``q_status_race`` (a request in each cycle around a job's last status
       write, denied at every offset while the done interrupt is enabled).
       LB ``qch_flush_deny`` (a request after a resume without
       CTRL.FLUSH_END, then after it). Formal task ``qchannel_lb``
       (``make formal``).
       Power-off and power-on after an accept, with the ring resumed, on both
       builds: ``q_inflight_resume``, ``q_doorbell_race_resume`` and
       ``q_status_race_resume``, and LB ``q_flush_resume``.
   * - R11
     - 256 rows of 64 elements at 32 bits need 64 KB, and of 128 elements
       128 KB, against a 32 KB slot buffer.
     - high
     - No fix possible within both figures. The 32 KB buffer stays and the
       window is ``min(256, 8192 / P)`` rows, stated as a deviation
       (Loudi-EMB interface specification, Deduplication).
     - Top-level ``train_repeat_evict`` at dim 32 (256-row window) and dim 128
       (64-row window).
   * - R12
     - LB, N = 8, k = 2, all magnitudes equal, 40 cycles of latency. Nine
       round trips in sequence plus three boundary searches came to about
       515 to 610 cycles against about 538 allowed.
     - high
     - Next-pass reads issued during the boundary search, descriptor
       prefetch, and keys on chip for small regions if still needed. The
       producer index and the status block do not share one barrier: the
       status follows the producer index's acknowledgement so that it can
       report a failure of that write. This costs one write round trip,
       which the LB cost sweep must show it can afford.
     - Selection-cost sweeps ``make cost-lq`` and ``make cost-lb``, and
       their small points in ``select_cost`` on both builds.
   * - R13
     - With two row buffers each row held a buffer for about 66 cycles
       behind 40 cycles of latency, so the read channel was 30% busy on
       32-element rows.
     - medium
     - 512-word row buffers cut into spans of the rounded dimension, so
       LQ holds four to eight rows and LB four to 32, with 16 and 32
       entries from read-out to slot free. UPDATE writes back up to eight
       rows at a time (W2).
     - ``make opt-rate``: LQ ``update_rate`` (one window per point in
       ``make test``), then LB ``update_rate_lb`` (256 slots behind 40
       cycles, with the R-channel occupancy, also in ``make test-lb``).
   * - R14
     - A misaligned 64-element bfloat16 row takes two bursts. With six IDs
       for rows the LB R channel was 77 to 82% busy, short of 85%.
     - medium
     - Reorder slots are shared, so the row client can hold seven or eight.
     - Read-engine Murphi model and bench (reservation tests). LB
       ``make bw-lb`` (``bw_lb_aligned`` and ``bw_lb_misaligned``, also run
       in the LB top-level tests).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - S1
     - LQ BACKWARD, dim 8, a full set. Lookup j evicts row A and its slot is
       handed to the new row at once. A's write-back then gets HRESP ERROR,
       and A's gradient, which was only in the optimizer, is lost. An abort
       during the write-back lost it the same way.
     - high
     - A victim's way is freed only when its write-back is acknowledged
       without error, and the evicting lookup waits for that. Status word 14
       (LOOKUP) gives the lookups of bag COUNT already applied, and a
       continued job starts there through START[20:16] (Loudi-EMB interface
       specification, BACKWARD). Every contribution reaches its row exactly
       once.
     - Slot-pipeline Murphi model (victim freed only on an acknowledged write-
       back); slot bench write-error and abort tests; top-level
       ``train_errors``.
   * - S2
     - LB Adagrad BACKWARD under heavy eviction. The bag-list client holds
       slots that it cannot retire while its lookup waits on an eviction.
       The optimizer's row client keeps winning the one slot held back by
       the old rule until the row buffer is full of rows waiting for their
       state words. Its next burst then sits undelivered in that slot, and
       the state-word client, which the eviction waits on, never gets one.
     - high
     - A client takes a free slot only while the slots left would still
       cover every other active client of the job that holds none
       (Microarchitecture, Internal channels, Read client port).
     - Read-engine Murphi model, old and new rule; read-engine bench
       ``reservation``, ``reservation_join`` and
       ``model_reservation_deadlock``; formal proof ``gather slots``
       at 3 slots.
   * - S3
     - An LB packet whose largest value is 1e10 needs a scale of 2^27, and
       one of 1e-12 a scale of 2^-47. Neither is an FP16 power of two, and
       an LQ acc near 2^31 needs 2^25.
     - high
     - The exponent is clamped to -24 .. 15 (0 .. 15 in LQ), values saturate
       to +/-127, and the residual is formed from the scale and value
       actually sent, so the error-feedback invariant still holds exactly in
       LQ (Loudi-EMB arithmetic, Quantization).
     - Packetizer bench dense payload with the scale clamped at 15 and acc at
       the int32 limits; top-level ``select_invariants`` and
       ``rounds_short``. LB packetizer bench ``scale_clamp`` (``make
       test-pkt-lb``) with scales clamped at -24 and 15.
   * - S4
     - An LB BACKWARD is aborted after the accelerator has stopped sending.
       The abort waited for the rest of the job's gradient packets and never
       completed.
     - high
     - An aborted BACKWARD, or one failed by a bus error or a malformed
       packet, drops an incomplete bag and ends without waiting for the
       stream. STATUS.FLUSH (reset 0) is then set and every
       gradient beat is dropped until software writes CTRL.FLUSH_END
       (Loudi-EMB interface specification, Gradient stream flush).
     - LB ``train_abort_silent_lb`` (silent in mid-packet and at a packet
       boundary, then the flush and the continued job). LB slot
       bench ``abort_silent_stream`` (the stream stops in mid-job, an abort
       ends the job at a bag boundary with ABORTED).
       LB ``qch_flush_deny`` and ``q_flush_resume`` (quiescence denied while
       STATUS.FLUSH is set, then a BACKWARD with fresh gradients after the
       power-off).
   * - S5
     - Two SELECT_PACK jobs of one round cover two regions of a large table.
       Their packets share (table, round, sequence), so a receiver drops the
       second region's packets as repeats, and the index deltas do not say
       which region they count from.
     - high
     - The header carries the region's first flat index, and a packet's
       identity is (table, round, region, sequence) (Loudi-EMB interface
       specification, Packets).
     - Top-level ``select_invariants`` (random FIRST, REGION checked by the
       unpacker) and ``select_regions`` (two regions of one table under one
       round, 2^12 elements each in ``make test``, 2^20 each in ``make
       regions-lq``).
   * - S6
     - Job i fails while entry i + 1 has been read ahead. Software rewrites
       entry i + 1 to continue from the reported bag and resumes, and the
       engine runs the stale copy.
     - high
     - A copy read ahead is discarded when the ring halts and read again
       after the resume (Loudi-EMB interface specification, Command ring).
     - Top-level ``ring_prefetch_rewrite`` (a pending entry rewritten while the
       ring is halted).
   * - S7
     - An LB GATHER is aborted while the receiver has stopped taking beats.
       The job waited for the rest of its packets, so only a reset ended
       it, and the receiver could not tell a packet cut by the abort.
     - high
     - A failed or aborted GATHER ends without waiting for the stream.
       COUNT covers the packets that reached the port whole, the port
       completes a started packet with INVALID on its last beat, and a
       GATHER that starts while that packet is owed fails with
       STREAM_ERROR (Loudi-EMB interface specification, Pooled-vector
       stream).
     - LB top-level ``stream_cut_abort``, ``stream_cut_error`` and
       ``stream_stall_hold``.

Review of the LB gradient path
------------------------------

The later change that holds LB gradients once, in the accumulator's bag
buffer behind a two-entry slice, was reviewed the same way on paper, together
with four fixes: STATUS.FLUSH as a Q-channel busy condition, STATUS[11:8]
during a descriptor fetch, the report of several UPDATE read errors and the
slot reservation under SGD. The fixes below were proposed from the plan
alone. Rows T1, T2 and T6 have since been checked against the RTL, and
none of them needed a change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - T1
     - LB BACKWARD of 32-lookup bags. Bag b is applied, bag b + 1 waits in
       the bag buffer and the slice holds the first two beats of bag b + 2.
       An abort ends the job with COUNT = b + 1. Nothing empties the slice,
       because the core takes no beat after ``gs_stop`` and the flush drops
       beats only at the port. ``gs_busy`` stays high, so the accumulator's
       clock never closes, and the BACKWARD continued from b + 1 after
       CTRL.FLUSH_END finds two beats of bag b + 2 ahead of its own packet.
       The core can neither keep nor drop them, and the job hangs. A
       malformed packet that arrives with both bags taken leaves the slice
       in the same state.
     - high
     - No change needed. The accumulator drains the slice after a stop,
       because its ready stays high under a halt or drain until the job
       ends, and the job ends only once ``gs_busy`` (which includes a held
       entry) is low. The slice is therefore empty when the next BACKWARD
       starts. The adapter's checker now asserts an empty slice at
       ``gs_go`` and while STATUS.FLUSH is set (Microarchitecture, LB
       streams).
     - ``abort_slice_full_lb`` passes: three aborts at dims 128 and 64 with
       the port stalled, then the continued job against the model and every
       gate closed 16 cycles after it. ``stream_tlast_early_full_lb`` passes
       with TLAST early on beat 0 or 1 of a dim-12 packet while both bags
       are taken (``make test-lb``).
   * - T2
     - LB BACKWARD with START = B, for example B = 0, or the continuation
       at START = COUNT = B that the specification prescribes after an abort
       that arrives before the packet of an empty last bag. No packet is
       owed, but the job ends only once the adapter has taken the packet of
       bag B - 1 (``gs_done``), which never comes. Only an abort ends the
       job, and it reports COUNT = B again.
     - medium
     - No change needed. ``gs_done`` already compares the adapter's bag
       count with B, and the count starts at START, so it is high from
       ``gs_go`` when START = B and no packet is owed (Microarchitecture, LB
       streams).
     - ``backward_no_bags_lb`` passes: B = 0 and START = B = 6 complete
       with COUNT = B, the abort before the packet of an empty last bag
       reports COUNT = B, and the continuation at START = B completes
       (``make test-lb``).
   * - T3
     - LB Adagrad UPDATE at dim 128. The state word read of row r returns
       SLVERR, and the last burst of r's misaligned row read returns SLVERR
       later, behind other IDs. The plan does not say whether the decision
       waits for every beat of a failing row. If it takes r once the state
       word error is in, the job reports ERR_TAG[27:24] = 5 and ERR_ADDR =
       STATE + r * 4, where the specification requires 4 and
       BASE + r * STRIDE.
     - low
     - The decision takes a row with a read error only after the last beat
       of both its reads has arrived (Microarchitecture, Optimizer).
     - ``update_state_then_row_error_lb`` passes: eight rows at dim 128,
       the state word error returning first in seven of them, each
       reported with client 4 and BASE + r * STRIDE (``make test-lb``).
   * - T4
     - LB Adagrad UPDATE at dim 128. The row read of r2 returns SLVERR while
       r1, the row ahead of it, is still being issued to the lanes, and
       CTRL.ABORT follows a few cycles later. The abort ends the decisions
       at once, so the error of r2 is never captured and the job reports
       ABORTED. The specification reports the failure that came first, here
       the read error, and nothing at the ports tells the testbench which
       one the engine took.
     - low
     - The order is free in this case. The job reports READ_ERROR for r2 or
       ABORTED, with the same rows written back and the same slots left
       occupied (Loudi-EMB interface specification, UPDATE).
     - ``update_abort_read_error`` passes on both builds (``make
       test-top``, ``make test-lb``). Rows 0 to 9 at dim 128, the row read
       of row 6 failing, and the abort written 0 to 32 cycles after the read
       request of row 0, 0 to 64 after that of row 6 and 0 to 40 after the
       error response, 28 runs. Either report is accepted with the rows and
       slots the specification gives it, and a second UPDATE flushes the
       rest. LB reported ABORTED in the 5 runs that aborted behind row 0
       (COUNT 5 or 6, row 6 never read) and READ_ERROR in the other 23,
       also where the abort was written up to 62 cycles before the error
       response. LQ reported ABORTED with COUNT 5 in the same 5 runs and
       READ_ERROR in the others, up to 23 cycles before the response. The
       interface specification does not yet say that the order is free in
       this case, and its Ordering section reports the failure that came
       first.
   * - T5
     - LB BACKWARD of 1-lookup bags. A bag of dim d arrives in
       F = ceil(d / 4) beats and issues in L x F cycles for L lookups. Its
       buffer is ready three cycles after its last lane group, fills in F
       cycles, and the next bag in it issues R cycles after its last beat
       (R at least 1). Two bags keep the lanes busy only while
       L x F >= F + 1 + R. With L = 1 this never holds, and the lanes issue
       in at most 2F / (2F + 1 + R) of the cycles, 67% at dim 8 and 97% at
       dim 128 with R = 1. Every stall between bags then counts as lost. A
       third bag would restore the full rate at dim 128, although the plan
       says it buys nothing. At 32 lookups the bound holds at every dim
       (64 to 1,024 issue cycles a bag).
     - low
     - No requirement sets a gradient stream rate, so we keep two bags. The
       plan states the bound above in place of the claim about a third bag
       (Microarchitecture, LB bag buffer).
     - Not yet written: ``make stream-rate-lb`` points with 1-lookup and
       2-lookup bags at dims 8 and 128, reported against the bound.
   * - T6
     - Software writes CTRL.FLUSH_END in the cycle in which a failed LB
       BACKWARD sets STATUS.FLUSH. The specification gives no outcome. If
       the clear wins, the flag is lost, the Q-channel can accept, and the
       next BACKWARD takes the rest of the failed job's packets as its own.
     - low
     - No change needed. The command processor gives the set priority over
       CTRL.FLUSH_END, as for IRQ_STATUS, so the flag stays set and the next
       BACKWARD fails its flush check (Microarchitecture, LB streams). The
       specification now states this outcome (Loudi-EMB interface
       specification, Gradient stream flush).
     - ``flush_end_race_lb`` passes. The write is swept over 37 cycles
       around the status block. STATUS.FLUSH stays set for a write issued
       up to 2 cycles after the block and is cleared from 3 cycles on, and
       the next BACKWARD takes none of the failed job's packets. The
       ports do not show the cycle in which the flag is set, so the test
       requires only the order (``make test-lb``).

We found no fault in these cases:

- Packets of empty bags and of a bag continued past its last lookup, with
  both bags taken. They wait at the port until the next request names a
  later bag or no request can follow, and no request waits on the stream.
- TLAST early and missing on a kept bag and on a dropped one. The bag never
  closes, and COUNT, LOOKUP and ITEM follow the specification. Only the
  slice is left holding beats (T1).
- Quiescence requests during the job, at its end, after CTRL.RESUME without
  CTRL.FLUSH_END and after it, and a reset with STATUS.FLUSH set.
- STATUS[11:8] during a fetch, a prefetched job, a job that fails its checks
  or its control word read, and an abort written during the fetch.
- Reservation in an SGD BACKWARD whose evictions meet a bag-list client
  holding slots, an Adagrad job after it, and descriptor prefetch during
  both.

Review of the registered gradient ready and the write reports
-------------------------------------------------------------

Driving ``S_AXIS_TREADY`` from a flop, and reporting a failed write by its
burst, changed what the ports show. We worked the cases below through the
changed specification and RTL, and the tests written for them found U3 and
U4.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - U1
     - LB BACKWARD with a beat offered in every cycle. CTRL.ABORT, a bus
       error or an index error stops the job in the cycle in which the last
       beat of bag B - 1 is offered. The ready flop was set a cycle earlier,
       so the beat is taken although the job has stopped.
     - medium
     - The beat of the stop cycle is dropped and does not count as taken,
       as under the flush. An abort that meets the last beat of bag B - 1
       therefore still ends with ABORTED, and a malformed beat in that cycle
       reports nothing (Loudi-EMB interface specification, Gradient stream).
     - ``grad_ready_failure_lb`` and ``grad_ready_last_beat_lb`` pass with
       the stop and the last owed beat swept over the offered beats
       (``make test-lb``).
   * - U2
     - Software writes CTRL.FLUSH_END and restarts the accelerator on the
       next BACKWARD at once. The port closes one cycle after the flag
       clears, so a beat of the next job offered in that cycle is dropped and
       the next BACKWARD waits for a beat that never comes.
     - low
     - Software lets the accelerator send the next job's gradients only after
       it has read STATUS.FLUSH as 0, whose response cannot arrive before the
       port has closed (Loudi-EMB interface specification, Gradient stream
       flush).
     - ``grad_ready_failure_lb`` runs the next BACKWARD after FLUSH_END and
       checks it against the model (``make test-lb``). A test that breaks
       the software rule is not written, because the outcome is then
       undefined.
   * - U3
     - An LQ pooled vector starts 8 bytes below a 1 KB boundary. Cut as one
       request, its bursts after the boundary start at 0x...400 + 16k, but
       the engine writes it in requests of 256 bytes, whose bursts start
       at the vector's start + 256 + 16k. A verifier reading only the burst
       rules predicts another ERR_ADDR. The same holds for LB packets and
       correction runs.
     - medium
     - The specification lists how each write client cuts its writes into
       requests (Loudi-EMB interface specification, Write bursts).
     - ``werr_select_bursts`` on both builds, ``werr_pooled_burst`` (LQ)
       and the request-boundary cases of the write-error tests
       (``make test-top``, ``make test-lb``).
   * - U4
     - An LQ correction run of 16 words fails in its third burst. The
       specification gives ITEM as the region index of the word at ERR_ADDR,
       but the packetizer did not mark its correction runs, so the engine
       reported the run's first index.
     - low
     - The packetizer marks correction runs so that their item steps by
       word, and packet chunks not (Microarchitecture, Write engine).
     - ``werr_select_bursts`` on both builds (``make test-top``,
       ``make test-lb``).

Review of the downlink merge plan
---------------------------------

The plan for the downlink merge was reviewed on paper, before any design
work, by a reviewer who had no part in it. The normal round held. After a
MERGE the table equals the new snapshot over the region, and the next
SELECT_PACK sees only new local changes and the residual.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - M1
     - The first plan added g into the snapshot in place. A reset in the
       merge pass after rows 0 to 20 were written, followed by the rerun
       that software would issue, left table = snapshot = old + 2g in those
       rows, and error feedback never sees the difference. A bus error
       could also report a row above one that was left undefined, because
       the responses of the two write clients return in any order.
     - high
     - MERGE reads the snapshot and writes the new one to SNAP_OUT, which
       software swaps in as it does the residual arrays. The job changes
       none of its inputs, the whole region of the table and of SNAP_OUT is
       undefined after any failure, and a rerun cures it. The descriptor has
       no field to continue a MERGE part way (Microarchitecture, Downlink
       merge).
     - ``merge_read_errors`` (packet reads in each pass, snapshot reads),
       ``merge_write_errors`` (table and SNAP_OUT rows), ``merge_abort`` and
       ``merge_reset`` (each pass) on both builds, each failure followed by
       a rerun of the same descriptor checked bit-exact against the model.
       The decoder's unit bench stops, aborts and resets it in mid-job.
   * - M2
     - Dense INT8 updates. With a decoder of one entry a cycle in both passes
       and one partial write per named snapshot element, LQ took about 3.5
       cycles per element against 3.3 allowed, and LB about 2.25 against
       2.2. Writing the snapshot in bursts lowered the LB allowance further.
     - medium
     - The check pass checks headers and CRC at bus rate without decoding
       entries, the entries are decoded once, in the merge pass, and the
       table and SNAP_OUT are written in row bursts. That is about 2.5 beats
       per element in LQ and 1.26 in LB, met with about 10% to spare at one
       entry a cycle (Microarchitecture, Downlink merge).
     - ``make merge-cost`` over N, entry density and value format on both
       builds, and ``merge_cost`` in each build's suite. The decoder's unit
       bench fails below one word a cycle in the check pass and one entry a
       cycle in the merge pass (``check_rate``, ``merge_rate``). The cut of
       packed rows into 128-element requests is checked, without a rate, by
       ``merge_packed_regions``, ``merge_padded_rows``,
       ``merge_packed_latency`` and ``merge_packed_errors`` on both builds:
       merged values, snapshot read beats and the ITEM and ERR_ADDR of a
       failed request that spans rows, against the model.
   * - M3
     - The merge arithmetic was ambiguous. With F = 8, SCALE 2.0 and q = 3,
       one reading gave g = 6 and another 1,536. Clamping g to int16 before
       the add gave 2,767 instead of 21,200 for a snapshot of -30,000 and
       g = 51,200. In LB an unnamed -0 or NaN would change its bits through
       an add of +0.
     - medium
     - SCALE counts table LSBs as in the uplink, g is kept exact and
       unsaturated until sat16 of the sum, unnamed elements are copied bit
       for bit and raw packets must carry SCALE zero. LB rounds the sum in
       binary32 and then to bfloat16 by the optimizer's rule
       (Microarchitecture, Downlink merge).
     - ``merge_review_values`` and ``merge_values`` on both builds, against
       the model, with every LB merged element recomputed with NumPy,
       ml-dtypes and SoftFloat in ``make test-lb``.
   * - M4
     - SEQ is 16 bits and the packet count had no bound. A dense update of
       2^20 elements in small packets needs more than 65,536 packets, and
       packet 65,536 failed the SEQ check.
     - low
     - P runs to 2^20 and SEQ is compared with p mod 2^16
       (Microarchitecture, Downlink merge).
     - ``merge_seq_wrap`` on both builds: a packet past the wrap that
       repeats a SEQ fails, and the same descriptor with it restored merges.
       The test suites cross at packet 256, and ``make index-wrap`` runs the
       full crossing of 65,536 packets. The decoder's unit bench
       (``seq_wrap``) decodes 65,539 one-entry packets in every run.

Review of the clipping and noise plan
-------------------------------------

The plan for the CLIP and NOISE options of SELECT_PACK was reviewed on paper,
before any design work, by a reviewer who had no part in it, against the
rest of the architecture and the SELECT_PACK specification. The options are
not built yet, and no test of these rows exists.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - N1
     - At dim 96, regions of 2^20 elements from FIRST = 0 and 2^20 cut row
       10,922 into 64 and 32 elements. With every acc of the row at C/4,
       each part was scaled to norm C alone, so the row uploaded
       ``sqrt(2) * C``, and a row cut into p parts up to ``sqrt(p) * C``.
     - high
     - CLIP needs FIRST and N to be multiples of dim and gives BAD_FIELD
       otherwise, so every clipped part is a whole row (Loudi-EMB interface
       specification, section Clipping and noise).
     - Not yet written. Planned: the field check at both ends of a region,
       and clipped regions of whole rows at dims 8, 96 and 128 with each
       row's norm checked exactly against the model.
   * - N2
     - y had no bound. LQ with G = 24, a = 0 and z = 129 gave
       ``y = 129 * 2^24``, beyond the int32 keys, entries and corrections,
       and from G = 22 every INT8 value clamped at ``127 * 2^15``, which left
       ``z * 2^G`` in the residual. In LB without CLIP, a = 4096 at G = -20
       put n at 2^32, where ``n + z`` rounds back to n and the element went
       out without noise, and G = -126 overflowed ``a / 2^G``.
     - medium
     - NOISE needs CLIP, ``C + 128 * 2^G`` must not exceed the largest
       magnitude that the job's format sends unclamped, and in LB
       ``C / 2^G`` must be below 2^23, so y always fits and is never
       clamped.
     - Not yet written. Planned: the field checks at these limits, and jobs
       at the largest legal G and C of each format with the residual
       identity checked exactly.
   * - N3
     - With a noise block of 2,072 bytes, LQ N = 1 and k = 1 has 14 pass
       beats and an allowance of 515 cycles, and the block alone took about
       518 AHB cycles. Counting the block among the passes' beats would
       have reworded the selection cost target.
     - medium
     - The alias table has 128 entries (``|z|`` up to 127, a sigma up to
       about 12 grid steps), so the block is 1,048 bytes or about 262 LQ
       cycles, and the target is met as worded, with the block's beats
       reported in a column of their own.
     - Not yet written. Planned: the cost sweeps of both builds
       (``make cost-lq``, ``make cost-lb``) with CLIP and NOISE, N from 1 to
       2^20 and dims 8 to 128.
   * - N4
     - LQ with C = 100 and a row part [300, 400, 0, ...] gave
       a = [59, 79, 0, ...]. Element 1 was sent as 79 and element 0 kept 59,
       so old residual + delta = sent + new residual failed by ``acc - a``.
       Clipping removes that part by design, and noise adds ``z * 2^G`` to
       what is sent.
     - low
     - Jobs without the options keep the requirements' invariant. Jobs with
       either option satisfy ``a + z * 2^G = deq(sent) + residual-out``
       exactly in LQ (Loudi-EMB arithmetic, section Clipping and noise,
       whose LQ example reproduces a = [59, 79, 0, ...]).
     - Not yet written. Planned: the invariant check of every SELECT_PACK in
       the rounds, in the form that fits its options.
   * - N5
     - Found while the options were specified. LQ, G = 0, a packet whose
       largest y is ``127 * 2^5`` (INT8 scale 2^5), and an entry with a = 0
       and z = 3, so y = 3. It is sent as value 0, and its corrected
       residual is 3, which is z. The plan's statement that the noise never
       reaches the residual holds only for clamping, not for the rounding
       of a sent value.
     - low
     - No change. The residual keeps a sent element's quantization error,
       and with NOISE that error is taken from y, so it can hold part of
       the element's noise, which the next round clips and noises again.
       The specification says only that the noise is never clamped into
       the residual, and the residual identity of N4 holds exactly.
     - Not yet written. Planned: the LQ residual identity with noise checked
       per element, which covers an element sent as zero.

Review of the repairs after release 4.0
---------------------------------------

Writing back one UPDATE row at a time changed when rows reach memory. A
reviewer who had no part in the repairs read the requirements, the changed
specification and the change itself, and worked the case below through it.
The design already gave the outcome that software needs, and the
specification said otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - W1
     - LB UPDATE with rows 3 and 5 in slots. The last burst of row 3's
       write-back answers SLVERR, and CTRL.ABORT is written five cycles
       after row 3's first write address. The Ordering rule reported the
       failure that came first, which is the abort, so ABORTED would name
       no row while row 3 is left undefined, and the next UPDATE would
       apply its gradient to a broken row.
     - medium
     - A bus error on a row write-back that had started is reported as
       WRITE_ERROR also when an abort came first, in UPDATE and in
       BACKWARD (Loudi-EMB interface specification, UPDATE, BACKWARD
       results and failures, and Ordering).
     - ``update_abort_write_error`` and ``backward_abort_write_error`` on
       both builds, each followed by the recovery that restores the
       reported row and checked against the model.

Review of the UPDATE write-back and the victim report
-----------------------------------------------------

Writing back one UPDATE row at a time cost up to 5.4 times the UPDATE rate
of the tree before it, and a victim write-back could still fail after
another failure of its BACKWARD without a report. The changed specification
and the changed RTL were then reviewed apart from the repair, and rows W4 to
W6 come from those reviews.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 33 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - W2
     - UPDATE of 256 rows at dim 8 on LB, 4 cycles of read latency and
       write responses 3 cycles after the last beat. Each row waited for
       the acknowledgement of the row before it, so UPDATE took 13.45
       cycles per row against 2.5 before, and 50.83 with write responses
       40 cycles after the last beat.
     - medium
     - Up to 8 - H rows, each with its state word, are written back at a
       time, H being the held rows. A failing row that the job does not
       report becomes a held row, and the next UPDATE or BACKWARD that
       reaches its slot reports it (Loudi-EMB interface specification,
       UPDATE, Held rows). The read engine compares the range of a write
       in the cycle the write engine accepts it, so a new write entry no
       longer holds every read for a cycle (Microarchitecture, Read
       engine).
     - ``update_rate`` and ``update_rate_lb`` bounded by the rates before
       the one-row write-back (``make opt-rate`` and CI);
       ``held_rows_update``, ``held_rows_update_reversed``,
       ``held_row_state_word``, ``held_row_backward_evict``,
       ``held_row_rerun_fails``, ``held_row_abort``, ``held_rows_reset``
       and the ``update_write_error_recovery`` cases on both builds.
   * - W3
     - LB BACKWARD whose bag 0 evicts row 0x00 while bag 2's index word
       read fails. Row 0x00's second burst answers SLVERR 300 cycles
       later, after the read error, and the job reported READ_ERROR. The
       recovery then evicted row 0x00 again and its first 64 elements
       carried the gradient twice. A short gradient packet, a failed bag
       check or an abort ahead of the failing burst did the same.
     - high
     - In BACKWARD and UPDATE a failed row or state word write-back is
       reported whatever failure of another kind came first, in both
       builds (Loudi-EMB interface specification, Write bursts and
       BACKWARD results and failures).
     - ``victim_late_error_index_read``,
       ``victim_late_error_short_packet``,
       ``victim_late_error_short_packet_late`` (LB),
       ``victim_late_error_index_range``,
       ``victim_late_error_bag_too_long``, ``victim_late_error_abort``
       (both builds) and ``victim_late_error_gradient_read`` (LQ), each
       followed by the recovery and an exact check of every row.
   * - W4
     - UPDATE leaves row b held and the next UPDATE ends with READ_ERROR
       or ABORTED. Software that looped only while UPDATE ended with
       WRITE_ERROR stopped there, and a GATHER read row b undefined.
       Software that copied its rows before each run restored a broken
       copy of b.
     - medium
     - The recovery runs UPDATE until one completes with OK, from a copy
       of the rows taken before the UPDATE whose write failed, and runs no
       GATHER, SELECT_PACK or MERGE of the table meanwhile (Loudi-EMB
       interface specification, UPDATE, Recovering from a write error).
     - The recovery loop of ``dv/tb/row_recovery.h``, used by every
       held-row and recovery test.
   * - W5
     - UPDATE whose row r fails its write-back and whose status block
       write then fails. The ERR registers show the status block failure
       only, and row r is neither held nor named by any later job.
     - low
     - Stated as a limit (Loudi-EMB interface specification, Status
       block). Keeping the row held until the status block is acknowledged
       would let a job leave eight rows held and close the window.
     - Not tested. Listed in the README's known issues.
   * - W6
     - The held-row table was filled from the write engine's count of
       failed requests, because a request that the engine dropped after
       the stop was acknowledged as failed like a bus error. The count
       held only while write clients 2 and 3 were the only writers and the
       engine selected their units in order.
     - low
     - The write engine marks a dropped request at its acknowledgement
       (``wr_ack_drop``), and a row is held only when its write-back met a
       bus error (Microarchitecture, Optimizer).
     - Bound checkers of the write engine and the optimizer; the held-row
       tests.
