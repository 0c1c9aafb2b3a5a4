Loudi-EMB interface specification
=================================

Loudi-EMB is an embedding gather, update and sparse-upload engine. Software
places job descriptors in a ring in memory and rings a doorbell register. The
engine fetches each descriptor, runs the job against tables, bag lists and
residual arrays in system memory, writes a status block back into the
descriptor and raises an interrupt. Everything outside a few registers lives
in memory, so the engine's power domain can be switched off between jobs.

This document is the reference for software, for the testbench and for the
reference model. Two builds exist:

===== ================= ============================== ==============
Build Top level         Row element and arithmetic     Buses
===== ================= ============================== ==============
LQ    ``ldm_lq_top``    int16 fixed point, int32 sums  APB, AHB-Lite
LB    ``ldm_lb_top``    bfloat16, binary32 arithmetic  AXI4-Lite, AXI4, AXI4-Stream
===== ================= ============================== ==============

All multi-byte values in memory are little-endian. The arithmetic of every
job is given to the bit in Loudi-EMB arithmetic.

Clock and reset
---------------

The block has one clock (``clk``, 64 MHz) and one active-low asynchronous
reset (``rst_n``). The reset is asserted asynchronously and released through
a two-flop synchronizer, so the logic leaves reset on the second rising edge
of ``clk`` after ``rst_n`` rises. ``rst_n`` is also the reset of every bus
partner (memory system, register master, stream partners), as AMBA requires
of a shared reset, so no response owed before a reset is delivered after it.

While the logic is in reset no port accepts a transfer:

- ``PREADY`` (or ``AWREADY``, ``WREADY``, ``ARREADY``) is low, so an access
  started in the first cycle after ``rst_n`` rises waits and completes once
  the logic has left reset.
- ``HTRANS`` is IDLE (or ``ARVALID``, ``AWVALID``, ``WVALID`` low) and every
  stream ``TVALID`` and ``TREADY`` is low.
- ``irq_done`` and ``irq_error`` are low, ``QACCEPTn`` is high, ``QDENY`` and
  ``QACTIVE`` are low.

Reset clears every register to the reset value given in the register map,
empties the ring state (consumer index zero, not halted, no job) and clears
the tag store's valid bits, so the slot buffer is empty. Memory is not
touched, and no on-chip RAM word is read before it has been written after
reset. A job running at reset is lost without a status write.

LQ top-level ports
------------------

=============== === ===== ==================================================
Port            Dir Width Function
=============== === ===== ==================================================
``clk``         in  1     clock
``rst_n``       in  1     asynchronous reset, active low
``PSEL``        in  1     APB select
``PENABLE``     in  1     APB enable
``PWRITE``      in  1     APB write
``PADDR``       in  12    APB byte address, bits [1:0] ignored
``PWDATA``      in  32    APB write data
``PSTRB``       in  4     APB write strobes
``PPROT``       in  3     APB protection, ignored
``PRDATA``      out 32    APB read data
``PREADY``      out 1     APB ready
``PSLVERR``     out 1     APB error
``HADDR``       out 32    AHB address
``HTRANS``      out 2     AHB transfer type
``HWRITE``      out 1     AHB write
``HSIZE``       out 3     AHB size, word or halfword
``HBURST``      out 3     AHB burst: SINGLE, INCR, INCR4, INCR8 or INCR16
``HPROT``       out 4     AHB protection, fixed at 0011 (data, privileged)
``HMASTLOCK``   out 1     AHB lock, always low
``HWDATA``      out 32    AHB write data
``HRDATA``      in  32    AHB read data
``HREADY``      in  1     AHB ready
``HRESP``       in  1     AHB response, high for ERROR
``irq_done``    out 1     completion interrupt, level
``irq_error``   out 1     error interrupt, level
``QREQn``       in  1     Q-channel quiescence request, active low
``QACCEPTn``    out 1     Q-channel accept, active low
``QDENY``       out 1     Q-channel deny
``QACTIVE``     out 1     Q-channel activity
=============== === ===== ==================================================

The AHB master keeps the next address phase in the current data phase, also
across bursts and between reads and writes. It never crosses a 1 KB boundary
within a burst. Reads use INCR4, INCR8 or INCR16 when the burst has 4, 8 or 16
beats, SINGLE for one beat and INCR otherwise. Writes of more than one word
use INCR, in bursts of at most four beats. A write whose first or last word
is only half covered sends that halfword as a SINGLE transfer with HSIZE
halfword. An ERROR response
ends the burst, and the engine treats every remaining beat of it as failed.

Register map
------------

APB and AXI4-Lite see the same map of 32-bit registers. An access to an
undefined offset, a write to a read-only register and a refused write
complete with ``PSLVERR`` (``SLVERR``) and change nothing. Writes honour the
byte strobes. Reads of undefined bits return zero.

=========== ====== ====== ===================================================
Register    Offset Access Function
=========== ====== ====== ===================================================
ID          0x000  RO     0x4C444D31
BUILD       0x004  RO     build parameters
CTRL        0x008  RW     enable, abort, resume
STATUS      0x00C  RO     engine state
IRQ_STATUS  0x010  W1C    interrupt status
IRQ_ENABLE  0x014  RW     interrupt enables
CMD_BASE    0x020  RW     command ring base address
CMD_SIZE    0x024  RW     command ring size
CMD_PROD    0x028  RW     command ring producer index (doorbell)
CMD_CONS    0x02C  RO     command ring consumer index
TDESC_BASE  0x030  RW     table descriptor array base address
UPQ_BASE    0x040  RW     upload ring base address
UPQ_SLOT    0x044  RW     upload ring slot size
UPQ_COUNT   0x048  RW     upload ring size
UPQ_PROD    0x04C  RO     upload ring producer index
UPQ_CONS    0x050  RW     upload ring consumer index
UPQ_PADDR   0x054  RW     address where the producer index is published
ERR_CODE    0x060  RO     last failure: code, opcode, ring index
ERR_TAG     0x064  RO     last failure: client and item
ERR_ADDR    0x068  RO     last failure: address
ERR_COUNT   0x06C  RO     last failure: failed write requests
=========== ====== ====== ===================================================

Fields (reset value zero unless given):

================ ======= =======================================================
Register         Bits    Field
================ ======= =======================================================
BUILD            [0]     build, 0 for LQ and 1 for LB
BUILD            [7:4]   pooling lanes (2 or 4)
BUILD            [15:8]  memory bus width in bytes (4 or 8)
BUILD            [23:16] version, 0x01
CTRL             [0]     ENABLE: start jobs from the ring
CTRL             [1]     ABORT: write 1 to abort the running job, reads 0
CTRL             [2]     RESUME: write 1 to leave the halted state, reads 0
CTRL             [3]     FLUSH_END: write 1 to clear STATUS.FLUSH, reads 0
STATUS           [0]     BUSY: a job is being fetched, run or completed
STATUS           [1]     HALTED: the ring stopped after a failed job
STATUS           [2]     QSTOP: the Q-channel is in its stopped state
STATUS           [3]     FENCE: a FENCE is waiting on its memory word
STATUS           [4]     SLOTS: the slot buffer holds gradients
STATUS           [5]     FLUSH: the gradient stream is being flushed (LB)
STATUS           [11:8]  opcode of the running job, zero while none runs
IRQ_STATUS       [0]     DONE: a job with the IRQ flag completed without error
IRQ_STATUS       [1]     ERROR: a job failed
IRQ_ENABLE       [1:0]   enables of the two bits above
CMD_BASE         [31:6]  ring base, 64-byte aligned; bits [5:0] read zero
CMD_SIZE         [3:0]   log2 of the number of ring entries (1 to 32,768)
CMD_PROD         [15:0]  producer index, written by software
CMD_CONS         [15:0]  consumer index, advanced by the engine
TDESC_BASE       [31:6]  base of eight table descriptors, 64-byte aligned
UPQ_BASE         [31:3]  upload ring base, 8-byte aligned
UPQ_SLOT         [12:3]  slot size in bytes, multiple of 8
UPQ_COUNT        [3:0]   log2 of the number of slots
UPQ_PROD         [15:0]  producer index, advanced by the engine
UPQ_CONS         [15:0]  consumer index, written by software
UPQ_PADDR        [31:2]  producer index publication address, 4-byte aligned
ERR_CODE         [7:0]   status code of the last failed job
ERR_CODE         [11:8]  its opcode
ERR_CODE         [31:16] its ring index
ERR_TAG          [31]    BUS: the failure was a bus error
ERR_TAG          [30]    WRITE: on a write client (else a read client)
ERR_TAG          [27:24] client that met the bus error (see Clients)
ERR_TAG          [23:0]  item: lookup position, bag, row or element (ITEM)
ERR_ADDR         [31:0]  address of the request that met the failure
ERR_COUNT        [15:0]  write requests of that job that failed
================ ======= =======================================================

``irq_done`` is ``IRQ_STATUS.DONE & IRQ_ENABLE[0]`` and ``irq_error`` is
``IRQ_STATUS.ERROR & IRQ_ENABLE[1]``, both from flops. A bit set by the
engine in the cycle software clears it stays set.

A job runs, for STATUS[11:8], from the clock edge at which it starts, once
its descriptor and table descriptor have been read and checked, until the
edge at which CMD_CONS advances past it. The field then holds the opcode
field of the job's status block, also for a job that failed its checks. At
every other time it reads zero. This includes the fetch of a descriptor,
while STATUS.BUSY is already 1. A job that starts from a descriptor read
ahead of time shows its opcode from the edge at which CMD_CONS advances past
the job before it.

CMD_BASE, CMD_SIZE, TDESC_BASE and the UPQ configuration registers (all but
UPQ_CONS) can be written only while STATUS.BUSY is 0 and either CTRL.ENABLE
is 0 or the ring is halted. Any other write to them is refused. CMD_PROD,
UPQ_CONS, CTRL, IRQ_STATUS and IRQ_ENABLE can be written at any time.

The ERR registers describe the most recent failed job and keep their value
until the next failure or reset. They change on the same clock edge as
CMD_CONS, STATUS.HALTED and IRQ_STATUS.ERROR. ERR_COUNT counts every write
request of that job that met a bus error, each request once. Writes that
complete after the first failure count as well, for example the state word
of a failing row, so ERR_COUNT can exceed one while ERR_TAG and
ERR_ADDR describe only the first failure.

Command ring
------------

The ring holds ``2^CMD_SIZE`` descriptors of 64 bytes. Entry *i* sits at
``CMD_BASE + (i mod 2^CMD_SIZE) * 64``. Indices count modulo 2^16. Software
fills entries, then writes the new producer index to CMD_PROD. While
CTRL.ENABLE is 1, the ring is not halted and the Q-channel is not stopped,
the engine runs entry CMD_CONS whenever CMD_CONS differs from CMD_PROD. Jobs
run one at a time in ring order. Software keeps ``CMD_PROD - CMD_CONS`` at or
below the entry count.

For each entry the engine reads the descriptor and, for every job except
FENCE, the 64-byte table descriptor at ``TDESC_BASE + table * 64``. It checks
the fields, runs the job, waits until every read of the job has returned and
every write has been acknowledged, writes the status block into the
descriptor and waits for that write's acknowledgement. Only then does
CMD_CONS advance and the interrupt status bit set. So when software sees the
new consumer index or the interrupt, every result of the job is in memory.

While a job runs, the engine may read the next entry and its table
descriptor ahead of time. Software must not change an entry or a table
descriptor between the doorbell that covers it and its completion, except
while the ring is halted. When the ring halts, the engine discards any copy
read ahead of time and reads both again after the resume. The engine keeps a
copy read ahead of time only while the job before it runs.

A failed job still consumes its entry: its status block is written, CMD_CONS
advances past it, STATUS.HALTED is set and IRQ_STATUS.ERROR is set. The
halted ring starts no job until software writes CTRL.RESUME. Software may
rewrite the pending entries while the ring is halted, for example to continue
a failed job from the reported bag.

Clearing CTRL.ENABLE lets the running job finish and starts no further job.
An entry whose fetch has begun runs, and a copy read ahead of time is dropped.
CTRL.ABORT ends the running job early (see the jobs below). An abort while no
job runs, and a resume while the ring is not halted, are ignored.

Job descriptor
--------------

Every descriptor is 16 words. Word 0 is the control word. Word 1 is free for
software and never read by the engine. Words 12 to 15 receive the status
block. Unused words must be zero.

================ ======== ====================================================
Control field    Bits     Meaning
================ ======== ====================================================
OP               [3:0]    1 GATHER, 2 BACKWARD, 3 UPDATE, 4 SELECT_PACK, 5 FENCE, 6 MERGE
TABLE            [6:4]    table number
IRQ              [7]      set IRQ_STATUS.DONE when the job completes without error
POOL             [9:8]    0 sum, 1 mean, 2 weighted sum (GATHER, BACKWARD)
FMT              [10]     SELECT_PACK value format, 0 INT8, 1 raw 16-bit
WAIT             [11]     FENCE waits on a memory word
CLIP             [12]     SELECT_PACK clips each row's norm (section Clipping and noise)
NOISE            [13]     SELECT_PACK adds noise to what it sends (section Clipping and noise)
reserved         [31:14]  zero
================ ======== ====================================================

GATHER and BACKWARD:

==== ============== ==========================================================
Word Name           Meaning
==== ============== ==========================================================
2    BAGS           [15:0] bag count B of the bag list, [31:16] zero
3    START          [15:0] first bag to run; [20:16] first lookup (BACKWARD)
4    OFFSETS        address of B + 1 uint32 offsets, 4-byte aligned
5    INDICES        address of the uint32 index array, 4-byte aligned
6    WEIGHTS        address of the int16 weight array, 2-byte aligned
7    POOLED         LQ: pooled output (GATHER) or pooled gradient (BACKWARD), 4-byte aligned
8    SEED           LFSR seed (BACKWARD)
==== ============== ==========================================================

FENCE:

==== ============== ==========================================================
Word Name           Meaning
==== ============== ==========================================================
2    ADDR           address of the 32-bit word to wait on, 4-byte aligned
3    MASK           mask applied to the word
4    VALUE          value expected under the mask
5    INTERVAL       [23:0] cycles between a read's return and the next read
6    LIMIT          [23:0] reads before a timeout, zero for no limit
==== ============== ==========================================================

The layouts of UPDATE, SELECT_PACK and MERGE are given with those jobs.

Status block
------------

The engine writes words 12 to 15 of the descriptor as one 16-byte write.

==== ====== ==================================================================
Word Name   Meaning
==== ====== ==================================================================
12   ITEM   failing lookup position, bag, row or element, zero on success
13   COUNT  GATHER and BACKWARD: first bag not completed (B on success);
            UPDATE: slots written back; SELECT_PACK: packets published;
            FENCE: reads made; MERGE: entries merged
14   LOOKUP BACKWARD: lookups of bag COUNT already applied;
            SELECT_PACK: NaN elements and histogram passes;
            MERGE: reason code of BAD_PACKET; else zero
15   STATUS [7:0] status code; [11:8] OP of the control word, also for
            BAD_OPCODE; [31] DONE (always 1)
==== ====== ==================================================================

Status codes:

==== ================ =========================================================
Code Name             Meaning
==== ================ =========================================================
0x00 OK               completed
0x01 BAD_OPCODE       OP is not a defined job
0x02 BAD_FIELD        a descriptor field is out of range, misaligned or reserved bits are set
0x03 BAD_TABLE        the table descriptor is invalid for this job
0x04 INDEX_RANGE      an index is not below the table's row count
0x05 BAG_TOO_LONG     a bag has more than 32 lookups
0x06 TABLE_MISMATCH   the slot buffer holds another table's gradients
0x07 READ_ERROR       a bus error on a read
0x08 WRITE_ERROR      a bus error on a write
0x09 ABORTED          ended by CTRL.ABORT
0x0A FENCE_TIMEOUT    the FENCE word did not match within LIMIT reads
0x0B STREAM_ERROR     a malformed gradient packet, or a stream port not ready for the job (LB)
0x0C UNSUPPORTED      this build does not implement the job
0x0D BAD_PACKET       a MERGE packet failed a check
==== ================ =========================================================

Fields are checked in this order, and the first failing check gives the
code: OP, the reserved control bits and POOL (BAD_OPCODE, then BAD_FIELD),
the job's own words (BAD_FIELD), then the table descriptor (BAD_TABLE). A job
that fails a check reads and writes nothing but its status block, with ITEM,
COUNT and LOOKUP zero. A failing control word skips the table descriptor read.
POOL 3 is BAD_FIELD for every opcode. A job that this build does not
implement passes the control word's checks, has its table descriptor read and
then gets UNSUPPORTED. Bits the check lists of the jobs below do not name are
ignored. CLIP and NOISE are reserved bits for every job but SELECT_PACK, and
SELECT_PACK checks one field of CLIP after the table descriptor (section
Clipping and noise).

A bus error on the descriptor or table descriptor read fails the job with
READ_ERROR (client 0, ITEM, COUNT and LOOKUP zero) ahead of any check code, and
the status block is still written. Its opcode field is zero when the beat
that carries word 0 returned the error. A bus error on the status block write
fails the job with WRITE_ERROR and replaces any earlier failure of the job:
ERR_TAG is 0xC0000000 plus the block's ITEM and ERR_ADDR is the descriptor
address plus 48. The entry is consumed and the ring halts. The ERR registers
then no longer tell which failure the block reported. When that was a row
write error of BACKWARD or UPDATE, the row is undefined and no later job names
it, so software cannot tell which row to restore.

An abort written while an entry is being fetched applies to that job. It has
no effect on a FENCE without WAIT, on an UPDATE of an empty slot buffer or on
a job that fails its checks. An abort that arrives once the job's status
write has started is ignored.

Clients
-------

A failure names the client that met it in ERR_TAG[27:24]:

====== ===================================== ======= ============================
Number Read client                           Number  Write client
====== ===================================== ======= ============================
0      descriptors and FENCE polls           0       status blocks
1      offsets, indices and weights          1       pooled vectors (LQ)
2      gather rows                           2       optimizer rows
3      pooled gradients (LQ)                 3       optimizer state words
4      optimizer rows                        4       residual-out, delta pass
5      optimizer state words                 5       packets and residual corrections
6      current rows                          6       upload ring producer index
7      snapshot rows
8      residuals                             7       merged table rows
9      downlink packets                      8       SNAP_OUT rows
10     noise blocks
====== ===================================== ======= ============================

A bus error sets ERR_TAG.BUS, sets ERR_TAG.WRITE for a write client and
puts the client's number in ERR_TAG[27:24], and so does the report of a held
row (UPDATE, Held rows) for the write that had failed. Any other failure
leaves bits [31:24] zero and ERR_ADDR zero. ERR_TAG[23:0] always equals the status block's
ITEM.

Write bursts
~~~~~~~~~~~~

A bus error on a write is reported for the burst that met it. The engine cuts
every write request into bursts from the request's first bus word. A burst
ends after four words in LQ and sixteen in LB, at the last word of the request
or at a 1 KB (LQ) or 4 KB (LB) address boundary, whichever comes first. In LB
a burst is one AXI4 burst and its BRESP is its outcome. In LQ it is the run of
AHB transfers that carries those words, a half-covered first or last word
included, and an ERROR response on any of them fails the whole burst.

The clients cut their writes into requests as follows:

- A status block, a state word and the producer index word are one request
  each, and so is each row written back. MERGE writes the table and SNAP_OUT
  in the requests that section Merge pass gives, which are row parts or, for
  packed rows, runs of up to 128 elements.
- A pooled vector (LQ) is written in requests of 64 elements (256 bytes) from
  its first element, and the delta pass writes residual-out in requests of 64
  words from the region's first element. The last request of each holds the
  rest.
- A packet is written in requests of 64 bytes from the start of its slot, the
  last one holding the rest of the packet.
- The residual corrections of a packet are written in runs, one request a
  run. A run starts at the packet's first entry, at every entry whose
  region index does not follow the one before it by exactly 1, and at the
  entry after 16 corrections of one run.

A failed burst gives these two values:

- ERR_ADDR is the address of the first byte that the burst writes, that is
  the lowest byte of its first beat with WSTRB set (LB) or the HADDR of its
  first transfer (LQ). It equals the burst's AWADDR unless the burst is the
  first of a request that starts inside a bus word.
- ITEM is the item of that byte, as the table gives it for each write client.

====== ================================= ============================================
Client Request                           ITEM of a failed burst
====== ================================= ============================================
0      status block of a job             the block's own ITEM
1      pooled vector of bag b (LQ)       b
2      row r written back                r
3      state word of row r               r
4      residual-out words, delta pass    ``(ERR_ADDR - RES_OUT) / 4``
5      packet                            region index of the packet's first entry
5      residual correction run           ``(ERR_ADDR - RES_OUT) / 4``
6      producer index word               zero
7      MERGE table request               row r that holds the byte at ERR_ADDR
8      MERGE SNAP_OUT request            row r that holds the byte at ERR_ADDR
====== ================================= ============================================

The status block, a state word and the producer index word always go out as
a single burst, so their ERR_ADDR is the address of the request. A row, a
pooled vector, a run of residual words or a packet can take several bursts,
and ERR_ADDR then names the failing one of them. For example, an LB row of 64 elements at
``BASE + r * STRIDE = 0x1006`` goes out as two bursts at AWADDR 0x1000 and
0x1080. A failure of the first reports ERR_ADDR 0x1006 and of the second
0x1080, with ITEM r in both cases. For residual words, whether of the delta
pass or of a correction run, ITEM is the region index i of the word at
ERR_ADDR. A packet is identified by its first entry, so every burst of it
reports that entry's region index, although ERR_ADDR names the burst within
the slot. A MERGE request of packed rows can span rows, and each of its
bursts reports the row in which the burst's first written byte lies, that is
``(ERR_ADDR - BASE) / STRIDE`` for the table and
``(ERR_ADDR - SNAP_OUT) / STRIDE`` for SNAP_OUT, rounded down.

When several write bursts of a job fail, ERR_TAG and ERR_ADDR report the
burst whose error response the engine took first. In LB this is the first
response other than OKAY taken on the B channel, which carries one response
a cycle, so no two responses arrive together. The bursts of one request
share an AWID, so their responses come back in issue order and a request
reports its lowest failing burst. The memory may answer bursts of different
requests in any order, and the report then follows the response order, not
the issue order. For example, when a row burst is issued before its state
word and the state word's error response is taken first, the state word is
reported. In LQ the AHB-Lite slave answers the transfers in bus order, so
the failing burst issued first is reported. This rule decides between write
failures in every job, and the rules of each job below decide only between a
write failure and a failure of another kind. In BACKWARD and UPDATE a failed
row or state word write-back is reported whatever failure of another kind
came first, so the report names the row that it left undefined. ERR_COUNT
counts a request
once, however many of its bursts fail, so a row whose row burst and state
word both fail counts two. Which requests still reach the bus after the
first failure depends on how far they had got when the job stopped, so
ERR_COUNT depends on the bus timing. For example, when both copies of one
MERGE request would fail, the copy issued second is either written and counted,
or dropped at the stop, and ERR_COUNT is then 2 or 1.

Table descriptor
----------------

Eight table descriptors of 64 bytes sit at TDESC_BASE.

==== ======= ================================================================
Word Name    Meaning
==== ======= ================================================================
0    BASE    address of row 0, 2-byte aligned
1    ROWS    [16:0] row count, 1 to 65,536
2    SHAPE   [7:0] dim, 8 to 128; [11:8] fraction bits F (LQ); [13:12] optimizer, 0 SGD, 1 row-wise Adagrad
3    STRIDE  [15:0] bytes from one row to the next, even, at least 2 x dim
4    SNAP    address of snapshot row 0, same stride
5    STATE   Adagrad state array, one 32-bit word per row, 4-byte aligned
6    LR      learning rate
7    EPS     Adagrad epsilon
8    OPTCFG  optimizer shifts (LQ)
==== ======= ================================================================

Row *r* sits at ``BASE + r * STRIDE`` and holds dim elements of 2 bytes.
GATHER checks BASE, ROWS, dim and STRIDE and fails with BAD_TABLE when any is
out of range.
The other jobs check further fields, given with each job. The optimizer
fields LR, EPS and OPTCFG are defined in Loudi-EMB arithmetic, sections LQ
optimizer and LB optimizer.

GATHER
------

GATHER pools bags of rows. The bag list is in CSR form: bag *b* covers the
positions ``offsets[b]`` to ``offsets[b+1] - 1`` of the index array, so it
has ``n = offsets[b+1] - offsets[b]`` lookups (computed modulo 2^32). The job
runs bags START to B - 1. Lookup *j* names row ``indices[j]`` (uint32 at
``INDICES + 4j``) with weight ``weights[j]`` (int16 at ``WEIGHTS + 2j``,
read only for the weighted sum).

Checks:

- START above B, non-zero START[20:16] or a non-zero BAGS[31:16] give BAD_FIELD.
- OFFSETS or INDICES not 4-byte aligned, WEIGHTS not 2-byte aligned with POOL
  2, or POOLED not 4-byte aligned (LQ) give BAD_FIELD.
- In LB, a GATHER that starts while the pooled-vector port still owes the
  rest of a cut packet (see Pooled-vector stream) fails with STREAM_ERROR,
  ITEM zero and ERR_TAG[31:24] zero, and reads nothing but its descriptor and
  table descriptor. This is its last check, after BAD_TABLE.
- A bag with n above 32 fails the job with BAG_TOO_LONG, ITEM = *b*.
- An index not below ROWS fails the job with INDEX_RANGE, ITEM = *j*, the
  lowest such position of the bag.

A bag is released to the row fetch only when its length and every index of
it have passed the checks, so a failing bag fetches no row.

LQ pooled vectors are int32 with the row's fraction bits (sum and mean) or
with F + 14 fraction bits (weighted sum, weights having 14 fraction bits).
Element *e* of bag *b* is written to ``POOLED + (b * dim + e) * 4``. Each
pooled vector is written in requests of at most 256 bytes from its first
element.

LQ pooling
~~~~~~~~~~

With ``x[i][e]`` the elements of the bag's rows in lookup order, the
accumulator starts at zero and each lookup adds its term with int32
saturation after every addition: ``acc = sat32(acc + t)``.

- Sum: ``t = x[i][e]``. The result is ``acc``.
- Mean: as sum, then ``out = (acc * R[n] + 2^15) >> 16`` with an arithmetic
  shift, where ``R[n] = floor((2^17 + n) / (2 n))``, that is
  ``round(2^16 / n)`` with halves rounded up, for n = 1 to 32.
- Weighted sum: ``t = x[i][e] * w[i]``, the exact 32-bit product of two int16
  values. The result is ``acc``.

An empty bag (n = 0) gives a zero vector in every mode.

The reciprocal table R (n: R[n]) is 1: 65536, 2: 32768, 3: 21845, 4: 16384,
5: 13107, 6: 10923, 7: 9362, 8: 8192, 9: 7282, 10: 6554, 11: 5958, 12: 5461,
13: 5041, 14: 4681, 15: 4369, 16: 4096, 17: 3855, 18: 3641, 19: 3449,
20: 3277, 21: 3121, 22: 2979, 23: 2849, 24: 2731, 25: 2621, 26: 2521,
27: 2427, 28: 2341, 29: 2260, 30: 2185, 31: 2114, 32: 2048.

GATHER results and failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

On success COUNT = B and every pooled vector of bags START to B - 1 is
written. On failure COUNT is the first bag whose pooled vector was not
completed, and the pooled vectors of bags START to COUNT - 1 are exact. A
failed check (BAG_TOO_LONG, INDEX_RANGE) stops the job at the failing bag *b*
like an abort, so bags START to *b* - 1 complete and COUNT = *b*. A bus error
stops the job at once, so COUNT is at most the bag that met it.

=================================== ============ ===== ===========================
Failure                             Code         ITEM  ERR_TAG[31:24]
=================================== ============ ===== ===========================
bag longer than 32                  BAG_TOO_LONG b     0x00
index out of range                  INDEX_RANGE  j     0x00
bus error reading offsets, indices  READ_ERROR   b     0x81 (read client 1)
or weights of bag b
bus error reading a row of lookup j READ_ERROR   j     0x82 (read client 2)
bus error writing bag b's vector    WRITE_ERROR  b     0xC1 (write client 1)
abort                               ABORTED      0     0x00
=================================== ============ ===== ===========================

After a failure, pooled vectors of bags from COUNT on may or may not have been
written. After an abort they are untouched. An abort takes effect at a bag
boundary: bags already released to the row fetch are completed, and COUNT
names the first bag that was not. An abort that arrives after the last bag
was released has no effect, and the job completes with OK.

In LB the pooled vectors go to the stream, and a failed or aborted GATHER
does not wait for the receiver (see Pooled-vector stream). COUNT is then the
first bag whose packet had not reached the port whole when the job ended, so
it can be lower than the rules above give. An abort that arrives after the
last bag was released still ends the job without waiting, and the job
completes with OK only if every packet had reached the port by then
(COUNT = B). Otherwise it fails with ABORTED.

A bus error on the bag list is charged to a bag from the first one that uses
a word of the failing burst to the first one that uses a word of the beat that
returned the error, and COUNT is at most that bag. Offset word *k* is first
used by bag *k* - 1, or by bag START when *k* is START.

For a read, ERR_ADDR holds the start address of the client request that met
the failure: the row address for a row, and for the bag list the start of a
read request of at most 256 bytes that contains the failing word. A failed
write of a pooled vector reports as given in Write bursts.

FENCE
-----

With WAIT 0 the FENCE completes at once with COUNT 0. With WAIT 1 it reads
the word at ADDR and completes with OK when ``(word & MASK) == VALUE``. Until
then it reads again: the next read is requested INTERVAL + 2 cycles after the
previous read's data has returned to the command processor, and the read
engine and the bus add their own latency to that. When LIMIT is non-zero and
LIMIT reads have not matched, it fails with FENCE_TIMEOUT. COUNT is the number
of reads made, including the LIMIT-th read and a read that met a bus error. A
bus error on a read fails it with READ_ERROR (ERR_TAG 0x80000000,
ERR_ADDR = ADDR). An abort during the interval ends the wait at once with
ABORTED. An abort while a read is in flight takes effect when it returns,
unless that read matched (OK) or was the LIMIT-th read (FENCE_TIMEOUT). A
misaligned ADDR with WAIT 1 gives BAD_FIELD. STATUS.FENCE is high while the
FENCE waits.

LB top level
------------

The LB build ``ldm_lb_top`` has the same clock, reset, interrupts, Q-channel
and register map as LQ. Its configuration port is AXI4-Lite, its memory master
is AXI4 and it exchanges pooled vectors and their gradients with a neural
accelerator over two AXI4-Stream ports.

================== === ===== ===================================================
Port               Dir Width Function
================== === ===== ===================================================
``clk``            in  1     clock
``rst_n``          in  1     asynchronous reset, active low
``S_AXIL_AWVALID`` in  1     register write address valid
``S_AXIL_AWREADY`` out 1     register write address ready
``S_AXIL_AWADDR``  in  12    register byte address, bits [1:0] ignored
``S_AXIL_AWPROT``  in  3     ignored
``S_AXIL_WVALID``  in  1     register write data valid
``S_AXIL_WREADY``  out 1     register write data ready
``S_AXIL_WDATA``   in  32    register write data
``S_AXIL_WSTRB``   in  4     register write strobes
``S_AXIL_BVALID``  out 1     register write response valid
``S_AXIL_BREADY``  in  1     register write response ready
``S_AXIL_BRESP``   out 2     OKAY or SLVERR
``S_AXIL_ARVALID`` in  1     register read address valid
``S_AXIL_ARREADY`` out 1     register read address ready
``S_AXIL_ARADDR``  in  12    register byte address, bits [1:0] ignored
``S_AXIL_ARPROT``  in  3     ignored
``S_AXIL_RVALID``  out 1     register read data valid
``S_AXIL_RREADY``  in  1     register read data ready
``S_AXIL_RDATA``   out 32    register read data
``S_AXIL_RRESP``   out 2     OKAY or SLVERR
``M_AXI_AWVALID``  out 1     write address valid
``M_AXI_AWREADY``  in  1     write address ready
``M_AXI_AWID``     out 3     write ID
``M_AXI_AWADDR``   out 32    write address, 8-byte aligned
``M_AXI_AWLEN``    out 8     beats minus one, 0 to 15
``M_AXI_AWSIZE``   out 3     always 3 (8 bytes)
``M_AXI_AWBURST``  out 2     always INCR
``M_AXI_AWLOCK``   out 1     always low
``M_AXI_AWCACHE``  out 4     always 0010 (normal, non-cacheable, non-bufferable)
``M_AXI_AWPROT``   out 3     always 001 (data, secure, privileged)
``M_AXI_WVALID``   out 1     write data valid
``M_AXI_WREADY``   in  1     write data ready
``M_AXI_WDATA``    out 64    write data
``M_AXI_WSTRB``    out 8     write strobes
``M_AXI_WLAST``    out 1     last beat of the burst
``M_AXI_BVALID``   in  1     write response valid
``M_AXI_BREADY``   out 1     write response ready
``M_AXI_BID``      in  3     write response ID
``M_AXI_BRESP``    in  2     write response
``M_AXI_ARVALID``  out 1     read address valid
``M_AXI_ARREADY``  in  1     read address ready
``M_AXI_ARID``     out 3     read ID, the reorder slot
``M_AXI_ARADDR``   out 32    read address, 8-byte aligned
``M_AXI_ARLEN``    out 8     beats minus one, 0 to 15
``M_AXI_ARSIZE``   out 3     always 3 (8 bytes)
``M_AXI_ARBURST``  out 2     always INCR
``M_AXI_ARLOCK``   out 1     always low
``M_AXI_ARCACHE``  out 4     always 0010
``M_AXI_ARPROT``   out 3     always 001
``M_AXI_RVALID``   in  1     read data valid
``M_AXI_RREADY``   out 1     read data ready
``M_AXI_RID``      in  3     read data ID
``M_AXI_RDATA``    in  64    read data
``M_AXI_RRESP``    in  2     read response
``M_AXI_RLAST``    in  1     last beat of the burst
``M_AXIS_TVALID``  out 1     pooled-vector stream valid
``M_AXIS_TREADY``  in  1     pooled-vector stream ready
``M_AXIS_TDATA``   out 128   four binary32 elements
``M_AXIS_TKEEP``   out 16    byte enables
``M_AXIS_TLAST``   out 1     last beat of a bag's vector
``M_AXIS_TUSER``   out 17    bag number and INVALID flag
``S_AXIS_TVALID``  in  1     gradient stream valid
``S_AXIS_TREADY``  out 1     gradient stream ready
``S_AXIS_TDATA``   in  128   four binary32 elements
``S_AXIS_TLAST``   in  1     last beat of a bag's gradient
``irq_done``       out 1     completion interrupt, level
``irq_error``      out 1     error interrupt, level
``QREQn``          in  1     Q-channel quiescence request, active low
``QACCEPTn``       out 1     Q-channel accept, active low
``QDENY``          out 1     Q-channel deny
``QACTIVE``        out 1     Q-channel activity
================== === ===== ===================================================

While the logic is in reset, ``S_AXIL_AWREADY``, ``S_AXIL_WREADY``,
``S_AXIL_ARREADY``, ``M_AXI_RREADY``, ``M_AXI_BREADY`` and ``S_AXIS_TREADY``
are low, and so is every valid output.

The LB build runs every job.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave holds one write and one read. It takes the write address and the
write data in either order or together and answers with BRESP once it has
both. When a write and a read are taken in the same cycle, the write takes
effect first. SLVERR is returned where the register map refuses an access.

AXI4 master
~~~~~~~~~~~

Read bursts use the reorder slot number as ARID, and an ID is not reused
before the last beat of its burst has returned, so at most eight read bursts
are outstanding. Read data of different IDs may return in any order and may
interleave beat by beat. Write bursts carry AWID 0 to 7, and the memory may
return write responses of different IDs in any order. Write data follows the
order of the write addresses, and a data beat may come before its address, as
AXI4 allows. No burst crosses a 4 KB boundary. WSTRB covers exactly the bytes
of the request, in pairs, because every request is a whole number of 2-byte
halfwords. A response other than OKAY is a bus error, for every request that
the burst serves.

Pooled-vector stream
~~~~~~~~~~~~~~~~~~~~

In LB, GATHER sends each bag's pooled vector on the ``M_AXIS`` port instead of
writing it to memory. POOLED is not used. Every bag from START to B - 1 sends
one packet, in bag order, an empty bag included. The values are those of
Loudi-EMB arithmetic, section LB pooling.

============= =================================================================
Signal        Content
============= =================================================================
TDATA         element e of the vector in beat ``floor(e / 4)``, bits
              ``[32 (e mod 4) + 31 : 32 (e mod 4)]``, binary32
TKEEP         four bits per element, high for elements below dim; TDATA
              bytes with TKEEP low are zero
TLAST         high on beat ``ceil(dim / 4) - 1``, the last of the packet
TUSER[15:0]   bag number b, the same on every beat of the packet
TUSER[16]     INVALID: low on every beat except the last beat of a vector
              that the failure of its job made invalid
============= =================================================================

A packet always has ``ceil(dim / 4)`` beats. The engine may leave idle cycles
between beats. A successful GATHER ends only after the receiver has taken
every packet of the job.

A GATHER that fails or is aborted does not wait for the receiver. Its bags
are processed as for any failure or abort, but once the job has nothing else
to do it ends, whether or not the receiver takes beats. What the stream then
carries is this:

- A valid and exact packet for every bag from START to COUNT - 1. The port
  holds up to two beats ahead of the receiver, so the receiver may take the
  end of the last of these packets after the status block has been written.
- Then at most one more packet, for bag COUNT, whose first beats had reached
  the port when the job ended. The port completes it on its own
  as soon as the receiver takes beats again, with unspecified data and
  INVALID set on its last beat. The packet keeps ``ceil(dim / 4)`` beats,
  TKEEP as above, TLAST on its last beat and the bag number in TUSER[15:0].
- Nothing else of the job. Every other vector is dropped.

A failure is found only when the job reaches the failing bag or request,
and reaching it can need the receiver to take the packets before it. A
receiver that stops taking beats therefore holds a GATHER that has not yet
failed, and CTRL.ABORT ends such a job. An abort or a failure while the
receiver keeps taking beats can cut a vector too. The only promise is that the packets of bags START to
COUNT - 1 are exact. While the port still owes the rest of a cut packet, an
LB GATHER fails with STREAM_ERROR (see GATHER, Checks). The next GATHER after
the packet has been completed runs normally. Other jobs are not held back by
the owed packet.

Gradient stream
~~~~~~~~~~~~~~~

In LB, BACKWARD takes the pooled gradient of each bag from the ``S_AXIS``
port. The accelerator sends one packet per bag from START to B - 1, in bag
order, including empty bags and a bag that is continued from a non-zero
START[20:16]. A packet has ``ceil(dim / 4)`` beats with the layout of the
pooled-vector stream. Elements past dim in the last beat are ignored.

A packet whose TLAST comes before its last beat, or is missing on it, fails
the job with STREAM_ERROR and ITEM = b. ``S_AXIS_TREADY`` is driven from a
flop. It is high while a BACKWARD needs gradients and the port has room for a
beat, and it is low in the cycle after the last beat of bag B - 1 or a
malformed beat has been taken. It is high at no other time, except in the
cycle of a stop and during the flush, as described below. The engine may take
the gradients of later bags before it applies earlier ones, and it takes
nothing beyond the packet of bag B - 1.

The packet of a bag with no lookup to apply is taken and dropped, and no
lookup waits for it. A BACKWARD that succeeds ends only after it has taken
the packet of bag B - 1. An abort stops the port at once, so an abort that
arrives after the last bag was released but before the packet of bag B - 1
has been taken fails the job with ABORTED. COUNT and LOOKUP then name the
first lookup not applied, as for every failure, which can be bag B.

A job that fails or is aborted stops the port in the cycle in which the
engine records the stop. ``S_AXIS_TREADY`` was set in the cycle before, so a
beat offered in the cycle of the stop may be taken. That beat is dropped as
under the flush and does not count as taken. If it is the last beat of bag
B - 1, the packet has not been taken, and an abort fails the job with
ABORTED as above. If it is malformed, it reports no STREAM_ERROR. From the
next cycle on ``S_AXIS_TREADY`` is low until STATUS.FLUSH raises it.

Gradient stream flush
~~~~~~~~~~~~~~~~~~~~~

Every failed LB BACKWARD sets STATUS.FLUSH when it ends, whatever its status
code. An abort, a bus error or a malformed packet stops the job without
waiting for gradient beats, and an incomplete bag is dropped with its lookups
not applied. A failed check of bag b takes effect once the bags before b have
been applied, so the job still takes their packets. While STATUS.FLUSH is
set, every beat is dropped and ``S_AXIS_TREADY`` is high, from the cycle
after the flag is set to the cycle after it is cleared. A beat taken in that
last cycle is dropped too. Software stops or
restarts the accelerator so that nothing more of the failed job arrives, then
writes 1 to CTRL.FLUSH_END, which clears STATUS.FLUSH. Software lets the
accelerator send gradients of a later BACKWARD only after it has read
STATUS.FLUSH as 0. The port closes in the cycle after the flag clears, which
is before the response of that read can arrive. A CTRL.FLUSH_END
write that takes effect in the cycle in which a failed job sets STATUS.FLUSH
leaves the flag set, so software writes it only after the job's status block
has been written. An LB BACKWARD that
starts while STATUS.FLUSH is set fails with STREAM_ERROR (ITEM zero, ERR_TAG
bits [31:24] zero) and reads nothing. This is its last check, after
TABLE_MISMATCH. In LQ, STATUS.FLUSH stays low and CTRL.FLUSH_END has no effect.
The Q-channel denies quiescence while STATUS.FLUSH is set (see Quiescence).

BACKWARD
--------

BACKWARD adds the pooled gradient of each bag into the slot of every row that
the bag looked up. Its descriptor words are those of GATHER. The bag list is
read and checked as in GATHER, and the job runs bags START to B - 1. In bag
START it applies the lookups from position START[20:16] on, and in every later
bag all of them.

The gradient of bag b has dim elements. In LQ, element e is the int32 at
``POOLED + (b * dim + e) * 4``, and the gradient of a bag with no lookup to
apply is not read. In LB it is the bag's packet on the gradient stream. The
contribution of a lookup and the slot arithmetic are given in Loudi-EMB
arithmetic, sections Gradient expansion and Slot accumulation.

Checks
~~~~~~

The checks run in the order given under Status block:

- Job words: BAGS[31:16] non-zero, START[15:0] above B, or START[15:0] equal
  to B with a non-zero START[20:16] give BAD_FIELD. So do OFFSETS or INDICES
  not 4-byte aligned, WEIGHTS not 2-byte aligned with POOL 2, and POOLED not
  4-byte aligned (LQ).
- Table descriptor: BASE, ROWS, dim and STRIDE as in GATHER, an optimizer
  field above 1, STATE not 4-byte aligned with Adagrad, and in LQ a non-zero
  LR[31:16] or a reserved OPTCFG bit give BAD_TABLE.
- TABLE_MISMATCH when the slot buffer holds another table's gradients.
- STREAM_ERROR when STATUS.FLUSH is set (LB).

During the job, a bag with more than 32 lookups fails with BAG_TOO_LONG and an
index not below ROWS with INDEX_RANGE, as in GATHER. A START[20:16] at or
above the lookup count of bag START applies nothing of that bag.

Applying bags
~~~~~~~~~~~~~

A bag is released when its length and every index have passed the checks and
its whole gradient has arrived. Its lookups are then applied one at a time in
position order. Each lookup finds its slot as described in Deduplication, and
its contribution is added to the slot. The results are those of applying
every lookup completely before the next, although the hardware overlaps them.

A lookup that finds its set full evicts a victim row. The victim is updated
with its slot's gradient exactly as UPDATE would update it, with the table's
optimizer parameters and the job's LFSR (SEED, word 8). The lookup waits
until the victim's row write-back, and for Adagrad its state word, are
acknowledged without error. Only then is the victim's way freed and given to
the lookup's row, so the victim's gradient stays in the slot buffer until it
is in memory. Victims are written back in the order of the lookups that evict
them, each only once the write-back of the one before it has been
acknowledged, so a bus error leaves at most one victim undefined, the
reported one. A row evicted and looked up again in the same job gets a new
slot, and its next update starts from the row as written.

BACKWARD results and failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On success COUNT = B and LOOKUP = 0. The slot buffer holds the accumulated
gradient of every row looked up since its last write-back, and every evicted
row has been updated in memory.

On failure, COUNT and LOOKUP name the first lookup that was not applied, as
bag COUNT and position LOOKUP within it. Every lookup of the job before it
has been applied exactly once, and none from it on. Software continues with
``START = COUNT + (LOOKUP << 16)`` after the resume.

- A failed check of a bag (BAG_TOO_LONG, INDEX_RANGE) stops the job before
  that bag.
- An abort takes effect at a bag boundary: a bag whose contributions have
  started is completed, evictions included, and no further bag starts. An
  abort after the last bag was released has no effect.
- After a bus error or a stream error no further lookup is applied.
- A failed job keeps every slot that has not been freed. A victim whose
  write-back was issued before the failure is completed and, when
  acknowledged without error, freed. This can also happen to the victim of a
  lookup that was not applied, and the testbench sees such write-backs on the
  bus. Its way then stays free, and the set's pointer advances by one as for
  every eviction, so a later lookup of the set that finds it full evicts the
  way after it. A victim whose write-back was not issued keeps its slot and
  gradient.
- A row whose write-back met a bus error is undefined in memory, together
  with its state word, and keeps its slot and gradient. Software restores the
  row and state word before it continues, and the next write-back of the slot
  applies the kept gradient to them.
- A lookup that would evict a held row is not applied, and the job fails
  with WRITE_ERROR for that row as given in UPDATE, Held rows. Software
  restores the row before it continues, as for a failed victim.

=========================================== ============== ===== ===============
Failure                                     Code           ITEM  ERR_TAG[31:24]
=========================================== ============== ===== ===============
bag longer than 32                          BAG_TOO_LONG   b     0x00
index out of range                          INDEX_RANGE    j     0x00
bus error reading the bag list of bag b     READ_ERROR     b     0x81
bus error reading the gradient of bag b     READ_ERROR     b     0x83
(LQ)
bus error reading victim row r              READ_ERROR     r     0x84
bus error reading the state word of r       READ_ERROR     r     0x85
bus error writing victim row r              WRITE_ERROR    r     0xC2
bus error writing the state word of r       WRITE_ERROR    r     0xC3
lookup evicts held row r, its row failed    WRITE_ERROR    r     0xC2
lookup evicts held row r, its state failed  WRITE_ERROR    r     0xC3
gradient packet of bag b malformed (LB)     STREAM_ERROR   b     0x00
abort                                       ABORTED        0     0x00
=========================================== ============== ===== ===============

For a read, ERR_ADDR holds the start address of the failing request, as in
GATHER, and a failed write reports as given in Write bursts. One victim is
read and written back at a time, so at most one victim fails. A victim whose
write-back was issued before another failure of the job can still fail after
it. Its bus error is then reported, as Write bursts gives, in place of the
abort, failed check, read error or stream error that came first, and COUNT
and LOOKUP still name the first lookup not applied.

Deduplication
-------------

The slot buffer holds 8,192 32-bit words. With P the row dimension rounded up
to a power of two, a slot holds P words and the buffer holds
``C = min(256, 8192 / P)`` slots in ``C / 4`` sets of four ways. Slot
``n = set * 4 + way`` holds element e of its row in word ``n * P + e``.

========= === === ==== ========
dim       P   C   Sets Set bits
========= === === ==== ========
8         8   256 64   6
9 to 16   16  256 64   6
17 to 32  32  256 64   6
33 to 64  64  128 32   5
65 to 128 128 64  16   4
========= === === ==== ========

The set of row r (16 bits) is the XOR of its set-bit-wide groups, starting
from bit 0, with the last group zero-extended:

========= ================================================================
Set bits  Set
========= ================================================================
6         ``r[5:0] ^ r[11:6] ^ {2'b00, r[15:12]}``
5         ``r[4:0] ^ r[9:5] ^ r[14:10] ^ {4'b0000, r[15]}``
4         ``r[3:0] ^ r[7:4] ^ r[11:8] ^ r[15:12]``
========= ================================================================

Every way has a valid bit and a row tag, and every set a 2-bit replacement
pointer. A lookup of row r in set s does exactly one of these:

- Hit: a valid way holds r. The lookup uses its slot.
- Miss with a free way: the lowest free way becomes valid with tag r, and the
  first contribution is written instead of added.
- Miss in a full set: the way at the pointer is the victim. When its
  write-back is acknowledged without error, the way is freed, the pointer
  advances by one modulo 4 and the way becomes valid with tag r.

A way is freed when the write-back of its row is acknowledged without error,
by an eviction or by UPDATE. Reset clears every valid bit and pointer, and
every UPDATE that passes its checks clears every pointer when it starts. The
slot buffer belongs to the table of the BACKWARD that made its first way
valid and to no table once every way is free. STATUS.SLOTS is high while any
way is valid. Software must not change the table descriptor of that table
while the slot buffer holds its gradients.

For rows of more than 32 elements the window is smaller than 256 rows: 128
rows for dim 33 to 64 and 64 rows for dim 65 to 128. This is a deviation from
the 256-row window of the requirements. We keep the 32 KB slot buffer, and
256 rows of 64 elements at 32 bits would need 64 KB.

UPDATE
------

UPDATE writes every gradient in the slot buffer to its row with the table's
optimizer and leaves the slot buffer empty.

==== ============== ==========================================================
Word Name           Meaning
==== ============== ==========================================================
8    SEED           LFSR seed
==== ============== ==========================================================

The table descriptor is checked as in BACKWARD, and an UPDATE of another
table than the one in the slot buffer fails with TABLE_MISMATCH and changes
nothing. With an empty slot buffer UPDATE completes with COUNT zero.

The job visits the valid slots in ascending slot number. For each one it
reads row r at ``BASE + r * STRIDE`` and, with Adagrad, the state word at
``STATE + r * 4``, computes the new row and state with the LFSR loaded from
SEED, and writes both back as one unit. The arithmetic is in Loudi-EMB
arithmetic, sections LQ optimizer and LB optimizer. SGD reads and writes no
state word. A slot is freed when its write-back is acknowledged without
error, and COUNT is the number of slots freed.

Up to eight rows, each with its state word, are written back at a time, and
one fewer for every held row (see Held rows below). So a row's write-back
starts only while fewer than 8 - H rows are being written, with H the number
of held rows. An abort or a bus error on a write starts no further row. An
abort after the last row has started has no effect, and the job completes
with OK. A row whose write-back had started is completed, and freed when
acknowledged without error.

A bus error on a write gives WRITE_ERROR for the burst whose error response
the engine took first, as in Write bursts, also when an abort came first.
The row of that burst is the reported row. Its contents and state word are
undefined and its slot keeps the gradient. Any other row whose write-back had
started and met a bus error is undefined in the same way, keeps its slot and
gradient, and becomes a held row. Every other slot not freed keeps its
gradient, and its row and state word are as before the job.

A bus error on the row or state word read of a row leaves the row and its
state word untouched. Every row visited before it is still written back,
unless a write error stops the job first, and is freed when acknowledged
without error. No row from the failing one on is written back. A held row
that the visit reaches ends the write-backs in the same way, and of a held
row and a failed read the one in the lower slot is reported. So the failing
row's slot and every valid slot above it stay occupied, and COUNT is the
number of slots below it that were freed. The failing row takes no LFSR step.

Reads of several rows can fail in one job. Row reads and state word reads
are separate clients, so their errors can arrive in any order, for example a
later row's read before an earlier row's state word read. The write-backs
then stop at the failing row in the lowest slot, and that row is reported,
whatever the order in which the errors arrived:

- The code is READ_ERROR and ITEM is its row number r.
- ERR_TAG[27:24] is 4 when its row read failed, also when its state word
  read failed as well, and 5 when only its state word read failed.
- ERR_ADDR is the start address of that read, ``BASE + r * STRIDE`` for the
  row and ``STATE + r * 4`` for the state word.
- The read errors of rows in higher slots are not reported. ERR_COUNT counts
  failed write requests only, so no read error changes it.

An abort and a read error of the same UPDATE can both end it, and the order
between them is free. The abort takes effect at the start of a row, but the
ports do not show when a row starts, and the rows ahead of the failing one may
still be issuing when its read fails. The job reports either READ_ERROR for
the failing row, as above, or ABORTED. With ABORTED, COUNT is some c no
larger than the number of valid slots below the failing row, the rows of the
lowest c slots are written back and freed, and every other slot keeps its
gradient, so a further UPDATE writes the rest.

A failed write-back always belongs to a row in a lower slot than the first
failing read or held row, because no row from that one on is written back.
The job then reports WRITE_ERROR for the first write burst that failed, as in
the table below and in Write bursts, and none of its read errors. The failing
rows that it does not report become held rows.

=========================================== ============== ===== ===============
Failure                                     Code           ITEM  ERR_TAG[31:24]
=========================================== ============== ===== ===============
bus error reading row r                     READ_ERROR     r     0x84
bus error reading the state word of r       READ_ERROR     r     0x85
bus error writing row r                     WRITE_ERROR    r     0xC2
bus error writing the state word of r       WRITE_ERROR    r     0xC3
held row r reached, its row request failed  WRITE_ERROR    r     0xC2
held row r reached, its state word failed   WRITE_ERROR    r     0xC3
abort                                       ABORTED        0     0x00
=========================================== ============== ===== ===============

Held rows
~~~~~~~~~

A held row is one whose write-back failed and that no report has named yet.
Only UPDATE makes held rows, because BACKWARD writes back one victim at a
time and reports the one that fails. An UPDATE reaches a held row when its
visit comes to the row's slot, and a BACKWARD when a lookup would evict it.
The job then reads and writes neither the row nor its state word, takes no
LFSR step for it and fails as for a failed read of that row. In UPDATE every
row visited before it is still written back and none from it on, and in
BACKWARD the lookup is not applied and the set's pointer does not advance.
The report has these values:

- The code is WRITE_ERROR and ITEM is the row number r.
- ERR_TAG[27:24] is 2 when the row's own write request had failed, also when
  its state word had failed as well, and 3 when only its state word had.
  ERR_TAG.BUS and ERR_TAG.WRITE are set as for that write.
- ERR_ADDR is the start address of that request, ``BASE + r * STRIDE`` for
  the row and ``STATE + r * 4`` for the state word.
- ERR_COUNT counts the write requests of this job that failed, so it is zero
  when the held row is the job's only failure.

The row is then no longer held. A held row counts as a failed write-back for
the choice between failures (Write bursts), with two exceptions. When a
write-back of the same job fails, the job reports that write error and the
row stays held. An UPDATE abort and a held row of the same UPDATE behave as
an abort and a read error, so the job reports either WRITE_ERROR for the held
row or ABORTED, and with ABORTED the row stays held. In UPDATE a held row and
a failed read both end the visit, so the one in the lower slot is reported.

At most seven rows are held at any time, because a job writes at most 8 - H
rows at once and reports one of those that fail. Reset clears the held rows
together with the slot buffer and its gradients.

Recovering from a write error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software keeps its own copy of every row and state word of the slot buffer,
as they were before the UPDATE, until an UPDATE completes with OK, because a
held row can be reported several jobs after the one whose write failed. After
WRITE_ERROR it restores the reported row and, with Adagrad, its state word
from that copy, writes CTRL.RESUME and runs UPDATE again. It repeats these
steps until an UPDATE completes with OK, and after READ_ERROR or ABORTED it
also resumes and runs UPDATE again. Each run writes back every slot not freed
up to the next held row and reports that row, so every held row is reported
in turn and every gradient reaches its row exactly once. Software runs no
GATHER, SELECT_PACK or MERGE of the table in the meantime, because those jobs
do not look for held rows and would read or overwrite undefined rows.

SELECT_PACK
-----------

SELECT_PACK forms the accumulated delta of a region of a table, selects the k
elements of largest magnitude, writes them as packets into the upload ring and
keeps everything else in the residual.

==== ============== ==========================================================
Word Name           Meaning
==== ============== ==========================================================
2    FIRST          [22:0] flat index of the region's first element
3    COUNT          [20:0] element count N, 1 to 2^20
4    K              [14:0] k, 0 to 16,384
5    RES_IN         residual-in array, 4-byte aligned
6    RES_OUT        residual-out array, 4-byte aligned
7    ROUND          round number, copied into every packet
8    PAYLOAD        [10:0] payload limit in bytes, 64 to 1,024
9    CLIP_NORM      clip norm C, used with CLIP
10   NOISE_BLOCK    noise block address, 8-byte aligned, used with NOISE
11   GRID           noise grid exponent G, used with NOISE
==== ============== ==========================================================

The control word's FMT chooses INT8 (0) or raw 16-bit values (1). Its CLIP
and NOISE bits are the options of section Clipping and noise, and with both
clear words 9 to 11 are ignored.

Region
~~~~~~

The flat index of element e of row r is ``r * dim + e``. Element i of the
region (i from 0 to N - 1) is flat index ``FIRST + i``, and its row and element
follow from that. Its current value is the 2-byte row element at
``BASE + row * STRIDE + 2 * element``, its snapshot the one at
``SNAP + row * STRIDE + 2 * element``, its residual-in the 32-bit word at
``RES_IN + 4 i`` and its residual-out the word at ``RES_OUT + 4 i``.
Residuals are int32 with the table's F fraction bits in LQ and binary32 in LB.
RES_IN and RES_OUT must not overlap each other, the table, the snapshot or the
upload ring. The engine does not check this.

Reserved bits of words 2, 3, 4 and 8, N of zero or above 2^20, k above
16,384, a misaligned RES_IN or RES_OUT, PAYLOAD outside 64 to 1,024 and an
UPQ_SLOT below ``24 + PAYLOAD`` give BAD_FIELD. The table descriptor is
checked for BASE, ROWS, dim and STRIDE as in GATHER and for SNAP 2-byte
aligned (BAD_TABLE). A region that ends past the table,
``FIRST + N > ROWS * dim``, then fails with INDEX_RANGE and ITEM zero as the
last of its checks, so the job writes nothing but its status block and
publishes no producer index.

Passes
~~~~~~

The delta pass reads the current values, snapshots and residual-in of the
region, writes acc to the residual-out array and takes the first histogram of
the keys. acc and the key are defined in Loudi-EMB arithmetic, section Delta
and key. Up to three more histogram passes read the residual-out array. The
emit pass reads it once more, builds the packets and rewrites the residual-out
word of every element it sends. To hide the boundary search, the engine may start
reading residual-out for the next pass before the search has decided whether
that pass runs, and drops what it read when it does not. A bus error on such
a read may fail the job with READ_ERROR. With k zero no such read is made.

Selection
~~~~~~~~~

Let nz be the number of non-zero keys of the region and ``m = min(k, nz)``.
The job sends exactly m elements: those that come first when the region is
ordered by key, descending, and then by region index, ascending. It sends
them in ascending region index. With m zero it sends nothing.

The number of histogram passes shows in the job's cost and status. Pass p
(p = 1 to 4) counts key bits ``[39 - 8p : 32 - 8p]`` of the non-zero keys
whose higher bits equal the prefix chosen by the earlier passes (every
non-zero key in pass 1). Let A be the number of non-zero keys already known to
lie above that prefix, zero in pass 1. After pass p the boundary bin is the
highest bin b for which A plus the counts of bins b and above is at least m.
When that sum is exactly m, or p is 4, no further histogram pass runs.
Otherwise b joins the prefix, A grows by the counts of the bins above b, and
pass p + 1 runs. With m zero only the delta pass runs, and the emit pass is
skipped.

Status word 14 of a SELECT_PACK holds the number of elements whose acc was a
NaN in bits [20:0] (always zero in LQ) and the number of histogram passes
completed in bits [26:24].

Packets
~~~~~~~

A packet is a 20-byte header, the payload and a CRC. Its fields are
little-endian.

=========== ====== ==============================================================
Offset      Bytes  Field
=========== ====== ==============================================================
0           1      MAGIC, 0x4C
1           1      VERSION, 0x01
2           1      TABLE, 0 to 7
3           1      FORMAT: bit 0 raw 16-bit values (FMT), bit 1 LB (bfloat16 or
                   binary32 data), other bits zero
4           4      ROUND, descriptor word 7
8           4      REGION, the flat index FIRST of the region's element 0
12          2      SEQ, packet number within the job, from 0
14          2      ENTRIES, entries in the packet, 1 to 512
16          2      LENGTH, payload bytes
18          2      SCALE, FP16 bits of the INT8 scale, zero for raw values
20          LENGTH payload
20 + LENGTH 4      CRC-32 of the header and payload
=========== ====== ==============================================================

A receiver identifies a packet by (TABLE, ROUND, REGION, SEQ) and drops a
packet whose identity it has seen, so a rerun job sends nothing twice.

The payload holds one entry per sent element in ascending region index. An
entry is the unsigned LEB128 encoding of its index delta (seven bits per
byte, least significant group first, bit 7 set on every byte but the last),
followed by its value: one int8 byte, or two bytes of int16 (LQ) or bfloat16
(LB). The delta of the first entry of every packet is its region index i, and
that of every later entry is i minus the region index of the entry before it,
so every packet decodes alone. A delta takes one to three bytes.

Entries are added in order. A packet closes when the next entry would take
its payload past PAYLOAD bytes, counting that entry with its delta from the
previous entry, and the entry then starts the next packet with its delta from
zero. The last packet closes after the last entry. The INT8 scale and values
of a packet are computed at its close from its own entries, as in Loudi-EMB
arithmetic, section Quantization.

The CRC-32 is the one of zlib (reflected polynomial 0xEDB88320, initial value
and final XOR 0xFFFFFFFF), over the header and payload. It is stored
little-endian right after the payload.

Upload ring
~~~~~~~~~~~

The ring has ``2^UPQ_COUNT`` slots of UPQ_SLOT bytes. Packet number p of the
ring (UPQ_PROD counts them modulo 2^16) is written at the start of slot
``UPQ_BASE + (p mod 2^UPQ_COUNT) * UPQ_SLOT``, followed by zero bytes up to
the next multiple of 8. The rest of the slot is not written.

The ring is full while ``(UPQ_PROD - UPQ_CONS) mod 2^16`` is
``2^UPQ_COUNT`` or more. Packet p is written only while
``(p - UPQ_CONS) mod 2^16`` is below ``2^UPQ_COUNT``, so while the ring is
full the packetizer waits, and the emit pass waits behind it. A write to
UPQ_CONS lets it continue. UPQ_PROD advances by one when the packet's own
writes have been acknowledged, in packet order. It is published at the end of every SELECT_PACK that passed its checks, as the
32-bit word ``UPQ_PROD`` (bits [31:16] zero) at UPQ_PADDR.

SELECT_PACK results and failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On success COUNT is the number of packets, UPQ_PROD has advanced by COUNT,
the residual-out array holds acc for every element not sent and the corrected
residual for every element sent, and the residual-in array, the table and the
snapshot are untouched.

A SELECT_PACK never writes its residual-in array. When a job that passed its
checks fails, COUNT is the number of packets published, status word 14 is
zero, the residual-out array and the ring slots past UPQ_PROD are undefined,
and the producer index is still published unless its own write failed. An
aborted SELECT_PACK also writes word 14 as zero. An abort takes effect at
once, also while the ring is full: no new read request, packet or correction
starts after it. Reads that the units had already requested still go out on
the bus, the bursts that already hold a reorder slot and up to three more
requests of 256 bytes per read client, and their data is dropped. Running the
same descriptor again after the resume is safe: it sends the same packets with
the same sequence numbers, and the receiver drops the ones it already has.

=========================================== ============== ===== ===============
Failure                                     Code           ITEM  ERR_TAG[31:24]
=========================================== ============== ===== ===============
region past the end of the table            INDEX_RANGE    0     0x00
bus error reading current values            READ_ERROR     i     0x86
bus error reading snapshots                 READ_ERROR     i     0x87
bus error reading residual-in or -out       READ_ERROR     i     0x88
bus error writing residual-out, delta pass  WRITE_ERROR    i     0xC4
bus error writing a packet                  WRITE_ERROR    i     0xC5
bus error writing a residual correction     WRITE_ERROR    i     0xC5
bus error writing the producer index        WRITE_ERROR    0     0xC6
abort                                       ABORTED        0     0x00
=========================================== ============== ===== ===============

For a read, i is the region index of the first element that the failing
request carries. A failed write reports as given in Write bursts.

Clipping and noise
~~~~~~~~~~~~~~~~~~

SELECT_PACK has two options for rounds with differential privacy. CLIP
bounds the L2 norm of every row's share of the upload, and NOISE adds an
integer noise sample on a grid to every element before selection. The engine
does not yet accept the two bits and refuses them with BAD_FIELD, as it
refuses every reserved control bit. The rest of this section gives the
behaviour that the options have.

With both bits clear SELECT_PACK is unchanged, bit for bit. The options
change three values of region element i:

- a_i is the value that the delta pass writes to residual-out. With CLIP
  clear it is acc_i. With CLIP set each row of the region is scaled so that
  its norm is at most C: a_i is acc_i when the row's sum of squares is at
  most C^2, and otherwise acc_i times the row's factor f_r, rounded toward
  zero, with f_r below C divided by the row's norm.
- y_i is the value that is keyed, selected, quantized and sent. With NOISE
  clear it is a_i. With NOISE set it is ``(round-half-even(a_i / 2^G) + z_i)
  * 2^G``, where z_i is the element's noise sample below.
- The corrected residual of a sent element is
  ``a_i + z_i * 2^G - deq(sent_i)``, with z_i zero when NOISE is clear, and
  an element not sent keeps a_i in residual-out. The part ``acc_i - a_i``
  that clipping removes is dropped.

The exact arithmetic of f_r, a_i, y_i and the corrected residual, in both
builds and for NaN and infinite elements, is in Loudi-EMB arithmetic,
section Clipping and noise. In LQ the residual invariant of section Error
feedback invariant there becomes, for a job with either option,
``a_i + z_i * 2^G = deq(sent_i) + residual-out_i`` for a sent element and
``residual-out_i = a_i`` for every other element, exactly.

Option words
^^^^^^^^^^^^

==== =========== ============================== ==============================
Word Name        LQ                             LB
==== =========== ============================== ==============================
9    CLIP_NORM   C, unsigned, in units of acc's C, binary32, positive and
                 least significant bit          finite (subnormals allowed)
10   NOISE_BLOCK noise block address, 8-byte    the same
                 aligned
11   GRID        G, unsigned, 0 to 24           G, two's complement, -126 to
                                                127
==== =========== ============================== ==============================

Words 9 and 11 are read as whole 32-bit values, so a set bit outside the
range of the table puts the value out of range. The noise grid is 2^G, in
acc's least significant bits in LQ. In LB every
non-zero multiple of 2^G up to the largest finite value is a normal binary32
number, because G is at least -126. Word 9 is used only with CLIP, and words
10 and 11 only with NOISE.

Noise block
^^^^^^^^^^^

The noise block holds the job's AES-128 key, a nonce and an alias table of
the noise magnitude, 1,048 bytes in all.

======== ===== ===============================================================
Offset   Bytes Field
======== ===== ===============================================================
0        16    KEY, key byte k at offset k (FIPS-197 byte order)
16       8     NONCE
24 + 8e  8     alias table entry e, e = 0 to 127
======== ===== ===============================================================

Entry e is read as the little-endian 64-bit word W_e. Its threshold is
``T_e = W_e[47:0]``, its alias ``A_e = W_e[54:48]``, and ``W_e[63:55]`` is
ignored.

Noise samples
^^^^^^^^^^^^^

The sample of an element depends only on KEY, NONCE, the control word's
TABLE and the element's flat index (section Region). The elements of flat
index 2j and 2j + 1 share the counter block of pair j, 16 bytes in FIPS-197
input order:

======== =======================================================
Bytes    Content
======== =======================================================
0 to 7   NONCE bytes 0 to 7
8        TABLE
9 to 11  zero
12 to 15 j as a 32-bit big-endian number
======== =======================================================

The output block is ``O = AES-128(KEY, counter block)``. Bytes 0 to 7 of O
give the sample of flat index 2j and bytes 8 to 15 that of 2j + 1. Each
eight-byte half is read as a 64-bit big-endian number H, its first byte most
significant, and gives:

- entry ``e = H[63:57]``, sign ``s = H[56]`` and ``u = H[47:0]``, with
  ``H[55:48]`` unused,
- ``|z| = e`` when ``u < T_e`` and ``|z| = A_e`` otherwise,
- ``z = -|z|`` when s is 1 and ``z = |z|`` otherwise, so z is 0 whatever s
  when ``|z|`` is 0.

So ``P(|z| = v)`` is the sum over the 128 entries of ``T_e / 2^48`` where
``e = v`` and of ``1 - T_e / 2^48`` where ``A_e = v``, divided by 128, and
for v above zero z is v and -v with equal probability. Software computes the
table from its distribution of ``|z|``. For the discrete Gaussian of standard
deviation sigma, ``P(|z| = 0)`` is the Gaussian's mass at 0 and
``P(|z| = v)`` twice its mass at v. An entry that keeps all its own mass has ``A_e = e``. For the sigma to
be 6 to 12 grid steps, software chooses G with 2^G between sigma / 12 and sigma / 6.

For example, with KEY bytes 0x00 to 0x0F, NONCE bytes 0xA0 to 0xA7, TABLE 2
and j = 0x105, the counter block is ``a0a1a2a3a4a5a6a7 02000000 00000105``
and O is ``dbdb323251693d2c a70e0431dee4e32b``. Flat index 522 gets e = 109,
s = 1 and u = 0x323251693D2C, and flat index 523 gets e = 83, s = 1 and
u = 0x0431DEE4E32B. With ``T_109 = 0x200000000000`` and ``A_109 = 4``, u is not
below the threshold, so z is -4 for flat index 522.

A rerun of the job therefore draws the same samples, two regions or two
tables under one key draw independent ones, and software must never use one
key and nonce for two rounds. The engine does not check this.

Passes and selection
^^^^^^^^^^^^^^^^^^^^

With NOISE set the engine reads the noise block once, after the job's checks
have passed, in requests of 256 bytes from the block's start, the last one
holding the remaining 24 bytes. The block is read whenever NOISE is set, also
with k zero, and the delta pass issues its first read only once every one of
these reads has returned.

The delta pass writes a_i to residual-out and keys the first histogram pass
with y_i. Every later histogram pass and the emit pass read a_i back from
residual-out and form y_i again with the same z_i. Section Selection applies
to the keys of y in place of acc, so exactly ``min(k, nz)`` elements are
sent, with nz the number of non-zero keys of y, and the tie rule and the
pass count are unchanged. The packets carry y_i quantized as in section
Packets, and the emit pass rewrites the residual-out word of every sent
element with its corrected residual. Status word 14 counts the elements whose
acc was a NaN. Such an element has a NaN a_i and y_i, its key is zero, and
it is never sent.

Checks
^^^^^^

The options add these checks, each failing with BAD_FIELD and ITEM zero:

- with CLIP, a C of zero in LQ, or a C that is not positive and finite in LB,
- NOISE without CLIP,
- with NOISE, a noise block address that is not 8-byte aligned,
- with NOISE, a G outside the range of the table above,
- with NOISE, ``C + 128 * 2^G`` above the largest magnitude that the job's
  value format sends without clamping, computed exactly: ``127 * 2^15`` for
  INT8 (both builds), 32,767 for LQ raw values and ``(2 - 2^-7) * 2^127``,
  the largest finite bfloat16, for LB raw values,
- with NOISE in LB, ``C / 2^G`` of 2^23 or more,
- with CLIP, a FIRST or an N that is not a multiple of the table's dim.

The first six are checked with the job's own words, ahead of the table
descriptor. The last needs dim, so it is checked after the table descriptor
has passed and before the region's end (INDEX_RANGE). A region of whole rows
is required because a row cut between two regions would be clipped in each
and could upload up to ``sqrt(2) * C``. The bound on ``C + 128 * 2^G`` keeps
every ``|y_i|`` within what the format sends, since ``|a_i| <= C`` and
``|z_i| <= 127``, so the noise is never clamped into the residual.

Failures
^^^^^^^^

The options add one failure to the table of section SELECT_PACK results and
failures:

=========================================== ============== ===== ===============
Failure                                     Code           ITEM  ERR_TAG[31:24]
=========================================== ============== ===== ===============
bus error reading the noise block           READ_ERROR     b     0x8A
=========================================== ============== ===== ===============

Here b is the byte offset within the block of the failing request (0, 256,
512, 768 or 1,024), and ERR_ADDR is the request's start address. No read of
the delta pass has been issued then, so this failure is reported before any
other except an abort that came first.

Everything else about failures, aborts and resets is as for SELECT_PACK
without the options. Residual-in is never written, the residual-out array
and the ring slots past UPQ_PROD are undefined after a failure, and the
noise block is only read. A failed, aborted or reset job run again from its
descriptor draws the same samples and sends the same packets with the same
sequence numbers.

MERGE
-----

MERGE brings a region of a table and of its snapshot to the new global model
that the server sends back after a round. Software places the server's
packets for the region in memory, one packet at the start of each slot of a
packet array, and queues MERGE after the round's SELECT_PACK with no training
job between the two.

==== ============== ==========================================================
Word Name           Meaning
==== ============== ==========================================================
2    FIRST          [22:0] flat index of the region's first element
3    COUNT          [20:0] element count N, 1 to 2^20
4    PACKETS        [20:0] packet count P, 0 to 2^20
5    PKT_BASE       address of slot 0, 8-byte aligned
6    PKT_STRIDE     [15:0] bytes from one slot to the next, a multiple of 8, at least 32
7    ROUND          round number that every packet must carry
8    SNAP_OUT       address of row 0 of the new snapshot, 2-byte aligned, table stride
==== ============== ==========================================================

The region is that of SELECT_PACK (section Region). Packet p (p from 0 to
P - 1) starts at ``PKT_BASE + p * PKT_STRIDE``. Element i of the region is
read from the snapshot at ``SNAP + row * STRIDE + 2 * element`` and written to
the table at ``BASE + row * STRIDE + 2 * element`` and to
``SNAP_OUT + row * STRIDE + 2 * element``. SNAP_OUT must not overlap the
table, the snapshot or the packet array, and the packet array must not
overlap the table or SNAP_OUT. The engine does not check this.

With g_i the dequantized value of the entry that names element i, MERGE
writes, for every element of the region:

- ``snapshot_i + g_i`` as Loudi-EMB arithmetic (section Downlink merge)
  gives it, where an entry names i,
- ``snapshot_i`` unchanged, bit for bit, where no entry names i,

to both the table and SNAP_OUT. It never writes the snapshot or the packets.
Software points the table descriptor's SNAP at SNAP_OUT once every region of
the table has merged, as it swaps the residual arrays, and merges a region
that the round leaves unchanged with P zero, which copies it. The control
word's FMT is not used.

Checks
~~~~~~

Reserved bits of words 2, 3, 4 and 6, N of zero or above 2^20, P above 2^20,
a PKT_BASE that is not 8-byte aligned, a PKT_STRIDE that is not a multiple
of 8 or is below 32, and a SNAP_OUT that is not 2-byte aligned give BAD_FIELD,
whatever P is. The table descriptor is checked as for SELECT_PACK
(BAD_TABLE), and a region that ends past the table then fails with
INDEX_RANGE and ITEM zero.

Packet reads
~~~~~~~~~~~~

Each pass reads slot p as its first ``min(PKT_STRIDE, 1,048)`` bytes, in
requests of 256 bytes from the slot start, the last request holding the
rest, and takes the slots in order. Bytes past the end of the packet
(``24 + LENGTH``) are read and ignored. A slot stride close to the size of
the packets therefore keeps both passes short. The packet layout is that of
SELECT_PACK (section Packets).

Check pass
~~~~~~~~~~

The first pass checks every packet without writing anything. Packet p passes
when every read of its slot returned without a bus error, each header field
holds what the table gives, in the order of the table, and its CRC-32 over
the header and payload equals the four bytes after the payload.

====== ======== ===========================================================
Reason Field    Packet p passes when
====== ======== ===========================================================
0x01   MAGIC    it is 0x4C
0x02   VERSION  it is 0x01
0x03   TABLE    it equals the control word's TABLE
0x04   FORMAT   bit 1 is 1 in LB and 0 in LQ, and bits [7:2] are zero (bit 0
                chooses INT8 or raw values per packet)
0x05   ROUND    it equals ROUND
0x06   REGION   it equals FIRST
0x07   SEQ      it equals p mod 2^16
0x08   ENTRIES  it is 1 to 512
0x09   LENGTH   it is at most 1,024 and ``24 + LENGTH`` is at most PKT_STRIDE
0x0A   SCALE    it is zero for raw values, and for INT8 values its FP16
                exponent field [14:10] is not 31 (the scale is finite)
0x0B   CRC      the CRC-32 is correct
====== ======== ===========================================================

The first packet that fails ends the job. A bus error on a read of its slot
gives READ_ERROR, and otherwise the first failing row of the table gives
BAD_PACKET with that reason. The job has then written nothing but its status
block. With every packet passed, the merge pass starts.

Merge pass
~~~~~~~~~~

The second pass reads the packets again, decodes their entries in order and
merges them into the region. The entries of packet p are decoded from the
start of its payload, with o the payload offset of the next entry:

- Entry j starts at o, which must be below LENGTH. Its delta is the LEB128
  group from o up to the first byte with bit 7 clear. A byte of the delta at
  or past LENGTH fails the packet with PAYLOAD (0x0D), and three bytes with
  bit 7 set fail it with DELTA (0x0C).
- The value follows the delta, one byte for INT8 and two for raw values, and
  must end at or before LENGTH (PAYLOAD).
- The region index of entry 0 is its delta, and that of every later entry is
  the previous index plus its delta. An index that is not above the index of
  the entry before it, in this packet or as the last entry of the packet
  before, fails with ORDER (0x0E). An index not below N fails with RANGE
  (0x0F).
- After ENTRIES entries, o must equal LENGTH (PAYLOAD).

An entry that breaks several of these rules fails with the first of them in
this list. A failing entry ends the job with BAD_PACKET, ITEM p and its
reason. A bus error on a read of slot p gives READ_ERROR instead, also when it
hits a later word of the slot than the failing entry. These failures come from
the server, because the CRC held. The table region and SNAP_OUT are then
undefined.

Each element of the region is written once to the table and once to
SNAP_OUT. The region is cut into requests, and each request is read from the
snapshot as one request and written as one request to the table and one to
SNAP_OUT:

- When STRIDE equals ``2 * dim`` (rows packed without padding), the region is
  one run of bytes in each of the three arrays. It is cut into requests of
  128 elements (256 bytes) from its first element, the last request holding
  the rest, so a request can span several rows.
- With any other STRIDE, each request is the part of one row that lies in
  the region.

The engine writes nothing outside the region.

MERGE results and failures
~~~~~~~~~~~~~~~~~~~~~~~~~~

On success COUNT is the number of entries merged (the sum of ENTRIES over the
packets), words 12 and 14 are zero, and the table and SNAP_OUT hold the new
values over the region. MERGE never writes the snapshot or the packet array.
On failure COUNT is zero, word 14 holds the reason code for BAD_PACKET and
zero otherwise, and the table region and SNAP_OUT are undefined, except after
a failure in the check pass, which leaves them untouched. Running the same
descriptor again after the resume gives the result that a first run would
have given, so a failed, aborted or reset MERGE is cured by a rerun. An
abort takes effect at once in either pass: no new read or write request
starts after it, and requests already made complete. An abort that arrives
after the merge pass has made its last request either ends the job with
ABORTED or has no effect, and the job then completes with OK. The order is
free, because the words of the last requests are still being merged.

=========================================== ============== ===== ===============
Failure                                     Code           ITEM  ERR_TAG[31:24]
=========================================== ============== ===== ===============
region past the end of the table            INDEX_RANGE    0     0x00
packet failing a check, either pass         BAD_PACKET     p     0x00
bus error reading slot p, either pass       READ_ERROR     p     0x89
bus error reading snapshots                 READ_ERROR     i     0x87
bus error writing a table row               WRITE_ERROR    r     0xC7
bus error writing a SNAP_OUT row            WRITE_ERROR    r     0xC8
abort                                       ABORTED        0     0x00
=========================================== ============== ===== ===============

For a read, ERR_ADDR is the start address of the failing request, and i is
the region index of the first element of a snapshot request. A failed write
reports as given in Write bursts. The check pass reports the first failing
packet. In the merge pass the failures of the packets, of the snapshot
reads and of the writes are reported in the order in which they reach the
command processor, and the order between them is free.

Ordering
--------

- Engine reads after engine writes: a read issued by the engine after one of
  its own writes was accepted returns the written data. Every read waits while
  it overlaps a write that has not been acknowledged.
- Publication: the status block is written only after every other write of
  the job is acknowledged, and CMD_CONS and the interrupt follow its
  acknowledgement.
- A doorbell during a job is recorded. The new entries run after the current
  job in ring order.
- A register write during a job follows the access rules of the register map.
  A refused write changes nothing.
- An abort during a FENCE wait ends the FENCE as above. An abort that meets
  the job's own failure reports the failure that came first, except that in
  UPDATE the order between an abort and a read error or a held row is free,
  and in UPDATE and BACKWARD a bus error on a row write-back is reported even
  after an abort (see UPDATE).
- Software must not change the memory a running job reads or writes.
- BACKWARD: a row evicted again in the same job is read for its next update
  only after the write-back of the previous update has been acknowledged,
  because the optimizer keeps a row in its entries from its read until that
  acknowledgement and never takes one row twice.
- SELECT_PACK: every histogram pass after the delta pass and the emit pass
  read residual-out words that an earlier pass wrote, and the emit pass
  rewrites words that it has read. The rule for engine reads after engine
  writes covers both, so each pass sees the previous one complete.
- Upload ring: a UPQ_CONS write is seen by the next room check, and a
  UPQ_PROD read returns the packets published so far.
- SELECT_PACK publication: the producer index word is written behind a
  write barrier that waits for every other write of the job, and the status
  block follows its acknowledgement, so a failure of the producer index write
  shows in the status block. CMD_CONS and the interrupt follow the status
  block's acknowledgement as for every job.
- LB streams: pooled vectors leave in bag order and gradient packets are
  taken in bag order.
- MERGE: the merge pass starts only after every packet has passed the check
  pass, so a failing check pass writes nothing but the status block. Its
  reads and writes touch different memory by the rule above, and their order
  is free.

Quiescence
----------

The chip's power controller uses the AMBA Q-channel. ``QREQn`` passes a
two-flop synchronizer. The engine is busy when any of these holds: a job is
running, CMD_CONS differs from CMD_PROD, a burst is outstanding on the bus,
the pooled-vector port holds a beat (LB), the slot buffer holds gradients,
the ring is halted, STATUS.FLUSH is set, or an enabled interrupt status bit is
set. ``QACTIVE`` is high exactly while the engine is busy.

STATUS.FLUSH is held only in the engine, so a power-off while it is set would
lose it, and the next BACKWARD would take the rest of the failed job's
gradient packets as its own. A request is therefore denied, and ``QACTIVE``
stays high, from the end of the failed BACKWARD until software writes
CTRL.FLUSH_END, also after CTRL.RESUME has released the ring. In LQ
STATUS.FLUSH is never set, and the rule has no effect.

When ``QREQn`` falls the engine answers once: with ``QDENY`` high if it is
busy, or with ``QACCEPTn`` low if it is not. A denial holds ``QDENY`` until
``QREQn`` rises. After an accept the engine is stopped: it starts no job,
keeps its registers and answers register accesses, and STATUS.QSTOP is high.
A doorbell while stopped raises ``QACTIVE``. When ``QREQn`` rises,
``QACCEPTn`` rises and the engine runs again. The power controller holds
``QREQn`` high while ``rst_n`` is low.

Clock gating
------------

Every unit has a clock gate of its own. The command processor, the register
block, the read engine, the write engine and the bus adapter run in every
job. The other units run only while a job that uses them runs, from the
start of the job to its completion, and otherwise only while they are still
busy. A unit that the running job does not use stays gated for the whole
job. While a descriptor is fetched no job runs, so the units of the job
before are gated as soon as they are idle.

================================= ====== ======== ====== =========== ===== =====
Unit                              GATHER BACKWARD UPDATE SELECT_PACK FENCE MERGE
================================= ====== ======== ====== =========== ===== =====
Index fetcher and deduplicator    yes    yes      yes
Pooling lanes                     yes
Gradient accumulator                     yes      yes
Optimizer                                yes      yes
Delta and feedback unit                                  yes               yes
Top-k selector                                           yes
Quantizer and packetizer                                 yes
Upload queue                                             yes
Downlink decoder                                                           yes
================================= ====== ======== ====== =========== ===== =====

BACKWARD uses the optimizer because it writes back the rows that it evicts.
In LB the pooling lanes' gate also opens while the pooled-vector port
completes a packet that a failed GATHER cut short, whatever job runs then.
A job that fails its checks runs none of its units, but their gates may
open while its status block is written.

Idle power
----------

Sixteen cycles after the last job completes, with no register access, every
unit clock gate is closed and every SRAM select is low.
