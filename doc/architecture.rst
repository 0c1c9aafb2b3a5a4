Microarchitecture
=================

Loudi-EMB is one synchronous block on one clock (``clk``) with one active-low
asynchronous reset. The build-independent core ``ldm_core`` holds every unit.
The LQ top level ``ldm_lq_top`` adds the reset synchronizer, the APB slave
and the AHB-Lite master. The LB top level ``ldm_lb_top`` will add the AXI4-Lite
slave, the AXI4 master and the two AXI4-Stream adapters around the same core.

The core takes four parameters:

============== ======================== ========= =========
Parameter      Meaning                  LQ        LB
============== ======================== ========= =========
``ELEM_FMT``   row element format       0 (int16) 1 (bf16)
``LANES``      pooling lanes            2         4
``BUS_BYTES``  memory port data width   4         8
``BURST_BOUND`` burst boundary in bytes 1024      4096
============== ======================== ========= =========

Shared constants sit in ``rtl/include``: ``ldm_defs.vh`` (opcodes, status
codes, client numbers, channel widths), ``ldm_desc.vh`` (descriptor word and
field positions) and ``ldm_regs.vh`` (register offsets and fields).

Internal channels
-----------------

Every channel is a valid/ready handshake. A transfer happens in a cycle where
both are high. A sender never lowers valid or changes the payload while valid
is high and ready is low, and never waits for ready to raise valid. Every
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
``job_stop``      1     level, a bus error has failed the job; start no new work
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
``rd_rsp_err``     1       a bus error hit the burst that carried any byte of this word
================== ======= ===========================================================

A request of *n* bytes returns exactly ``ceil(n / BUS_BYTES)`` words, in the
client's own request order. Responses of different clients are independent.
A burst is issued on the memory port only once a reorder slot is reserved for
it, and the slot stays with the client until its last word has been handed
over, so the read engine never stalls the memory port on a slow client. A
client may lower ``rd_rsp_ready`` at any time.

Reorder slots are shared. A client may take a free slot only while the free
slots left after it would still cover every other client in ``job_rd_active``
that holds no slot, so every client of the running job can always make
progress (the generalization of the held-back last slot). ``LDM_RC_CMD`` is
never in ``job_rd_active``, because descriptor prefetch may wait for the end
of the job.

A read request waits in the read engine while any byte of any of its bursts
overlaps a valid hazard entry. The hazard vector is sampled in the cycle the
burst is issued on the memory port, and the write engine makes an entry
visible in the cycle after it accepts the write request, so a read requested
in any cycle after a write was accepted always sees that write.

Write client port
~~~~~~~~~~~~~~~~~

Every write goes through ``ldm_wr``. Client *c* uses slice *c* of ``wr_*``.

=================== ======= ===========================================================
Signal              Width   Meaning
=================== ======= ===========================================================
``wr_req_valid``    1       request
``wr_req_ready``    1       request accepted
``wr_req_addr``     32      byte address, bit 0 zero
``wr_req_bytes``    9       length in bytes, even, 2 to 256
``wr_req_item``     24      row, bag or element number, kept for error capture
``wr_req_more``     1       the next request of this client belongs to the same unit
``wr_req_barrier``  1       issue only after every earlier write of any client is acknowledged
``wr_dat_valid``    1       data word
``wr_dat_ready``    1       data word accepted
``wr_dat_data``     BUS_W   packed data: byte *i* of word *k* goes to ``addr + k * BUS_BYTES + i``
``wr_dat_last``     1       last data word of the request
``wr_ack_valid``    1       one pulse per request, in the client's request order
``wr_ack_err``      1       the request failed on the bus or was dropped after a stop
=================== ======= ===========================================================

A request of *n* bytes carries ``ceil(n / BUS_BYTES)`` data words, sent after
or together with the request. ``ldm_wr`` realigns them to the bus, splits
them into bursts and drives the byte strobes. A unit is a run of requests of
one client linked by ``wr_req_more`` (a row and its state word). Once the
first burst of a unit has been issued, the rest of the unit is issued even
after ``wr_stop``. A unit that has not started when ``wr_stop`` is high is
accepted, not issued, and acknowledged with ``wr_ack_err``.

The first failing write of a job is captured as ``wr_err_tag`` (client number
in bits ``[27:24]``, item in ``[23:0]``) and ``wr_err_addr`` (the request's
address), and ``wr_err_count`` counts failing requests. ``wr_err_clear`` from
the command processor clears all three at ``job_go``.

Hazard table
~~~~~~~~~~~~

``ldm_wr`` exports ``haz_valid``, ``haz_lo`` and ``haz_hi`` for its
``LDM_NHAZ`` entries. An entry covers the byte range ``[lo, hi)`` of one
accepted write request from the cycle after acceptance until its last
response has returned. The optimizer adds its held rows to the same check.

Memory port
~~~~~~~~~~~

The memory port between the engines and the bus adapter has AXI-like
channels. ``ar``/``aw`` carry an ID of 3 bits, a bus-aligned address and a
length of 1 to 16 beats (``len`` is beats minus one). A burst never crosses
``BURST_BOUND``. Read data may return in any order between IDs and may
interleave by beat. ``r_err`` and ``b_err`` flag a bus error. Write data
follows the order of ``aw``. The read engine uses the reorder slot number as
ID and never reuses an ID before its last beat has returned.

Lookup stream
~~~~~~~~~~~~~

``ldm_idx`` sends one entry per lookup to pooling, in the order of its row
requests on ``LDM_RC_ROW``, plus one entry with ``lk_empty`` for a bag with no
lookups. When it stops releasing bags, at the end of the job or early after an
abort, a check failure or ``job_stop``, it sends one final entry with
``lk_end`` that carries no row. Pooling finishes the job's bags up to that
entry and then reports.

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
collected in ``ldm_core`` as ``core_gate_en`` and every SRAM wrapper's select
is ORed into ``core_sram_sel_any``. The testbench observes these two signals
by hierarchical name.
