Design review
=============

The plan was reviewed twice before design work by reviewers who had no part
in it. Each row below
is a fault shown with a concrete case. The fix is now part of the Loudi-EMB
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
       engine to its response, and a row from the optimizer's read to its
       acknowledged write-back. The optimizer never holds one row twice.
       (Microarchitecture, Write engine and hazard table.)
     - Read-engine Murphi model (``model/ldm_rob.m``) and read-engine bench
       (``dv/tb_gather``). Top-level BACKWARD with one thrashed set at dim 8
       and SELECT_PACK at N = 8, 32 and 64: not yet written. Formal property
       on the hazard check: not yet written.
   * - R2
     - The first BACKWARD after power-up reads a tag-store set that was never
       written. A random valid bit evicts a phantom row or adds into stale
       slot data.
     - high
     - Valid, first-touch and pointer bits are reset flops. Only row tags sit
       in RAM, and a tag is used only under its valid bit.
     - Slot-pipeline Murphi model (``model/ldm_slot.m``), which reads an
       unwritten tag as undefined. Top-level BACKWARD as the first job from a
       random initial state and after a mid-job reset: not yet written.
   * - R3
     - LB dim 8, four lanes. Lookup A hits slot s and the next lookup evicts
       A within four cycles. The read-out of s overtakes A's last
       read-modify-write, and row A is updated without that contribution.
     - high
     - The slot interlock blocks read-outs and flushes as well as
       contributions while an earlier read-modify-write of the slot is in
       flight.
     - Slot-pipeline Murphi model (``model/ldm_slot.m``). Top-level case of
       one row repeated 32 times in a bag and across an eviction at dims 8,
       16 and 128: not yet written. Formal slot-overlap property: not yet
       written.
   * - R4
     - Keys alternating between bins 5 and 9. The histogram forwarded only
       from the adjacent increment, and with the registered macro output
       half of the increments were lost.
     - high
     - Each increment forwards from every older increment still between the
       bin's read and its write.
     - Top-k unit test with two and three alternating bins and with all keys
       equal, and the top-level all-equal case: not yet written.
   * - R5
     - The pointer left at way 1 by one round made the next round evict
       another row than the model's oldest-first rule.
     - medium
     - One rule for both: lowest free way on a miss, the pointer's way in a
       full set, pointers cleared by UPDATE (Loudi-EMB interface specification,
       Deduplication).
     - 200-round seeded regression against the model: not yet written.
   * - R6
     - A BACKWARD failing in bag 50 threw away slots that held an earlier
       job's gradients. A SELECT_PACK aborted after its delta pass had
       overwritten the residuals in place, so a rerun counted every delta
       twice.
     - high
     - BACKWARD keeps its slots and reports how far it got. SELECT_PACK reads
       residual-in and writes residual-out, and its packets are numbered so
       that a receiver drops repeats.
     - Top-level bus error and abort in mid-BACKWARD and mid-SELECT_PACK,
       then a continuation or rerun checked against the model: not yet
       written.
   * - R7
     - An LB row of 33 beats in three bursts gets SLVERR on its first burst
       while the next row is half issued. The second row is left torn and
       unreported.
     - high
     - A row and its state word issue as one unit, no row starts after an
       error or abort, the first failing row is reported with a failure
       count, and only that row is undefined.
     - Bus error in the middle of a row write-back on LQ and LB, every other
       row checked: not yet written.
   * - R8
     - A reset with eight reads and two writes outstanding left the memory
       model owing responses, which later landed on reused IDs.
     - high
     - One reset for the engine and its bus partners, as AMBA requires, and
       the testbench resets the bus models with the engine (Loudi-EMB interface
       specification, Clock and reset).
     - Top-level tests (``dv/tb_top``) with reset in mid-GATHER traffic and
       an access in the first cycle after reset. LB ports: not yet written.
   * - R9
     - A failed LB BACKWARD left the rest of its gradients at the
       accelerator, and the next BACKWARD took them as its own. An aborted
       GATHER left a pooled vector without TLAST.
     - high
     - A started vector is finished, with TUSER INVALID on its last beat
       after a failure. Gradient input is flushed after a failed BACKWARD
       (see S4).
     - LB abort and index error in mid-GATHER and mid-BACKWARD, then a clean
       job: not yet written.
   * - R10
     - After a failed last job the Q-channel accepted, and the power-off lost
       the halt, the captured error and the pending interrupt.
     - medium
     - Deny, and keep QACTIVE high, while the ring is halted or an enabled
       interrupt status bit is set.
     - Top-level Q-channel tests (``dv/tb_top``): halted, interrupt pending,
       bursts in flight and during a FENCE wait.
   * - R11
     - 256 rows of 64 elements at 32 bits need 64 KB, and of 128 elements
       128 KB, against a 32 KB slot buffer.
     - high
     - No fix possible within both figures. The 32 KB buffer stays and the
       window is ``min(256, 8192 / P)`` rows, stated as a deviation
       (Loudi-EMB interface specification, Deduplication).
     - Eviction corner case at dim 32 (256 rows) and dim 128 (64 rows): not
       yet written.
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
     - LQ selection-cost sweep (``make cost-lq``), being written. LB sweep:
       not yet written.
   * - R13
     - With two row buffers each row held a buffer for about 66 cycles
       behind 40 cycles of latency, so the read channel was 30% busy on
       32-element rows.
     - medium
     - 512-word row buffers, four to eight rows in flight.
     - UPDATE of 256 slots on LB behind 40 cycles with its read-channel
       occupancy: not yet written.
   * - R14
     - A misaligned 64-element bfloat16 row takes two bursts. With six IDs
       for rows the LB R channel was 77 to 82% busy, short of 85%.
     - medium
     - Reorder slots are shared, so the row client can hold seven or eight.
     - Read-engine Murphi model and bench (``model/ldm_rob.m``,
       ``dv/tb_gather``). LB bandwidth test on aligned and misaligned tables:
       not yet written.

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
     - Not yet written: bus error and abort on an eviction write-back, then a
       continued BACKWARD and an UPDATE against the model. The slot-pipeline
       Murphi model has to take this rule.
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
     - Read-engine Murphi model (``model/ldm_rob.m``), old and new rule, and
       the read-engine bench (``dv/tb_gather``).
   * - S3
     - An LB packet whose largest value is 1e10 needs a scale of 2^27, and
       one of 1e-12 a scale of 2^-47. Neither is an FP16 power of two, and
       an LQ acc near 2^31 needs 2^25.
     - high
     - The exponent is clamped to -24 .. 15 (0 .. 15 in LQ), values saturate
       to +/-127, and the residual is formed from the scale and value
       actually sent, so the error-feedback invariant still holds exactly in
       LQ (Loudi-EMB arithmetic, Quantization).
     - Not yet written: packetizer unit test at both clamps, and LQ rounds
       with residuals near the int32 limits.
   * - S4
     - An LB BACKWARD is aborted after the accelerator has stopped sending.
       The abort waited for the rest of the job's gradient packets and never
       completed.
     - high
     - A failed or aborted BACKWARD drops an incomplete bag and ends without
       waiting for the stream. STATUS.FLUSH (reset 0) is then set and every
       gradient beat is dropped until software writes CTRL.FLUSH_END
       (Loudi-EMB interface specification, Gradient stream flush).
     - Not yet written: LB abort with a silent accelerator, then a clean
       BACKWARD after the flush.
   * - S5
     - Two SELECT_PACK jobs of one round cover two regions of a large table.
       Their packets share (table, round, sequence), so a receiver drops the
       second region's packets as repeats, and the index deltas do not say
       which region they count from.
     - high
     - The header carries the region's first flat index, and a packet's
       identity is (table, round, region, sequence) (Loudi-EMB interface
       specification, Packets).
     - Not yet written: two regions in one round decoded by the model's
       unpacker.
   * - S6
     - Job i fails while entry i + 1 has been read ahead. Software rewrites
       entry i + 1 to continue from the reported bag and resumes, and the
       engine runs the stale copy.
     - high
     - A copy read ahead is discarded when the ring halts and read again
       after the resume (Loudi-EMB interface specification, Command ring).
     - Top-level command tests (``dv/tb_top``): rewrite of a pending entry
       while halted, then resume.
