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

All multi-byte values in memory are little-endian.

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
within a burst. A write whose first or last word is only half covered sends
that halfword as a SINGLE transfer with HSIZE halfword. An ERROR response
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
STATUS           [0]     BUSY: a job is being fetched, run or completed
STATUS           [1]     HALTED: the ring stopped after a failed job
STATUS           [2]     QSTOP: the Q-channel is in its stopped state
STATUS           [3]     FENCE: a FENCE is waiting on its memory word
STATUS           [4]     SLOTS: the slot buffer holds gradients
STATUS           [11:8]  opcode of the running job, zero when idle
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

CMD_BASE, CMD_SIZE, TDESC_BASE and the UPQ configuration registers (all but
UPQ_CONS) can be written only while STATUS.BUSY is 0 and either CTRL.ENABLE
is 0 or the ring is halted. Any other write to them is refused. CMD_PROD,
UPQ_CONS, CTRL, IRQ_STATUS and IRQ_ENABLE can be written at any time.

The ERR registers describe the most recent failed job and keep their value
until the next failure or reset.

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
OP               [3:0]    1 GATHER, 2 BACKWARD, 3 UPDATE, 4 SELECT_PACK, 5 FENCE
TABLE            [6:4]    table number
IRQ              [7]      set IRQ_STATUS.DONE when the job completes without error
POOL             [9:8]    0 sum, 1 mean, 2 weighted sum (GATHER, BACKWARD)
FMT              [10]     SELECT_PACK value format, 0 INT8, 1 raw 16-bit
WAIT             [11]     FENCE waits on a memory word
reserved         [31:12]  zero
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

The layouts of UPDATE and SELECT_PACK are given with those jobs.

Status block
------------

The engine writes words 12 to 15 of the descriptor as one 16-byte write.

==== ====== ==================================================================
Word Name   Meaning
==== ====== ==================================================================
12   ITEM   failing lookup position, bag, row or element, zero on success
13   COUNT  GATHER and BACKWARD: first bag not completed (B on success);
            UPDATE: slots written back; SELECT_PACK: packets published;
            FENCE: reads made
14   LOOKUP BACKWARD: lookups of bag COUNT already applied, else zero
15   STATUS [7:0] status code, [11:8] opcode, [31] DONE (always 1)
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
0x0B STREAM_ERROR     a malformed gradient stream packet (LB)
0x0C UNSUPPORTED      this build does not implement the job
==== ================ =========================================================

Fields are checked in this order, and the first failing check gives the
code: OP, the reserved control bits and POOL (BAD_OPCODE, then BAD_FIELD),
the job's own words (BAD_FIELD), then the table descriptor (BAD_TABLE). A job
that fails a check reads and writes nothing but its status block. A bus error
on the descriptor or table descriptor read fails the job with READ_ERROR
(client 0, ITEM zero) and the status block is still written. A bus error on
the status block write fails the job with WRITE_ERROR (write client 0): the
entry is consumed, the ring halts and the ERR registers hold the failure.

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
8      residuals
====== ===================================== ======= ============================

A bus error sets ERR_TAG.BUS, sets ERR_TAG.WRITE for a write client and
puts the client's number in ERR_TAG[27:24]. Any other failure leaves bits
[31:24] zero and ERR_ADDR zero. ERR_TAG[23:0] always equals the status block's
ITEM.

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

ERR_ADDR holds the start address of the client request that met the
failure: the row address for a row, the vector's write request for a pooled
vector, and for the bag list the start of a read request of at most 256 bytes
that contains the failing word.

FENCE
-----

With WAIT 0 the FENCE completes at once with COUNT 0. With WAIT 1 it reads
the word at ADDR and completes with OK when ``(word & MASK) == VALUE``. Until
then it reads again INTERVAL cycles after each read returned. When LIMIT is
non-zero and LIMIT reads have not matched, it fails with FENCE_TIMEOUT. COUNT
is the number of reads made. A bus error on a read fails it with READ_ERROR
(ERR_TAG 0x80000000, ERR_ADDR = ADDR). An abort ends the wait with ABORTED once the read in flight, if
any, has returned. A misaligned ADDR with WAIT 1 gives BAD_FIELD. STATUS.FENCE
is high while the FENCE waits.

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
  the job's own failure reports the failure that came first.
- Software must not change the memory a running job reads or writes.

Quiescence
----------

The chip's power controller uses the AMBA Q-channel. ``QREQn`` passes a
two-flop synchronizer. The engine is busy when any of these holds: a job is
running, CMD_CONS differs from CMD_PROD, a burst is outstanding on the bus,
the slot buffer holds gradients, the ring is halted, or an enabled interrupt
status bit is set. ``QACTIVE`` is high exactly while the engine is busy.

When ``QREQn`` falls the engine answers once: with ``QDENY`` high if it is
busy, or with ``QACCEPTn`` low if it is not. A denial holds ``QDENY`` until
``QREQn`` rises. After an accept the engine is stopped: it starts no job,
keeps its registers and answers register accesses, and STATUS.QSTOP is high.
A doorbell while stopped raises ``QACTIVE``. When ``QREQn`` rises,
``QACCEPTn`` rises and the engine runs again. The power controller holds
``QREQn`` high while ``rst_n`` is low.

Idle power
----------

Sixteen cycles after the last job completes, with no register access, every
unit clock gate is closed and every SRAM select is low.
