# Slot pipeline test failures

## No report after a gradient read error ahead of the applied bags

Test: `gradient_error_prefetch`, every seed tried (1 to 40). The same hang
shows in `gradient_error_first_last` at seed 13.

Stimulus. BACKWARD on an SGD table of dim 64, sum pooling, ten bags of three
distinct rows each, so no eviction happens. The gradient read client answers
after exactly 60 cycles, takes every request at once and sends the words back
to back. The words of bag 0's gradient carry `rd_rsp_err`. The bench raises
`job_stop` two cycles after the accumulator takes the first word with the
error, as the command processor would after a failure.

Expected. The interface specification, section BACKWARD, gives READ_ERROR
with ITEM 0 for a bus error on bag 0's gradient, and no lookup is applied
after the error. The deduplicator reports COUNT 0 and LOOKUP 0, the
accumulator reports READ_ERROR for bag 0, the read-out stream ends with
`ro_end`, and the UPDATE that follows finds an empty slot buffer. The
microarchitecture, section Job context, asks every unit of the job for
exactly one `done`.

Seen. The accumulator requests the gradients of bags 0 to 3, and the
deduplicator takes the lookups up to the first one of bag 7 and then holds
`lk_ready` low. After the error neither `dd_done` nor `gacc_done` is ever
raised, no `ro_end` is sent and the remaining lookups and the `lk_end` entry
are never taken. The watchdog stops the test after 20,000 cycles without a
handshake. The hang stays when `job_stop` is raised only after the last word
of the failing gradient, and when `job_stop` is never raised and every
gradient word is delivered.

The same hang is seen with the error on bag 0 or bag 1 at dims 8, 16, 64
and 128 when the gradients of several later bags are in flight (latency 60),
and on bag 1 with a latency of 5 at dims 16, 64 and 128. With the error on
bag 3, after bags 0 to 2 have been applied, the job ends as expected. The
error paths in the middle of a job (`gradient_read_error`,
`gradient_error_first_last` at other seeds) pass.

Resolution. The accumulator took a gradient request only while its buffer of
four bags had room, and a bag leaves the buffer only when its last
contribution has been added. After the error no bag starts again, so the
buffer stayed full, the deduplicator's request queue stayed full with it, and
that queue held `lk_ready` low before `lk_end` could be taken. The
accumulator now drains the request queue as soon as a gradient word returns
with an error, `job_stop` or `job_abort` is seen: it takes every queued
request, drops it and issues no further gradient read. Its checker asserts
that the queue is taken in that state. The deduplicator also stops waiting
for room in that queue once it has halted, because a halted job pushes no
request. The test now passes on seeds 1 to 40, as does
`gradient_error_first_last`.
