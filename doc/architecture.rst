Microarchitecture
=================

Loudi-EMB is one synchronous block on one clock (``clk``) with one active-low
asynchronous reset. The build-independent core ``ldm_core`` holds every unit.
The LQ top level ``ldm_lq_top`` adds the reset synchronizer, the APB slave
and the AHB-Lite master. The LB top level ``ldm_lb_top`` adds the AXI4-Lite
slave, the AXI4 master and the pooled-vector stream adapter around the same
core.

The core takes five parameters:

=============== ======================== ========= =========
Parameter       Meaning                  LQ        LB
=============== ======================== ========= =========
``ELEM_FMT``    row element format       0 (int16) 1 (bf16)
``LANES``       pooling lanes            2         4
``BUS_BYTES``   memory port data width   4         8
``BURST_BOUND`` burst boundary in bytes  1024      4096
``WR_BURST``    longest write burst      4         16
=============== ======================== ========= =========

The core derives from ``ELEM_FMT`` the set of jobs the build runs, one bit
per opcode, and passes it to the command processor. Both builds run every
job, so the core builds every unit in both.

Shared constants sit in ``rtl/include``: ``ldm_defs.vh`` (opcodes, status
codes, client numbers, channel widths), ``ldm_desc.vh`` (descriptor word and
field positions) and ``ldm_regs.vh`` (register offsets and fields).

Units
-----

=============================== ================================= ====================================================
Unit                            Module                            Holds
=============================== ================================= ====================================================
Command processor               ``ldm_cmd``                       ring fetch and prefetch, checks, job context, status
                                                                  write, interrupts, abort, FENCE
Index fetcher and deduplicator  ``ldm_idx``                       bag lists, range checks, tag store, eviction, flush
                                                                  order
Row gather master (read engine) ``ldm_gather``                    every read: bursts, reorder buffer, realignment,
                                                                  hazard check
Write engine                    ``ldm_wr``                        every write: bursts, strobes, hazard entries,
                                                                  barriers, error capture
Pooling lanes                   ``ldm_pool``                      sum, mean, weighted sum, per-bag output
Gradient accumulator            ``ldm_gacc``                      expansion, slot buffer, slot interlock, read-out
Optimizer                       ``ldm_opt``                       SGD, Adagrad, inverse square root, LFSR, row and
                                                                  state write-back
Delta and feedback unit         ``ldm_dfb``                       acc, residual-out, first histogram feed, MERGE
                                                                  datapath
Top-k selector                  ``ldm_topk``                      histogram passes, boundary search, emit pass
Quantizer and packetizer        ``ldm_pkt``                       packet buffers, scale, LEB128, CRC-32, residual
                                                                  correction
Upload queue                    ``ldm_upq``                       ring slots, room check, producer index
Downlink decoder                ``ldm_dnl``                       MERGE packet reads, header and CRC checks, LEB128
                                                                  decode, dequantization
Power controller                ``ldm_pwr``                       clock gates, idle detection, Q-channel
Register block                  ``ldm_regs``                      register map, doorbell, interrupt status
LQ bus adapters                 ``ldm_apb_slv``, ``ldm_ahb_mst``  protocol conversion only
LB bus adapters                 ``ldm_axil_slv``, ``ldm_axi_mst`` protocol conversion only
LB stream adapters              ``ldm_axis_out``, ``ldm_axis_in`` stream packets, packet checks, flush
=============================== ================================= ====================================================

A unit that a job does not use keeps its clock gate closed for that job.

Command processor
-----------------

``ldm_cmd`` reads a descriptor and its table descriptor on read client 0,
checks them in the order of the Loudi-EMB interface specification and
broadcasts the job context. While a job runs it may read the next entry ahead
of time. That copy is dropped when the ring halts, because software may
rewrite pending entries while halted, and it is read again after the resume.
The status block is the last write of a job, behind a write barrier. In
SELECT_PACK it follows the acknowledgement of the producer index word, which
carries the barrier. Sharing one barrier between the two would save one write
round trip, a few cycles on AHB, at the price of a status block that cannot
report a failed producer index write, so we do not.

Read engine
-----------

Every client has a request queue. The request path splits a request into
bursts of at most 16 beats that do not cross ``BURST_BOUND``, reserves a
reorder slot for each burst, checks the burst against the hazard vector and
issues it with the slot number as ID. Responses land in the slot by beat
number, so any order and any interleaving between IDs is absorbed. Each
client retires its slots in its own request order through a small queue of
slot numbers, and a realignment shifter turns the bus words into the client's
byte stream.

Slot reservation follows the rule of the read client port: a client takes a
free slot only while the slots still free afterwards cover every other active
client that holds none. Without it, BACKWARD could deadlock during evictions.
The bag-list client holds slots that it cannot retire while a lookup waits,
the optimizer's row client fills its row buffer and then blocks the last slot
with a burst it cannot deliver, and the state-word client that the eviction
waits on never gets a slot.

The AHB-Lite adapter runs one burst at a time in order, so on LQ the reorder
buffer only realigns. On AXI the gather row client can hold seven or eight
slots, which covers a misaligned 64-element bfloat16 row (two bursts of 16
and 1 beats) behind 40 cycles of latency.

Write engine and hazard table
-----------------------------

``ldm_wr`` accepts a request with its data, splits it into bursts with byte
strobes and keeps one hazard entry per accepted request (``LDM_NHAZ`` of
them) until its last response. A request waits for a free entry. A barrier
request is issued only after every earlier write has been acknowledged. A
unit of requests (a row and its state word) is issued whole once its first
burst is out, even after a stop, and a unit not yet started when the stop
arrives never reaches the bus. Its requests are acknowledged with an error,
so that every client treats them as not written, and with a drop flag that
tells them from a bus error. Only the optimizer reads that flag.

A burst is shown on the memory port only once all of its beats are
buffered, so a burst of 16 beats leaves the bus idle for as long as its data
takes to arrive unless other traffic is queued. This showed at the end of
each SELECT_PACK packet, where the corrections and chunks of the closing
packet are the only traffic. The LQ build therefore cuts write bursts at four
beats (``WR_BURST``). AHB-Lite runs every write burst as INCR, so the shorter
bursts cost no data phases. The LB build keeps 16 beats, because AXI pays
per burst.

A failed write is reported by its burst, not by its request. All bursts of a
request carry the entry number as ID and come back in order, so each entry
keeps the address of the first byte of its oldest unanswered burst and steps
it on at every response with the same cut rule that the burst former uses.
No burst record is stored. The first error response of a job captures that
address and the item of that byte, which is the request's item, or for a
client that sets ``wr_req_word_item`` the item plus the 32-bit words between
the request's start and that byte. The delta pass sets it for residual-out,
and the packetizer for each correction run but not for a packet chunk, whose
item stays the region index of the packet's first entry.

The optimizer keeps a row in its entry table from its read until its
write-back is acknowledged, and a read-out of a row that it already keeps
waits, so one row is never taken twice. No other client reads table rows
during BACKWARD or UPDATE, so these rows are checked inside the optimizer and
do not enter the read engine's hazard check. Together these make every read
see every earlier write of the engine, including a row updated by an eviction
and met again a few lookups later.

Deduplicator and slot buffer
----------------------------

The tag store has 4 ways of up to 64 sets. Row tags sit in a small RAM, while
valid bits and the set pointers sit in flops, so reset and
UPDATE clear them in one cycle and no unwritten RAM word is ever used. The
set index is the XOR fold of the row number given in the Loudi-EMB interface
specification, section Deduplication, and
the slot is set x 4 + way.

The lookup pipeline reads a set, compares the four tags and writes the result
two cycles later. A lookup to a set that is still in the pipeline stalls until
the write has landed. A miss in a full set starts an eviction and holds the
lookup until the victim's write-back is acknowledged, because freeing the way
earlier would lose the victim's gradient if that write failed. Lookups behind
it wait in order. This keeps the applied
lookups a prefix of the bag, which the status reports. BACKWARD throughput
under heavy eviction is therefore about one write round trip per eviction in
the worst case, and no throughput target applies to it.

The slot buffer is eight 1024 x 32 two-port macros. Word w sits in bank
``w mod 8`` at address ``w / 8``, so the two or four lanes of one cycle, which
handle consecutive elements, always hit different banks. Each lane performs
one read-modify-write per cycle: read, register the macro output, add (a sum
and a saturation stage in LQ, the three-stage binary32 adder in LB) and
write. The read enables of the lane's banks travel with the read as a one-hot
vector, so the adder starts from one word picked by an AND-OR. A
small table of the slots in flight blocks any access to slot s, contribution
or read-out, while an earlier read-modify-write of s is still in the
pipeline. The interlock covers every stage between a slot's read and its
write, which are the macro output register and every adder stage, so its
distance is one cycle more than the adder depth (``ADD_STAGES``). That is
three cycles in LQ and four in LB. The first group of an operation on slot s
issues only when no group of s has issued in that many cycles before it. The
write stage may meet the next read of the same slot, because that read is of
another word (a slot holds at least two lane groups). The first contribution
after allocation writes instead of adding. Its
write flag is decided at the tag compare and travels with the contribution,
because a first-touch flop read at issue could be cleared by a queued
contribution of the slot's previous row. Read-outs for an eviction or an UPDATE flush
travel in order with the contributions, so a read-out sees every earlier
contribution.

The LB lane (``ldm_gacc_lane_f32``) puts the five-stage ``ldm_fp32_mul``
in front of the three-stage ``ldm_fp32_add``. A mean multiplies by RB[n]
for every n, and a weighted sum by wf, which the issue stage builds from the
int16 weight with a leading-zero count and a shift. A sum passes the
gradient down a five-register delay line instead, so the multiplier stays
still. The lane reads the slot word at its stage 3, so the word leaves the
macro output register in the cycle the product arrives, and the add runs in
stages 5 to 7 with the write in stage 8. The slot is therefore read one
cycle later than in LQ (stage 5 from issue instead of 4), and the
read-out word appears ten cycles after issue instead of eight. The
interlock stays one cycle more than the adder depth (four cycles). Every
slot has at least two lane groups, so a word's next read still comes one
cycle after its write, and throughput stays at one lane group per cycle. A read-out and a
first contribution bypass the adder through a three-register delay line,
because an add of zero would turn -0 into +0 and a NaN into the canonical
one. Only the units that an operation uses load their registers, and a
bound checker (``ldm_gacc_lane_f32_chk``) holds each of them to that.

The window is ``min(256, 8192 / P)`` rows with P the dimension rounded up to
a power of two. It stays at 256 rows up to 32 elements and shrinks to 128 and
64 rows for wider tables. We keep the 32 KB buffer of the requirements and
state the smaller window as a deviation, because 256 rows of 128 elements at
32 bits would need 128 KB.

Optimizer
---------

``ldm_opt`` takes a row's gradient from a slot read-out into its gradient
buffer of 512 words and issues the row read and, for Adagrad, the state word
read two cycles after the read-out starts. The old row values sit in a
separate row-value buffer of 512 elements (256 x 32 in LQ, 128 x 64 in LB).
Both buffers are cut into spans of the dimension rounded up to a power of
two, but never smaller than 64 elements in LQ or 16 in LB, so LQ holds four
to eight rows and LB four to 32. A span is given back once the lanes have
read it. Up to 16 rows in LQ and 32 in LB stay in the entry table from
read-out until their slot is freed. Rows are written back in the order they
entered.

The unit is split into its entry table and spans (``ldm_opt_entries``), the
row and state reads with the row-value buffer (``ldm_opt_fetch``), the
write-back sequencing (``ldm_opt_wb``), the held-row table
(``ldm_opt_held``) and the job state and failure report
(``ldm_opt_report``). After a read error of its own, the optimizer issues no
further read but still writes back every row ahead of the failing one, and
the failing row ends the write-backs. The error is reported only when the
failing row leaves its entry, after every row ahead of it has been
acknowledged, because the stop that follows the report makes the write
engine drop the write-backs it has not issued. A write error, an abort of an
UPDATE or any other stop ends the decisions at once, and a stop or an UPDATE
abort also ends the reads. Rows already decided are then dropped in
``ldm_opt_wb`` without a write request. Their data is discarded and they are
acknowledged as failed, so their slots keep the gradient. An UPDATE abort
that may have dropped rows ahead of a failing read withholds the read error,
and the deduplicator reports the abort.

The read error that is reported is captured when the decision reaches its
row, not when the response arrives. Row and state word responses come back
on separate clients, so a later row's read error can arrive first, and only
the decision sees the rows in entry order. An entry records whether its row
read failed, so the report can name the row client or the state word client.
The decision takes a row only after the last beat of its row read and its
state word have both arrived, so a row whose state word fails first and
whose row read fails later is still reported with the row client.
A write error of a row ahead of the failing one always arrives before the
failing row leaves its entry, so the write engine's capture of its burst is
reported first.

Rows move through the unit as a pipeline, with every stage working on a
different row:

- Read-out and reads. A row is allocated an entry and a span with its first
  gradient group, and its reads leave while the rest of the gradient streams
  in. A read request that finds its queue empty goes to the gather master in
  the same cycle.
- Parameters. SGD needs neither the sum of squares nor the state word, so an
  SGD row enters the parameter pipeline at allocation and its latency (28
  cycles in LB) overlaps the row read. An Adagrad row enters once its sum of
  squares and state word are in.
- Lanes. A row is issued to the lanes once its parameters, its gradient and
  its old row are in, and the next row is chosen in the cycle that issues
  the last group of the current one, so the lanes see no gap between rows.
  The decision may take a row in the cycle of its last read beat.
- Write-back. Up to eight rows (``WINDOW``), each with its state word, are
  written at a time, less one for every held row. A row starts, that is its
  request is shown to the write engine, only while fewer than 8 - H rows
  have started and are not yet fully acknowledged. It starts four cycles
  before its first data word reaches the 16-word data queue, which a delay
  line from its first lane issue tells exactly because the lanes never
  stall. A row started at its decision would hold its place in the window
  through the lanes' latency, and the window would then set the LB rate.
  A row's data is shown to the write engine only once its request is. For
  Adagrad the state request of a row is raised only once the write engine
  has taken the row's first data word, and the next row starts only once
  the engine has taken the state word's data, because the engine chooses
  among its queued requests as their data arrives and could otherwise split
  a row from its state word.
- Stop. After a stop, a write error or an UPDATE abort no further row
  starts. The stop includes an error acknowledged in the current cycle, so
  no row starts behind a failing one, and rows decided but not started are
  dropped as above.
- Acknowledgements. Each write client acknowledges in request order, so a
  queue of entry numbers per client names the entry of every
  acknowledgement. An entry is freed, and its slot with it, in the cycle
  that the last acknowledgement of its row and state word arrives.

For Adagrad the sum of squares is taken while the gradient streams in, and a
fixed pipeline that accepts one row per cycle computes the new state, the
seed lookup and the Newton step before the update is applied element by
element. The LQ per-element
path is one 32 x 16 multiply (two 16 x 16 pieces and an adder level), a
variable shift, the stochastic-rounding compare and a saturating subtract.
The LFSR advances 16 shifts per element, which is a fixed XOR network, and
takes one step per lane per cycle. In LB the same steps use binary32
multiplies (the 24 x 24 significand product from four 16 x 16 pieces) and
the three-stage adder, and the result is rounded to bfloat16.

The LB update lane (``ldm_opt_lane_bf16``) multiplies the slot gradient by
the row's multiplier, subtracts the product from the widened element and
rounds the difference to bfloat16, one element per lane per cycle. The
multiplier is LR for SGD and ``a = mul(LR, rsqrt(v))`` for Adagrad, so both
optimizers use the same lane. The lane computes ``mul(g, m)``, which is the
``mul(LR, g)`` of SGD bit for bit because every NaN is canonical.

``ldm_opt_sumsq_f32`` squares the four elements of a beat and adds lane l of
beat t into partial ``l + 4 (t mod 3)``. The previous add into that partial
was issued three beats earlier, so its sum is either on the adder output
(beats back to back) or in one of the twelve partial registers (beats with
gaps). The first three beats of a row add to +0, and lanes past dim square
+0, which leaves a partial unchanged because a partial is never -0. When the
row's last sum leaves the adder, the twelve partials are copied into a
snapshot, and a partial that the row never reached is copied as +0. The next
row starts at once. Seven adders reduce the snapshot in the order of
Loudi-EMB arithmetic. Three form the six pair sums over two cycles, two form
the three group sums, one adds the first two groups and the last one adds
the third group. Sharing the adders needs rows of two beats or more, which
every dim from 8 up gives, and the bound checker asserts it.

``ldm_opt_param_f32`` registers its row input, then computes the mean, s',
v and a in one pipeline that takes a row in every cycle. The RB lookup is
registered from ``cfg_dim``. ``ldm_opt_rsqrt_f32`` wraps the LQ seed table
and Newton step (``ldm_opt_rsqrt``). Its first stage classifies v,
normalizes a subnormal, makes the exponent even and takes mq. After the
Newton step it packs y1 with the biased exponent ``126 - E/2``, one less
when ``y1[15]`` is clear. Over all mq, y1 lies between 32,767 and 65,511, so
no wider normalization is needed and the result is always a normal number.
The special values (NaN or negative, zero of either sign, +inf) bypass the
Newton step with a fixed result. The 38-bit sum field that the entry table
keeps for LQ carries the binary32 sum in its low word in LB.

Every constant the optimizer needs is a table: RD and RB by dimension and the
48-entry inverse square root seed. Loudi-EMB arithmetic defines each by a
formula, and the RTL tables may be generated from it.

Held rows
~~~~~~~~~

With several rows in flight, one job can leave more than one row
undefined. The job reports the write engine's first capture, and every other
row or state word whose write-back met a bus error becomes a held row. The
held-row table keeps eight entries (``NHELD``), each with a valid bit, the
slot (the read-out's ``ro_slot``), the row and whether only the state word
had failed. It survives from job to job and only reset clears it.

A row enters the table in the cycle that it leaves its entry, when its row
or state word was acknowledged with an error and without the drop flag,
unless the write engine's capture (``wr_err_tag``, client 2 or 3) names it.
That row is the one the job reports. The engine registers its capture with
the failing response, which comes no later than the request's
acknowledgement, so the capture is in place when the row leaves. A request
that the engine dropped after the stop never reached memory, so its row
keeps its slot and gradient and is not held. No later read-out of the same
job can meet a row entered during it, because UPDATE visits every slot once
and BACKWARD applies no lookup after a write error.

A read-out whose slot and row are in the table takes an entry without reads
and is never decided for a write. It cuts the write-backs as a failed read
does: reads stop for later rows, rows ahead are still written back, and its
slot and every later one stay occupied. When it leaves its entry the
optimizer reports WRITE_ERROR with the row as ITEM, client 2, or 3 when only
the state word had failed, and the start address of that request, and the
table entry is cleared in the cycle that the report rises. No report is
raised, and the row stays held, when a write-back of the same job has met
a bus error or an UPDATE abort came. Of a held row and a failed read the first
in entry order is reported, and neither takes an LFSR step.

A job starts at most 8 - H rows at once and one failing row is always the
reported one, so it adds at most 7 - H held rows and the table never holds
more than seven. The window therefore never closes.

Rates
~~~~~

On LQ the single AHB carries four read and four write data phases per row at
dim 8, plus two for the state word, so the bus sets the rate. ``make
opt-rate`` (test ``update_rate``, zero-wait memory, 256 rows per point,
cycles from the doorbell to the status block) measures:

========= ========= ============== =====================
Dimension Optimizer Cycles per row AHB data-phase cycles
========= ========= ============== =====================
8         SGD       8.36           97.3%
8         Adagrad   10.39          97.6%
128       SGD       129.45         99.3%
128       Adagrad   131.45         99.3%
========= ========= ============== =====================

The figures include each job's descriptor fetches and status write.

LB moves a dim-8 row in two read and two write beats on separate channels.
``make opt-rate`` runs the LB test ``update_rate_lb`` after the LQ one, with
3 cycles of write latency and 40 and then 4 cycles of read latency, and
measures:

========= ========= ================== ============== ================== ==============
Dimension Optimizer Cycles per row, 40 R busy, 40      Cycles per row, 4  R busy, 4
========= ========= ================== ============== ================== ==============
8         SGD       6.5                32%            2.5                83%
8         Adagrad   12.4               25%            6.6                47%
128       SGD       36.1               89%            34.4               94%
128       Adagrad   40.1               83%            38.0               88%
========= ========= ================== ============== ================== ==============

At dim 128 the R channel sets the rate, and the rest is each job's start and
drain, because the lanes take a row only after its last read beat. At dim 8
behind 40 cycles every row keeps its entry through the read latency, and the
32 entries set the rate. At dim 8 behind 4 cycles the R channel sets the SGD
rate as well, at two beats per row. The read engine issues one read request
of a client every two cycles, because a new head waits a cycle for its
hazard compare, and the write-engine entry that each row's write-back
adds costs no cycle, because the write engine announces it.

Delta, selection and packets
----------------------------

The region start (row and element of FIRST) comes from a restoring division
by dim, one quotient bit per cycle for 23 cycles at job start, and counters
follow the region from there. The delta pass streams current rows, snapshot
rows and residual-in words on three read clients, forms acc, writes it to
residual-out and hands its key to the first histogram pass.

The histogram is 256 bins in a two-port RAM, one bank per element of a beat,
summed when the pass ends. An increment forwards from every older increment
that is still between the bin's read and its write, because the registered
macro output makes that window several cycles long. A valid flag per bin
clears the histogram in one cycle. Sixteen group counters in flops, each the
sum of 16 bins, let the boundary search find the group first and then read
only its 16 bins, a few tens of cycles in all. A pass is skipped when the
whole boundary bin is taken. The next pass's reads do not depend on the
boundary and are issued before the search ends, which matters on small
regions behind 40 cycles of latency.

The emit pass compares each key with the final prefix and counts ties against
the number still needed, so the lowest indices win. When the key stream ends
inside the emit pass, the delta unit has failed, and the selector holds its
end entry until the stop arrives. The packetizer then drops the packet it is
filling instead of closing it short, because a short packet would take the
sequence number of the full one that a rerun sends. Selected entries (20-bit
region index and 32-bit acc) fill one of two packet buffers of 512 entries
while the other is closed and written. The close computes the scale from the
largest key of the packet, then a serializer reads the buffer once, emits the
LEB128 delta and value of each entry through a byte packer, computes the
CRC-32 at bus width and writes the residual corrections. Corrections of
adjacent indices share one request of up to 16 words. Corrections further
apart are not merged, because AHB-Lite has no write strobes and one burst
would rewrite the words between them. The packetizer keeps up to 14 write
requests unacknowledged, enough to cover the write engine's round trip at one
request a cycle, because the corrections of scattered elements are single
words. ``ldm_upq`` keeps the slot address as a running sum, checks room
against UPQ_CONS, advances UPQ_PROD after each packet's acknowledgements and
writes the producer index at the end.

The CRC-32 unit ``ldm_crc32`` takes one bus word a cycle with the count of its
valid low bytes (1 to the bus width in bytes), in the byte order of the packet
in memory. It XORs the running remainder into the first four bytes of the
word, moves the valid bytes to the top of the word behind zero bytes and
applies one XOR matrix of the whole word. Zero bytes leave a zero remainder
unchanged, so every byte count takes the same logic depth, and a word of fewer
than four bytes adds the remainder bytes that it does not reach, shifted down.
The matrix is computed at elaboration from the polynomial. The framer feeds
each full word as it is pushed and the partial last word as the packet
closes, and forms the tail (CRC and zero padding) from the registered result
one cycle later, so the tail costs one cycle more per packet. A receiver
checking at one word a cycle can use the same unit.

In LB a beat of the 64-bit bus holds four row elements and two residual
words, so the delta pass runs two key lanes and each row stream regroups a
four-element word into two groups. The binary32 lane subtracts the widened
snapshot element from the widened current element in one adder and adds the
residual in a second, with the residual delayed to meet the difference. Its
last stage clears the sign bit for the key, zeroes the key of a NaN and flags
the NaN for the count. In the later passes the lane feeds -0 and +0 to the
first adder, so the second one returns the residual-out word unchanged and
every pass takes the same seven cycles.

The LB quantizer takes the scale exponent from the packet's largest key by a
compare on its fraction field and a clamp to -24 .. 15, and forms the FP16
scale bits from that. Its first stage shifts the significand right by
``150 + x - E`` (E the biased exponent field), rounds half to even, clamps
to 127 and builds ``val * 2^x`` as a binary32 from the leading one of the
7-bit magnitude, which is exact. A raw value goes through the shared bfloat16
rounder instead. The residual comes from a shared binary32 adder as
``sub(acc, sent)``, so it always uses the value that the packet carries. The
serializer carries its slot records beside the quantizer for as many stages,
and the scale exponent in them is six bits wide in LB and four in LQ.

====================== ===== ======= ==========================================
Module                 Build Latency Stages
====================== ===== ======= ==========================================
``ldm_dfb_lane_i16``   LQ    2       saturated sum, magnitude
``ldm_dfb_lane_f32``   LB    7       difference (3), sum with residual (3), key
``ldm_pkt_quant_i16``  LQ    3       shift and rounding bit, clamp, residual
``ldm_pkt_quant_bf16`` LB    4       value and value sent, residual (3)
====================== ===== ======= ==========================================

Downlink merge
--------------

The server answers each round with a sparse global update of a table region,
sent in the uplink's packet format. Software places the round's packets in
memory and queues a MERGE job (opcode 6) after the round's SELECT_PACK, with
no training job between the two. MERGE reads the region of the snapshot that
the table descriptor names (SNAP) and writes the new global model over the
same region of the table and of a second array, SNAP_OUT, which has the
table's stride. An element that an entry names becomes the snapshot element
plus g, the entry's dequantized value. Every other element of the region is
copied from the snapshot bit for bit. After a MERGE the table equals the new
snapshot over the region, and the next SELECT_PACK sees only new local
changes and the residual.

The snapshot is never written. Software points SNAP at SNAP_OUT once every
region of the table has merged, as it swaps the residual arrays, and merges a
region that the round leaves unchanged with no packets, which copies it. The
descriptor, the checks, the reason codes and the failures are given in the
Loudi-EMB interface specification, section MERGE, and the arithmetic in
Loudi-EMB arithmetic, section Downlink merge.

Passes
~~~~~~

MERGE reads the packet array twice, because a packet array of up to 2^20
packets cannot be held on chip.

- Check pass. ``ldm_dnl`` reads every slot once at bus rate and checks the
  header and the CRC-32 without decoding any entry. The first packet that
  fails ends the job with BAD_PACKET, and the job has then written nothing
  but its status block. A packet corrupted on the link never reaches the
  table.
- Merge pass. ``ldm_dnl`` pulses ``ent_start``, reads the packets again,
  decodes one entry a cycle and passes each entry to ``ldm_dfb`` as a region
  index and g. ``ldm_dfb`` starts its snapshot reads on ``ent_start``, so the
  check pass leaves the snapshot client idle. Once the CRC has held, only a
  fault of the server can fail the structure checks of this pass, and the
  region of the table and of SNAP_OUT is then undefined.

Each pass reads the first ``min(PKT_STRIDE, 1048)`` bytes of every slot in
requests of 256 bytes, so the requests never wait on the packet's LENGTH
and run ahead of the data. A slot stride close to the packet size keeps the
reads of slot padding small. In the merge pass the decoder keeps at most
512 bytes of packet reads in flight. Reads held behind a slow decoder would
otherwise take the reorder slots, and the snapshot reads would be left with
the one slot that the read engine keeps for an idle client.

Downlink decoder
~~~~~~~~~~~~~~~~

``ldm_dnl`` is read client 9 and is split into four modules.

=================== ==========================================================
Module              Contents
=================== ==========================================================
``ldm_dnl``         slot requests, response position, failure order, report,
                    entry queue (8 entries)
``ldm_dnl_header``  header capture and field checks, CRC, check-pass verdict
``ldm_dnl_decode``  payload byte window and LEB128 decoder
``ldm_dnl_dequant`` dequantization to g, four stages
=================== ==========================================================

The response side tracks the slot, the byte offset and the start address of
the request that each word belongs to, so no queue of request records is
needed. The check pass holds ``pk_rsp_ready`` high and takes a word every
cycle. The header is captured from the first five words (LQ) or three words
(LB) and checked the cycle after the word that holds byte 16. The verdict of
a packet is taken one cycle after the last word of its slot: a bus error on
any word of the slot first, then the first failing header field, then the
CRC. Waiting for the slot's end keeps that order exact, because the words of
one slot can fail after its header has been checked.

In the merge pass the payload words enter a byte window of 16 bytes (LQ) or
32 bytes (LB), and a four-deep queue carries each packet's header fields to
the decoder. The decoder looks at five bytes, which hold the longest entry
(a three-byte delta and a two-byte value), and decodes one entry a cycle. It
loses one cycle at each packet boundary while it loads the next packet's
fields. The next stages form the region index and check ORDER, then RANGE
and the payload end. The dequantizer then takes four stages (sign, magnitude
and scale fields, the 8 x 11 product, the shift in LQ or the normalization in
LB, and round-half-even with the sign in LQ or the binary32 assembly in LB).
An entry reaches ``ent_valid`` seven cycles after it is decoded.

The merge pass checks the header fields again, but not the CRC, so that a
packet changed in memory between the passes fails with its header reason
instead of sending the decoder past the payload. Every length, count and
index that the decoder follows is bounded by the header or by the slot, so
no input can hang it. A stop or an abort withdraws an offered entry, drains
the reads in flight and ends the unit. The entry path is empty at the start
of every MERGE.

CRC check
~~~~~~~~~

``ldm_dnl`` has its own instance of ``ldm_crc32``, the bus-width CRC unit
of the packetizer (see Delta, selection and packets). The unit takes one word
a cycle with the count of its valid low bytes and restarts on ``start``. The
decoder feeds the header, the payload and the four stored CRC bytes, and
compares ``crc_state`` with the fixed residue 0xDEBB20E3 that every packet
with a correct CRC leaves (``crc_value`` is then 0x2144DF1C). This needs
neither the stored CRC picked out of the word stream, where it can straddle
two words, nor a word cut at the end of the payload, and the check keeps
bus rate.

Merge datapath
~~~~~~~~~~~~~~

The merge is a submodule of ``ldm_dfb``, ``ldm_dfb_merge``. ``ldm_dfb``
keeps the divider that finds the first row and element of the region for
SELECT_PACK and hands its result to the submodule, and it shares the
snapshot client (read client 7) between the delta pass and the merge.

The submodule works request by request, and each request is read from the
snapshot once and written once to the table (write client 7) and once to
SNAP_OUT (write client 8), with the same offset and length. The read engine
returns the words packed from the request's first byte, which is the packing
that the write clients take, so the merged words go out unchanged. We cut
the region in one of two ways:

- With STRIDE equal to 2 x dim the region is one run of bytes, cut into
  requests of 128 elements (256 bytes) from its first element, so a request
  can span rows. At dim 8 a request is 32 LB words where a row part was 2,
  which keeps the read engine's reorder slots full behind a long latency.
- With any other STRIDE each request is the part of one row in the region,
  from element e0 (FIRST mod dim in the first row, else 0) to e1 (the
  region's last element in the last row, else dim - 1).

The compare of STRIDE with 2 x dim is made once, when the start search ends,
into the flop ``packed_rows``. Three copies of a small walker
(``ldm_dfb_merge_walk``) step through the requests for the reads, the
response words and the write requests, so no request record is queued
between them. Only the write copy keeps the row and element of each
request's first element. A packed request moves the element on by up to
128, and the row catches up by one dim a cycle (at most 17 cycles), well
before the next write request, which follows at least 32 words later. The
checker asserts that the row has settled at every write request.

A write request carries as ITEM the row of its first byte, with that byte's
element within the row and dim (``wr_req_row_elem``, ``wr_req_row_dim``).
The write engine keeps both in the request's entry. A failing burst at byte
offset o from the request's start lies in row ITEM + floor((element + o / 2)
/ dim), and the engine finds the quotient (below 48) by a six-step restoring
division from flops in the cycle after the response, so ``wr_err_valid``
rises one cycle later for these two clients than for the others. For a
padded stride the quotient is always zero. A write client that leaves dim
at zero keeps its fixed or per-word ITEM.

Snapshot reads are issued while fewer than 8 (LQ) or 32 (LB) words wait, and
the wait queue has the same depth. Entries enter a two-entry queue, so
``ent_ready`` comes from flops. One merge register takes at most one entry a
cycle, and a word of the row part leaves for the lanes when the head entry
lies past it or the entries have ended. A dense region therefore moves at
the decoder's rate of one entry a cycle and a sparse one at the bus rate.

=========================== ===== ====== =============================================
Lane                        Build Stages Operation
=========================== ===== ====== =============================================
``ldm_dfb_merge_lane_i16``  LQ    1      ``sat16(snapshot + g)``
``ldm_dfb_merge_lane_bf16`` LB    4      ``ldm_fp32_add`` (3), ``ldm_bf16_round``
=========================== ===== ====== =============================================

There is a lane per element of the bus word (two in LQ, four in LB). An
element that no entry names bypasses the adder through a delay line of the
same length, because an add of +0 would turn -0 into +0 and a NaN into the
canonical one.

The merged words go into a buffer of one request (64 x 33 bits in LQ, 32 x
65 bits in LB) with one write pointer and a read pointer for each of the two
write clients. Both write requests go out when the request's first word
enters the lanes, and only after both requests of the previous one were
accepted. The write engine takes one whole request from one client before it
serves another, and its round robin alternates the table and SNAP_OUT
copies, so one copy never lags the other by more than a request and one
request of buffer cannot deadlock. A change of the write engine's arbitration must
revisit this. After a stop, words still owed to accepted write requests are
sent as zeros, because the write engine waits for them.

============== ========= ======================================= ===========
Client         Direction Carries                                 Unit
============== ========= ======================================= ===========
read 9         read      packet slots, both passes               ``ldm_dnl``
read 7         read      snapshot requests (shared with the      ``ldm_dfb``
                         delta pass)
write 7        write     the region's table requests             ``ldm_dfb``
write 8        write     the region's SNAP_OUT requests          ``ldm_dfb``
============== ========= ======================================= ===========

Failures and reruns
~~~~~~~~~~~~~~~~~~~

The command processor checks the descriptor as the interface specification
gives it, and the job's units are ``ldm_dnl`` and ``ldm_dfb``. Any bus error,
and a decoder that ends with a failure, raise ``job_stop`` for both, so
``ldm_dfb`` stops when the decoder finds a bad packet. The job ends when both
units have reported done, and the report takes the first failure. COUNT comes
from the decoder's count of entries. A failed write is reported by the write
engine's own capture, which shows before the merge datapath can drain, so
the datapath only stops on a failed acknowledgement and reports snapshot
read errors alone. The delta pass of SELECT_PACK treats its residual-out
writes the same way.

MERGE changes none of its inputs. A failed, aborted or reset MERGE is cured
by running it again from the same descriptor, and there is no field to
continue a MERGE part way. The job does not say which rows were written,
because the responses of the two write clients return in any order.

Clock gate and quiescence
~~~~~~~~~~~~~~~~~~~~~~~~~

``ldm_dnl`` has a clock gate of its own, open while the unit is busy or a
MERGE is live. MERGE also uses the delta unit and leaves the gates of the
selector, the packetizer and the upload queue closed. ``ldm_dnl`` holds only
the running job's data. Its busy flag joins the Q-channel's busy conditions
beside the other units', so that a request is denied while any of its reads
is still in flight, even though a running job already makes the Q-channel
deny.

MERGE keeps nothing on chip between jobs. Its inputs stay in memory
unchanged, the packets are read again rather than kept, and the new model
goes straight to memory. The quiescence rules and the idle target are
unchanged.

Cost
~~~~

A MERGE must take at most 1.1 x the memory beats of its two passes + 500
cycles, with read and write beats added in LB, for N from 1 to 2^20, from one
entry to an entry for every element, with INT8 and raw packets, under the
memory settings of the SELECT_PACK cost sweeps. The check pass takes one bus
word a cycle, and the decoder at least one entry a cycle.

Dense one-byte deltas with INT8 values take two packet bytes per element and
cost these beats per element:

============================= ==== ====
Traffic                       LQ   LB
============================= ==== ====
Packets, check pass           0.5  0.25
Packets, merge pass           0.5  0.25
Snapshot rows                 0.5  0.25
Table rows                    0.5  0.25
SNAP_OUT rows                 0.5  0.25
Headers and CRCs, both passes 0.02 0.01
Total                         2.52 1.26
============================= ==== ====

In LQ every beat uses the one AHB. The merge pass moves two beats per
element, which leaves the decoder two cycles for each entry. In LB reads and
writes use separate channels, and the merge pass needs only half a cycle per
element on each, which makes the decoder set its rate. At one entry a cycle
both builds meet the target with about 10% to spare, and the decoder must
not fall below that rate.

Clipping and noise (planned)
----------------------------

The CLIP and NOISE options of SELECT_PACK are specified but not yet built,
and the engine refuses both bits. This section is the plan that the RTL will
follow. Three units are added: ``ldm_clip`` inside ``ldm_dfb`` on the delta
pass path, ``ldm_noise`` at the element input of ``ldm_topk``, and
``ldm_aes`` inside ``ldm_noise``. With both options clear, elements pass
``ldm_clip`` and ``ldm_noise`` unchanged and with no added latency, so
SELECT_PACK keeps its cycles.

Row clipping
~~~~~~~~~~~~

``ldm_clip`` takes acc from the lanes at the delta pass rate, one element a
cycle in LQ and two in LB, and sends a to the residual-out writer and the
first histogram pass. Each element is written into a row FIFO while the
row's sum of squares is taken. When the row's last element is in, the sum
goes through the comparison with C^2, the normalization, one more instance
of ``ldm_opt_rsqrt``, the product ``C * y1`` and the bias, and the row's
factor joins a small factor FIFO. The row then leaves the row FIFO through
the scaling multiplier, which takes the factor at the row's first element.
An unclipped row leaves with its factor marked as one, unchanged.

- LQ squares each acc with four 16 x 16 pieces and adds it to a 70-bit sum,
  one element a cycle. The scaling takes ``|acc| * M`` as two 16 x 16
  pieces, shifts and restores the sign.
- LB squares the two significands of a beat and adds them into six partial
  sums in the wide format, on two three-stage adders with upward rounding
  and a 10-bit exponent. These cannot be the shared binary32 adders, which
  round to nearest and overflow. Three more adders reduce the partials as
  the optimizer's sum of squares does. A row flag records an infinity, and
  NaN elements add nothing. The scaling multiplies each 24-bit significand
  by M and rounds the 40-bit product toward zero, subnormals included.

The row FIFO must hold the row being summed and every row behind it until
its factor is ready, so that the delta pass never waits. With L cycles from
a row's last element to its factor (about 20 in LQ and 40 in LB) and r
elements a cycle, it holds ``dim + r * L`` elements at least, 148 in LQ and
208 in LB at dim 128 and fewer at small dims. The FIFO is 256 elements in
both builds (256 x 32 bits in LQ, 128 x 64 in LB, behind the RAM wrapper),
and the factor FIFO holds 16 rows, enough for dim 8 at r times L elements.
The rsqrt latency is thus hidden between rows. The delta pass ends about one
row and L cycles later than without CLIP, which the fixed part of the
selection cost allowance absorbs.

Noise unit
~~~~~~~~~~

``ldm_noise`` sits on the element input of ``ldm_topk``, so every pass goes
through it: the delta pass's feed from ``ldm_dfb`` and the residual-out reads
of the later histogram passes and of the emit pass. It takes one element a
cycle in LQ and two in LB, the rate of residual words on each bus.

- At job start the noise block client (read client 10) reads the block into
  the key register, the nonce register and the alias table. The key is the
  first 16 bytes, so ``ldm_aes`` expands it while the table loads.
- The alias table is 128 x 64 bits behind the RAM wrapper, one copy for each
  sample taken per cycle, so one copy in LQ and two in LB. The load writes
  every copy.
- A pair counter starts at ``FIRST >> 1`` for each pass and sends counter
  blocks to ``ldm_aes`` ahead of the elements. A sample FIFO of 32 samples
  covers the AES latency, and the first blocks of the next pass are issued
  during the boundary search, so no pass waits for the pipeline to fill. The
  unused half of a block at an odd region start or end is dropped. ``flush`` clears
  the pipeline when a pass is cut short.
- Each sample reads ``W_e`` from its table copy, compares u with ``T_e`` and
  forms z. The element's a is put on the grid, z is added, and y and its key
  go to ``ldm_topk``, a few cycles behind the input.
- A selected entry carries a and z (8 bits) into the packet buffer, which
  grows by 8 bits an entry. The packetizer forms n, y and the grid value
  again from them and G, so the value, the scale and the correction use the
  same y.

``ldm_noise`` and ``ldm_aes`` share a clock gate of their own, which opens
only in a SELECT_PACK with NOISE set. They keep nothing on chip between jobs,
so the quiescence rules and the idle target are unchanged.

AES-128 unit
~~~~~~~~~~~~

``ldm_aes`` is built and has its own unit bench, and nothing instantiates it
yet. It is AES-128 encryption only. The key is taken in the cycle of
``key_load``, and the ten round keys are expanded one a cycle into an
eleven-slot register file that shifts down, so the newest key is always in
the top slot and the expansion needs no mux over the file. ``key_ready``
rises 11 cycles after the ``key_load`` cycle. Each pipeline stage holds one
round circuit (SubBytes from a constant S-box table, ShiftRows, MixColumns
and the round key), and the last round skips MixColumns.

- LB (``BLOCK_CYCLES = 1``): ten stages in a row, one block accepted every
  cycle, 164 S-boxes with the key expansion.
- LQ (``BLOCK_CYCLES = 2``): five stages, each applying two rounds to its
  block on two cycles, with the round key chosen by a phase counter of which
  every stage keeps its own copy to avoid one flop driving 600 loads. A
  block is accepted every second cycle, with 84 S-boxes.

The latency is 10 cycles in both builds and is not part of the contract.
Blocks move in lockstep, so they leave in acceptance order, and a held
output stalls the whole pipeline, so nothing is dropped. The stall makes
``in_ready`` depend on ``out_ready`` in the same cycle, so the caller must
not derive ``out_ready`` from ``in_ready``.

The contract at the edges:

- ``in_ready`` is low while ``key_ready`` is low and in the cycle of a
  ``key_load`` or a ``flush``, so every block is encrypted under complete
  round keys.
- ``key_load`` is allowed only with no block in flight or held. A
  ``key_load`` during an expansion restarts it.
- ``flush`` drops every block in flight and the held output at the end of
  its cycle. A block taken on the output in the flush cycle itself is
  delivered. The round keys and an expansion in progress are kept.

The masking feature will take its keystream from the same module.

LB bus adapters
---------------

The LB build talks to the bus through ``ldm_axi_mst`` and ``ldm_axil_slv``.
Both only convert the protocol: the engines already split, order and limit
their requests as the bus requires.

AXI4 master
~~~~~~~~~~~

``ldm_axi_mst`` places a two-entry register slice (``ldm_skid_buffer``) on
each of its five channels. A slice drives ready, valid and data from flops
and passes a beat every cycle while both sides are willing, so no path runs
from a bus input to a bus output and the read data channel keeps its full
rate. Its ready is low during reset, so no channel takes or presents a beat
then. Each slice adds one cycle, which makes a read two cycles longer than
the memory's own latency.

The memory port maps to AXI4 field by field. ARID is the reorder slot and
AWID the write engine's hazard entry, the 4-bit ``len`` is widened to ARLEN
and AWLEN, and the other address fields are the constants of the interface
specification. Read beats carry RID into ``mem_r_id``, so beats of different
bursts may arrive in any order and interleave. A response other than OKAY
becomes ``mem_r_err`` on that beat or ``mem_b_err`` on that response. The
write address and write data slices are independent, so a data beat that
the write engine presents first also reaches the bus first, and neither
valid waits for the other channel's ready.

The adapter holds no limit of its own. The read engine keeps at most eight
bursts in flight with distinct IDs, and both engines split at
``BURST_BOUND`` (4096 in LB), so no burst crosses 4 KB. The bound checker
asserts both, and it also checks WLAST against AWLEN in address order and
RLAST against ARLEN per ID.

``bus_busy`` is high while the memory port presents a request, while any
slice holds a beat and while a burst is outstanding on the bus. Two counters
track the bursts: reads (0 to 8) and writes (up to 127, because one hazard
entry can have several bursts in flight under one AWID). The adapter's gated
clock therefore stops only when nothing is owed in either direction.

AXI4-Lite slave
~~~~~~~~~~~~~~~

``ldm_axil_slv`` holds the write address, the write data and the read
address in registers from their handshake until their response has been
taken. Each ready is a flop that is low during reset and while its channel
holds a transfer, which gives exactly one outstanding write and one
outstanding read.

Once both halves of the write are held, the write is passed to the register
port as one ``rg_valid`` pulse, and a held read is passed the same way. The
register port takes one access at a time, and a waiting write goes ahead of
a waiting read, so a write that becomes whole in the cycle a read is taken
takes effect first. ``rg_done`` loads BRESP, or RDATA and RRESP, with SLVERR
where ``rg_err`` is set. BVALID rises four cycles after the later of the two
write handshakes, and RVALID four cycles after the read handshake, when the
register port is free.

AXI4-Lite has no select to follow, so ``rg_sel`` is high from the cycle of
``rg_valid`` through the cycle of ``rg_done``. The register block's clock
gate is open for exactly those cycles.

LB streams
----------

In LB the pooling unit reads each finished bag out of its four lanes one
beat at a time, all lanes at one address, so a beat holds elements 4a to
4a + 3. ``ldm_pool_vec`` multiplies by RB[n] for the mean (four
``ldm_fp32_mul``, or a delay line of the same length for the other modes),
zeroes the elements past dim and queues the beat with its bag number and
last flag in an 8-entry queue. The lane pipeline is longer than in LQ, so a
bag's record follows its last element for ``LDM_POOL_BF16_LAT`` + 1 cycles
before the read-out may take it, and rows of 8 elements get one idle cycle
after each row at the intake.

``ldm_axis_out`` sits in the top level on the pooling clock. It has an
output register and one skid register, so the core sees a ready from a flop
and the receiver's TREADY reaches no core logic. It counts the beats of the
open packet, drives TKEEP from dim and zeroes the bytes it drops. The core's
port has these signals:

============== ========= ===================================================
Signal         Direction Meaning
============== ========= ===================================================
``vec_valid``  core out  a beat, four binary32 elements, with ``vec_last``
                         and ``vec_bag``
``vec_ready``  core in   the port takes the beat
``vec_dim``    core out  dim of the running or last GATHER
``vec_cut``    core out  a failed or aborted GATHER has ended
``vec_busy``   core in   the port holds a beat or owes one, which keeps the
                         pooling clock on and the Q-channel denying
``vec_owed``   core in   a cut packet is not yet delivered
``clk_vec``    core out  the pooling unit's gated clock
============== ========= ===================================================

A successful GATHER ends when the read-out is idle, its queue is empty and
the port holds nothing. A GATHER that has failed or is being aborted
(``job_abort``, the command processor's ``job_failed`` or the unit's own
stop) keeps sending until the port first refuses a beat. From then on the
read-out drops every finished bag and gives its buffer back, so the intake
can finish without the receiver. The unit then ends without waiting for the
queue or the port, clears the queue and pulses ``vec_cut``. COUNT counts the
packets whose last beat reached the port, because the port delivers every
beat it holds. On ``vec_cut`` the port finishes an open packet with zero data
and INVALID on its last beat, and ``vec_owed`` makes the command processor
fail the next GATHER with STREAM_ERROR until that packet has gone.

The adapter cannot withdraw a beat once TVALID is high, as AXI4-Stream
requires, so the cut packet is the one whose first beats had reached the
port, and a packet whose last beat had reached it is delivered whole and
counted.

``ldm_axis_in`` sits in the top level on the accumulator's clock. It holds
no gradient of its own. It checks TLAST against ``ceil(dim / 4)`` and passes
each beat with its bag number and last flag through a two-entry register
slice (``ldm_skid_buffer``) to the core, so the core sees a valid from a
flop. It keeps dim and B from the job's start and takes beats only for bags
below B and only while the slice has room. A malformed packet pulses
``stream_err`` with its bag, and the adapter takes nothing more of that job.
The malformed beat is passed on without its last flag, so its bag never
closes in the core, and TLAST reaches only the slice's data. The command
processor turns the pulse into STREAM_ERROR with ITEM = b and stops the job.

``S_AXIS_TREADY`` is a flop, so no path runs from the core's stop to the
port. Its input is the intake of the next cycle, computed from the next job
state (the bag count after this cycle's beat, a malformed beat, ``gs_go``
and ``gs_stop``) and from the slice's next room, which is the input of the
slice's own ready flop, or ``flush`` (STATUS.FLUSH). An internal flop
``intake`` holds the same intake on the accumulator's clock and marks the
beats that belong to the job. So the port is low in the cycle after the last
owed beat or a malformed one, and the stream rate is that of a combinational
ready. The stop reaches the flop one cycle late, and a beat taken in the
cycle of ``gs_stop`` is dropped without being counted. The same holds for
the flush, which raises TREADY in the cycle after STATUS.FLUSH is set and
lowers it in the cycle after the flag is cleared. Beats taken while
``intake`` is low are dropped.

The TREADY flop alone runs on the free-running clock, because the flush
must move it while the accumulator's clock is stopped. That clock stops
only when the adapter owes nothing, and then the next intake is low, so the
two flops never disagree. Dropping beats needs no other clock.

In the core, ``ldm_gacc_stream`` takes the place of the memory fetch of LQ
and fills the accumulator's bag buffer, the only copy of the gradients on
chip. It matches the packets against the gradient requests of the
deduplicator, which name only bags with a lookup to apply. A packet of the
oldest waiting bag is kept, and a packet of an earlier bag (an empty bag, or
a bag continued past its last lookup) is dropped. Once no request can follow, every further
packet is dropped until the adapter has taken bag B - 1. The accumulator
ends a BACKWARD only when the adapter holds and owes nothing, so every
packet of a successful job has been taken. A BACKWARD with START = B owes
no packet, and ``gs_done`` is high from ``gs_go`` on.

An abort, a bus error or a malformed packet stops the adapter at once,
without waiting for gradient beats. A failure found by another
unit, such as an index out of range, stops it once the accumulator has
issued the job's end marker, because the bags requested before the failing
one must still arrive to be applied. After the stop the accumulator keeps
taking and dropping beats until the job ends, so the slice is empty when
the job ends, while STATUS.FLUSH is set and when the next BACKWARD starts.
If an abort cut the stream before the packet of bag B - 1 arrived, the
accumulator reports the abort, so the job fails and the rest of its packets
are flushed even when its last lookup had been applied.

Every failed BACKWARD sets STATUS.FLUSH as it ends. A CTRL.FLUSH_END write
in the cycle that sets the flag is lost, because the set takes priority, so
the failed job's remaining packets are never taken by the next BACKWARD.

============== ========= ===================================================
Signal         Direction Meaning
============== ========= ===================================================
``gs_go``      core out  a BACKWARD starts, with ``gs_dim``, ``gs_start``
                         and ``gs_bags``
``gs_stop``    core out  the BACKWARD failed or is aborted, take no beat
``gs_flush``   core out  STATUS.FLUSH
``gs_valid``   core in   a beat of a well-formed packet, with ``gs_last``
                         and ``gs_bag``
``gs_ready``   core out  the accumulator takes the beat, from a flop
``gs_err``     core in   a malformed packet of bag ``gs_err_bag``, a pulse
``gs_busy``    core in   the adapter holds or owes beats of the job, which
                         keeps the accumulator's clock on
``gs_done``    core in   the adapter's bag count has reached B
``clk_gs``     core out  the accumulator's gated clock
============== ========= ===================================================

LB bag buffer
~~~~~~~~~~~~~

The LB bag buffer holds two bags of up to 128 binary32 elements, 64 words of
128 bits in four SG13G2 two-port 64 x 32 macros, all of whose bits are used
at dim 128. One bag is the one the lanes are applying, and the other is the
next one, which streams in meanwhile. One bag would not do, because the
deduplicator releases a bag's lookups only once its whole gradient has
arrived, so the lanes would wait for every packet. A third bag would buy
nothing. At 32 lookups of 64 elements a bag takes 512 issue cycles (32
lookups of 16 lane groups) and arrives in 16 beats, so the next bag is in
the buffer long before the current one is released.

The request for bag b + 1 reaches the accumulator soon after bag b has
arrived, because its first lookup then enters the deduplicator's lookup
queue. The accumulator is ready for the beats of bag b + 2 three cycles
after the last lane group of bag b issues (release, request, registered
ready), and bag b + 2 streams in while bag b + 1 is applied. The stream
port keeps no bag of its own, so a beat offered while both bags are taken
waits at the port.

LQ keeps four bags in ``ldm_gacc_fetch``, because there the buffer also
covers the read latency of the gradient fetch.

We define the stream rate through the stalls of the port. A cycle in which
``S_AXIS_TVALID`` is high and ``S_AXIS_TREADY`` low, outside a flush, is a
stall. A stall is one that the slot pipeline needs when, in that cycle, the
accumulator issues a lane group (it runs at its own rate of one group per
cycle), the slot interlock holds its next operation, or it has issued nothing
yet in the job because the bag list is still being read. Every other stall
loses stream rate. ``make stream-rate-lb`` runs one BACKWARD of 24 bags of 32
lookups of 64-element rows with the accelerator offering a beat in every
cycle, from a row pool that never evicts, with about one lookup in eight
repeating the row before it. It fails on any stall that the slot pipeline
does not need, and on any cycle between the accumulator's first and last
issue in which it neither issues nor is held, since with a beat on offer in
every cycle the stream must never starve it.

============================================ =======
Figure (``make stream-rate-lb``)             Value
============================================ =======
Gradient beats offered and taken             384
Cycles from the doorbell to the status block 12,925
Stalls while the accumulator issues          10,928
Stalls held by the slot interlock            447
Stalls before the first issue                106
Other stalls                                 0
Idle issue cycles after the first issue      0
============================================ =======

Errors and abort
----------------

A failure or abort raises ``job_stop`` or ``job_abort``. Every unit stops
starting work at its own boundary (a bag for GATHER and BACKWARD, a row for
UPDATE, at once for SELECT_PACK), the write engine completes every unit it
has started, and the read engine drains every outstanding burst and drops its
data. The command processor then writes the status block and halts the ring.
The first failure of a job is the one reported. Reset clears all control
state at once. RAM contents are kept but never read before they are written.

Power
-----

``ldm_pwr`` drives one clock gate wrapper per unit. The gates of the command
processor, the register block, the read engine, the write engine and the bus
adapter follow their own busy flags and wake-up terms in every job, and the
register block's gate also opens on a bus select. Every other unit's gate
is open while the unit is busy or while a job that uses it is live:

- GATHER uses the index fetcher and the pooling lanes.
- BACKWARD and UPDATE use the index fetcher with the deduplicator, the
  accumulator and the optimizer.
- SELECT_PACK uses the delta unit, the selector, the packetizer and the
  upload queue.
- FENCE uses none of them.

The command processor's ``st_live`` is high from the cycle of ``job_go``
(or from the start of a job that failed its checks) until the job's
completion, and ``st_op`` gives its opcode. While a descriptor is fetched
``st_live`` is low and ``st_op`` is zero, as STATUS[11:8] shows. A
unit's inputs, ``job_go``, the abort, the stop and the end of the job all
arrive while its job is live, so the unit sees every one of them. After the
job the unit's own busy flag keeps its clock until it is idle.

Every RAM wrapper drives its macro select only in a cycle that reads or
writes. Sixteen cycles after the last job, every gate is closed and every
select is low.

The Q-channel answers a request with a denial while a job runs, a descriptor
is pending, a burst is outstanding, the slot buffer holds gradients, the ring
is halted, the gradient stream is being flushed (``st_flush``) or an enabled
interrupt is pending, and accepts otherwise. All other state is in memory,
so the domain can then be switched off.

The flush flag counts as busy because nothing in memory records it. A
software resume clears the halt but not the flag, and a power-off in that
window would hand the failed job's remaining gradient beats to the next
BACKWARD. The flag is only ever set in LB, but ``ldm_pwr`` takes it in both
builds, so the rule needs no parameter.

On-chip memories
----------------

====================== ================================ ============
Memory                 Size                             Unit
====================== ================================ ============
Slot buffer            8 x 1024 x 32, two-port          ``ldm_gacc``
Reorder buffer         8 bursts x 16 beats x bus width  ``ldm_gather``
Tag store              64 sets x 4 ways x 16-bit tag    ``ldm_idx``
Pooling accumulators   2 bags x 128 x 32, per lane      ``ldm_pool``
Optimizer gradient     512 x 32 (4 to 8 or 32 rows)     ``ldm_opt``
Optimizer row values   256 x 32 (LQ), 128 x 64 (LB)     ``ldm_opt``
Histogram              256 x 21 per bank                ``ldm_topk``
Packet buffers         2 x 512 x (20 + 32)              ``ldm_pkt``
Bag buffer (LB)        2 bags x 128 x 32                ``ldm_gacc``
====================== ================================ ============

Every memory sits behind ``ldm_ram_1p`` or ``ldm_ram_2p``. Arrays above 4,096
bits map to SG13G2 SRAM macros, and smaller ones to flops. The macros are 32
bits wide, and the wrapper takes the shallowest depth that holds the array:
256, 512 or 1024 words, and also 64 words for a two-port array.

Timing
------

The clock period is 15.6 ns. The SG13G2 two-port 1024 x 32 macro needs about
7.4 ns at the slow corner, so every macro output is registered before any
logic uses it. A 16 x 16 multiply takes two stages and a binary32 add three.
Wider products are built from 16 x 16 pieces with one stage per adder level.
No path runs from a bus input to a bus output without a register, and every
internal channel output comes from a flop.

Top-level outputs
~~~~~~~~~~~~~~~~~

Every output of ``ldm_lq_top`` and ``ldm_lb_top`` is driven straight from a
flop or is a constant, so the partner's input delay budget sees only the
clock-to-output time and the wire. We checked this by reading the output
stages and by tracing every output bit to its driver in a flattened Yosys
elaboration of each top (``proc``, ``flatten`` and ``opt``).

============== ====================================== ========= ===============================================
Group          Outputs                                From flop Source
============== ====================================== ========= ===============================================
APB            ``PREADY``, ``PSLVERR``, ``PRDATA``    yes       ``rg_done``, ``rg_err`` and ``rg_rdata`` of
                                                                ``ldm_regs``
AHB-Lite       ``HADDR``, ``HTRANS``, ``HWRITE``,     yes       address and data phase flops of ``ldm_ahb_mst``
               ``HSIZE``, ``HBURST``, ``HWDATA``
AHB-Lite       ``HPROT``, ``HMASTLOCK``               constant  fixed by the interface specification
AXI4-Lite      every ready, valid, response and data  yes       ``ldm_axil_slv``
AXI4           ``AWVALID``, ``AWID``, ``AWADDR``,     yes       output entries of the channel slices of
               ``AWLEN[3:0]``, ``WVALID``, ``WDATA``,           ``ldm_axi_mst``
               ``WSTRB``, ``WLAST``, ``ARVALID``,
               ``ARID``, ``ARADDR``, ``ARLEN[3:0]``
AXI4           ``RREADY``, ``BREADY``                 yes       ready flops of the R and B slices
AXI4           ``AWLEN[7:4]``, ``ARLEN[7:4]``,        constant  fixed by the interface specification
               size, burst, lock, cache and prot
M_AXIS         ``TVALID``, ``TDATA``, ``TKEEP``,      yes       output register of ``ldm_axis_out``
               ``TLAST``, ``TUSER``
S_AXIS         ``TREADY``                             yes       ready flop of ``ldm_axis_in``
Interrupts     ``irq_done``, ``irq_error``            yes       ``ldm_regs``
Q-channel      ``QACCEPTn``, ``QDENY``, ``QACTIVE``   yes       ``ldm_pwr``
============== ====================================== ========= ===============================================

Three outputs needed a change. ``S_AXIS_TREADY`` was the OR of the flush with
the adapter's owed state and the slice's ready, and the owed state took the
core's stop (see LB streams). ``PREADY`` and ``PSLVERR`` were gated with the
APB slave's own ``issued`` flag. The register block answers only an access
that the slave has issued, which its checker asserts, so that gate was
redundant and was removed.

Binary32 units
~~~~~~~~~~~~~~

Every LB datapath instantiates the same three units from ``rtl/core``. Their
latencies are localparams in ``ldm_fp32.vh``, which the datapaths read
instead of counting stages themselves.

==================== ======= =====================================================
Module               Latency Stages
==================== ======= =====================================================
``ldm_fp32_add``     3       swap by exponent and align with sticky, add or
                             subtract and count leading zeros, normalize, round
                             and pack
``ldm_fp32_mul``     5       two stages of four ``ldm_mul16`` pieces, adder level,
                             normalize, round and pack
``ldm_bf16_round``   1       round to bfloat16, registered so that the element
                             leaves a flop
==================== ======= =====================================================

The LB optimizer's units are built from these three. Their latencies are in
``ldm_fp32.vh`` too.

======================= ======= ==================================================
Module                  Latency Stages
======================= ======= ==================================================
``ldm_opt_lane_bf16``   9       multiply, subtract from the widened element,
                                round to bfloat16
``ldm_opt_sumsq_f32``   23      input register, square, partial add, snapshot and
                                reduction, counted from the row's last beat
``ldm_opt_rsqrt_f32``   10      classify and normalize, seed and Newton step (8),
                                pack
``ldm_opt_param_f32``   28      input register, mean, s', v, inverse square root,
                                LR times the root, output register
======================= ======= ==================================================

A unit has no stall. ``in_valid`` travels down the pipeline beside the
operands and raises ``out_valid`` exactly the latency later, and every stage
register loads only when its own valid is high, so an idle lane does not
toggle. The first stage works on the inputs before the first register, so
the caller must drive the operands from flops through at most a mux or two.
The valid bits are reset and the data registers are not.

The adder orders its operands by exponent alone, so the 31-bit magnitude
compare runs beside the alignment shifter instead of in front of it. Where
the exponents are equal and the second operand has the larger significand,
stage 2 subtracts in the other direction. Nothing was shifted out in that
case, so the difference is exact and the result is the same as with a swap
by magnitude.

The LB pooling lane (``ldm_pool_lane_bf16``) adds each element's term to
its bag buffer in lookup order, as the arithmetic requires, rather than
keeping interleaved partial sums. The term is the widened element, or its
product with the weight (stage 0 converts the weight to binary32), and the
sum is written back ``LDM_POOL_BF16_LAT`` (9) cycles after the element
enters. The buffer is read two stages before the add, so an element that
returns three to five cycles after the previous add of its address takes
the sum from the adder output or from one of the two registers behind it.
Two elements of one address must therefore enter at least three cycles
apart. Rows of 8 elements on four lanes give each lane only two elements a
row, so the feeder must leave one idle cycle after each such row.

Internal channels
-----------------

Every channel is a valid/ready handshake. A transfer happens in a cycle where
both are high. A sender never lowers valid or changes the payload while valid
is high and ready is low, and never waits for ready to raise valid. The
exceptions are the upload queue's slot offer to the packetizer, which is a
permission rather than a transfer: it is withdrawn, untaken, once the job's
last packet has committed or the job stops, and the downlink decoder's entry
offer to the merge datapath, which is withdrawn the cycle after a stop or an
abort, when both sides have stopped on the same inputs. Every
channel output is driven from a flop.

Job context
~~~~~~~~~~~

``ldm_cmd`` owns the running job and broadcasts it.

================= ===== ===========================================================
Signal            Width Meaning
================= ===== ===========================================================
``job_go``        1     one-cycle pulse, the job starts; every field below is valid
``job_op``        4     opcode, stable until the next ``job_go``
``job_desc``      512   the job descriptor, word *n* in bits ``[32n+31:32n]``
``job_tdesc``     512   the table descriptor of the job's table, same layout
``job_abort``     1     level, software asked for an abort; stop at the next boundary
``job_stop``      1     level, a bus error has failed the job; start no new work.
                        In SELECT_PACK it falls again once ``ldm_dfb``,
                        ``ldm_topk`` and ``ldm_pkt`` have reported, so that
                        ``ldm_upq`` can still publish the producer index
``job_rd_active`` NRC   read clients the running job uses (reorder slot reservation)
================= ===== ===========================================================

Each unit of a job answers with a report: ``<unit>_done`` (one-cycle pulse
when the unit has finished its part of the job, completely or because it
stopped), and with it ``<unit>_fail``, ``<unit>_code`` (status code),
``<unit>_item`` (failing lookup, bag, row or element), ``<unit>_addr``
(address of the failing request) and, where the unit counts finished work,
``<unit>_count``. A unit reports at most one failure per job and reports its
``done`` exactly once per ``job_go`` of a job it takes part in. The job ends
when every taking part unit has reported, the read engine and the write
engine are idle, and the status write has been acknowledged.

A failed write reaches the command processor through the write engine's
capture of the failing burst, in the cycle its acknowledgement reaches the
client, so it is always ahead of any report that the client could make.
The pooling unit, the optimizer, the packetizer and the upload queue
therefore keep no item or address of their own failed writes. The pooling
unit and the optimizer still halt on one, and the packetizer and the upload
queue, which only write, report no failure at all.

Read client port
~~~~~~~~~~~~~~~~

Every read goes through ``ldm_gather``. Client *c* uses slice *c* of the
flattened vectors ``rd_req_*`` and ``rd_rsp_*``.

================== ======= ===========================================================
Signal             Width   Meaning
================== ======= ===========================================================
``rd_req_valid``   1       request
``rd_req_ready``   1       request accepted
``rd_req_addr``    32      byte address, bit 0 zero (2-byte alignment)
``rd_req_bytes``   9       length in bytes, even, 2 to 256
``rd_rsp_valid``   1       response word
``rd_rsp_ready``   1       client takes the word
``rd_rsp_data``    BUS_W   realigned data: byte *i* of word *k* is the byte at
                           ``addr + k * BUS_BYTES + i``; bytes past the end are zero
``rd_rsp_last``    1       last word of the request
``rd_rsp_err``     1       the word carries a byte of a beat returned with ``r_err``, or
                           of a later beat of the same burst
================== ======= ===========================================================

A request of *n* bytes returns exactly ``ceil(n / BUS_BYTES)`` words, in the
client's own request order. Responses of different clients are independent.
A burst is issued on the memory port only once a reorder slot is reserved for
it, and the slot stays with the client until its last beat has entered the
client's response queue, where space was reserved for it, so the read engine never stalls the memory port on a slow client. A
client may lower ``rd_rsp_ready`` at any time.

Reorder slots are shared. A client may take a free slot only while the free
slots left after it would still cover every other client in ``job_rd_active``
that holds no slot, so every client of the running job can always make
progress (the generalization of the held-back last slot). ``LDM_RC_CMD`` is
never in ``job_rd_active``, because descriptor prefetch may wait for the end
of the job.

BACKWARD and UPDATE name the optimizer's state word client
(``LDM_RC_OSTATE``) in ``job_rd_active`` only when the table's optimizer is
Adagrad. An SGD row reads no state word, and a client that never issues
would keep one slot back for the whole job, leaving seven of the eight IDs
to rows.

A client's bursts go out on the memory port in its request order, and a burst
that waits on a hazard entry holds back the client's later bursts. The
message model showed why: a later read of a row that passed an earlier one
took the row's held-row entry, and the earlier read then waited on an entry
that only its own write-back could clear.

A read request waits in the read engine while any byte of any of its bursts
overlaps a valid hazard entry. The hazard vector is sampled in the cycle the
burst is chosen for issue, and the write engine makes an entry
visible in the cycle after it accepts the write request, so a read requested
in any cycle after a write was accepted always sees that write. The
request's range runs from the first byte of its first bus word to the last
byte of its last bus word, and it is compared with the entry's bounds in
32 bits with both ends included. The comparison is registered. So that its
result covers an entry from the cycle the entry becomes valid, the head of
every queue is also compared with the write that the write engine accepts in
the current cycle (``haz_next``), whose entry becomes valid at the next edge.
A request that has just reached the head of its queue holds its own client
for one cycle. An entry that becomes valid without that notice holds every
client for one cycle, although the write engine always gives it.
This relies on the write engine changing an entry's bounds only while the
entry is invalid.

Write client port
~~~~~~~~~~~~~~~~~

Every write goes through ``ldm_wr``. Client *c* uses slice *c* of ``wr_*``.

==================== ======= ===========================================================
Signal               Width   Meaning
==================== ======= ===========================================================
``wr_req_valid``     1       request
``wr_req_ready``     1       request accepted
``wr_req_addr``      32      byte address, bit 0 zero
``wr_req_bytes``     9       length in bytes, even, 2 to 256
``wr_req_item``      24      row, bag or element number, kept for error capture
``wr_req_word_item`` 1       the item counts the 32-bit words of the request
``wr_req_more``      1       the next request of this client belongs to the same unit
``wr_req_barrier``   1       issue only after every earlier write of any client is acknowledged
``wr_dat_valid``     1       data word
``wr_dat_ready``     1       data word accepted
``wr_dat_data``      BUS_W   packed data: byte *i* of word *k* goes to ``addr + k * BUS_BYTES + i``
``wr_dat_last``      1       last data word of the request
``wr_ack_valid``     1       one pulse per request, in the client's request order
``wr_ack_err``       1       the request failed on the bus or was dropped after a stop
``wr_ack_drop``      1       the request was dropped after a stop, raised with ``wr_ack_err``
==================== ======= ===========================================================

A request of *n* bytes carries ``ceil(n / BUS_BYTES)`` data words, sent after
or together with the request. A client must deliver the data of an accepted
request without waiting on other memory traffic. ``ldm_wr`` realigns them to the bus, splits
them into bursts and drives the byte strobes. A unit is a run of requests
linked by ``wr_req_more``: requests of one client, or an optimizer row on
write client 2 whose ``wr_req_more`` is set, followed by its state word on
write client 3. Once the
first burst of a unit has been issued, the rest of the unit is issued even
after ``wr_stop``. A unit that has not started when ``wr_stop`` is high is
accepted, not issued, and acknowledged with ``wr_ack_err`` and
``wr_ack_drop``. ``ldm_wr`` takes
its queued requests in the order their data arrives and does not hold a
unit together across the two clients, so the optimizer offers a state word
only after ``ldm_wr`` has taken its row's first data word. Its next row
follows only once ``ldm_wr`` has taken that state word's data.

The first failing write of a job is captured as ``wr_err_tag`` (client number
in bits ``[27:24]``, item in ``[23:0]``) and ``wr_err_addr`` (the request's
address), and ``wr_err_count`` counts failing requests. ``wr_err_clear`` from
the command processor clears all three at ``job_go``.

Hazard table
~~~~~~~~~~~~

``ldm_wr`` exports its ``LDM_NHAZ`` entries to the read engine. An entry
covers the bytes ``lo`` to ``hi`` of one accepted write request, both
included, from the cycle after acceptance until its last response has
returned. The high bound is the last byte and not the byte after it, because
a request may end at the top of the address space, where the byte after it
does not fit in 32 bits.

================= ============ ====================================================
Signal            Width        Meaning
================= ============ ====================================================
``haz_valid``     LDM_NHAZ     entry valid
``haz_lo``        32 per entry first byte
``haz_hi``        32 per entry last byte
``haz_next``      LDM_NHAZ     one-hot, the entry of the request accepted in this
                               cycle, which becomes valid at the next edge
``haz_next_lo``   32           first byte of that request
``haz_next_hi``   32           last byte of that request
================= ============ ====================================================

Every entry that becomes valid was shown on ``haz_next`` in the cycle
before, with the bounds it takes.

Memory port
~~~~~~~~~~~

The memory port between the engines and the bus adapter has AXI-like
channels. ``ar``/``aw`` carry an ID of 3 bits, a bus-aligned address and a
length of 1 to 16 beats (``len`` is beats minus one). A burst never crosses
``BURST_BOUND``. Read data may return in any order between IDs and may
interleave by beat. ``r_err`` and ``b_err`` flag a bus error. Write data
follows the order of ``aw``. The write engine presents a burst's ``w``
beats from the cycle its ``aw`` is presented, once the whole burst is
buffered, so ``w`` may be accepted before ``aw``. The read engine uses the reorder slot number as
ID and never reuses an ID before its last beat has returned.

Lookup stream
~~~~~~~~~~~~~

``ldm_idx`` sends one entry per lookup to pooling, in the order of its row
requests on ``LDM_RC_ROW``, plus one entry with ``lk_empty`` for a bag with no
lookups. When it stops releasing bags, at the end of the job or early after an
abort, a check failure or ``job_stop``, it sends one final entry with
``lk_end`` that carries no row. Pooling finishes the job's bags up to that
entry and then reports. In BACKWARD the same stream goes to the
deduplicator instead, and the index fetcher makes no row requests.

============= ===== =============================================================
Signal        Width Meaning
============= ===== =============================================================
``lk_weight`` 16    weight of the lookup (weighted sum), else zero
``lk_count``  6     lookups in the bag, 0 to 32
``lk_first``  1     first entry of the bag
``lk_last``   1     last entry of the bag
``lk_empty``  1     the bag has no lookups; no row response belongs to this entry
``lk_end``    1     last entry of the job; no row response belongs to it
``lk_bag``    16    bag number
``lk_pos``    24    position of the lookup in the index array
``lk_addr``   32    address of the row
``lk_row``    16    row number
============= ===== =============================================================

Register port
~~~~~~~~~~~~~

The bus slave turns each register access into ``rg_valid`` (one cycle, with
``rg_write``, ``rg_addr``, ``rg_wdata`` and ``rg_wstrb``). The register block
answers with a one-cycle ``rg_done`` carrying ``rg_rdata`` and ``rg_err``, at
the earliest in the cycle after ``rg_valid``. ``rg_sel`` follows the bus
select and opens the register block's clock gate.

Clock gates and observation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ldm_pwr`` drives one ``ldm_clk_gate`` per unit. Its gate enables are
collected in ``ldm_core`` as ``core_gate_en``, bit 0 upward: register block,
command processor, index fetcher with the deduplicator, pooling, read engine,
write engine, bus adapter, delta unit, selector, packetizer, upload queue,
accumulator, optimizer and downlink decoder, and every SRAM wrapper's select
is ORed into ``core_sram_sel_any``. The testbench observes these two signals
by hierarchical name.

Selected-element stream
~~~~~~~~~~~~~~~~~~~~~~~

``ldm_topk`` hands the elements that the emit pass selects to ``ldm_pkt`` in
ascending region index.

============= ===== ==============================================================
Signal        Width Meaning
============= ===== ==============================================================
``se_valid``  1     entry
``se_ready``  1     entry taken
``se_index``  21    region index *i* of the element
``se_acc``    32    its acc (int32 in LQ, binary32 in LB)
``se_end``    1     last entry of the job; carries no element
============= ===== ==============================================================

Exactly one ``se_end`` entry is sent per SELECT_PACK that passed its checks,
also when nothing is selected. ``ldm_pkt`` closes its last packet at
``se_end``. While the upload ring is full, ``se_ready`` stays low and the
emit pass waits.

SELECT_PACK units report as the other units do: ``dfb_*``, ``topk_*``,
``pkt_*`` and ``upq_*`` bundles of ``done``, ``fail``, ``code``, ``item`` and
``addr``. ``upq_count`` gives the packets published, which becomes the status
block's COUNT, and ``topk_passes`` and ``dfb_nan`` give word 14.

Slot pipeline channels
~~~~~~~~~~~~~~~~~~~~~~

BACKWARD and UPDATE pass three channels between the deduplicator inside
``ldm_idx`` (``ldm_idx_dedup``), the accumulator ``ldm_gacc`` and the
optimizer ``ldm_opt``.

Gradient requests (``gq_*``, deduplicator to accumulator) name each bag whose
lookups will be applied, in bag order, as soon as the bag has passed its
checks, so the accumulator can fetch its pooled gradient (LQ, read client 3)
ahead of the bag's contributions.

============= ===== ==============================================================
Signal        Width Meaning
============= ===== ==============================================================
``gq_valid``  1     request
``gq_ready``  1     taken
``gq_bag``    16    bag number
============= ===== ==============================================================

Gradient arrivals (``gr_*``, accumulator to deduplicator) are one-cycle
pulses, one per gradient request, in request order, once the bag's whole
gradient is in the accumulator's buffer. The deduplicator starts a bag's
lookups only after its arrival, and stops applying lookups at an arrival with
``gr_err``, so no slot is allocated for a bag whose gradient failed. After a
gradient bus error, ``job_stop`` or ``job_abort``, the accumulator takes and
drops every remaining gradient request, and those requests get no arrival.

============= ===== ==============================================================
Signal        Width Meaning
============= ===== ==============================================================
``gr_valid``  1     the bag's gradient has arrived
``gr_err``    1     a word of it met a bus error
============= ===== ==============================================================

Slot operations (``so_*``, deduplicator to accumulator) carry contributions
and read-outs in one stream, in lookup order. A read-out of a victim comes
before the first contribution of the row that takes its way.

============= ===== ==============================================================
Signal        Width Meaning
============= ===== ==============================================================
``so_valid``  1     operation
``so_ready``  1     taken
``so_kind``   1     0 contribution, 1 read-out
``so_slot``   8     slot number
``so_row``    16    row of the slot
``so_first``  1     contribution: first after allocation, write instead of add
``so_flush``  1     read-out: part of an UPDATE flush (else an eviction)
``so_weight`` 16    contribution: the lookup's weight (weighted sum)
``so_count``  6     contribution: lookups in the bag (mean)
``so_bag``    16    contribution: bag number, whose gradient it uses
``so_pos``    5     contribution: lookup position within the bag
``so_last``   1     contribution: last one of the bag
``so_end``    1     last entry of the job; carries no operation
============= ===== ==============================================================

Read-outs (``ro_*``, accumulator to optimizer) stream a slot's words, lane
parallel, first word to last, in the order of the read-out operations.

============= =========== ========================================================
Signal        Width       Meaning
============= =========== ========================================================
``ro_valid``  1           word group
``ro_ready``  1           taken
``ro_row``    16          row of the slot
``ro_slot``   8           slot number
``ro_data``   LANES x 32  gradient words of consecutive elements
``ro_first``  1           first group of the row
``ro_last``   1           last group of the row
``ro_flush``  1           part of an UPDATE flush
``ro_end``    1           last entry of the job; carries no words
============= =========== ========================================================

Slot frees (``sf_*``, optimizer to deduplicator) are one-cycle pulses, one per
read-out row, in read-out order, once the row's write-back (and state word)
has been acknowledged. ``sf_ok`` is low when any of those writes failed or
the row was not written, and the slot then stays allocated with its gradient.

============= ===== ==============================================================
Signal        Width Meaning
============= ===== ==============================================================
``sf_valid``  1     the row's write-back has ended
``sf_slot``   8     its slot
``sf_ok``     1     acknowledged without error
============= ===== ==============================================================

The optimizer never holds one row twice. It refuses a read-out for a row that
it already holds until that row's write-back is acknowledged, so no held-row
entry needs to reach the read engine: no other client reads table rows while
BACKWARD or UPDATE runs.
