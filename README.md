# Loudi-EMB

Loudi-EMB is an embedding engine for a federated-learning edge chip on IHP
SG13G2 at 64 MHz. It gathers and pools embedding rows, scatter-adds gradients
with duplicate rows merged, applies SGD and row-wise Adagrad, and selects the
exact top k of a table region's accumulated deltas with error feedback, packed
into CRC-checked packets for the radio uplink. Software drives it through a
descriptor ring in memory and a few registers, so the engine's power domain
can be switched off between jobs.

Two builds come from one source tree. LQ holds int16 rows and masters an
AHB-Lite bus with APB configuration. LB holds bfloat16 rows with binary32
arithmetic and masters AXI4, with AXI4-Lite configuration and AXI4-Stream
links to a neural accelerator. Both builds run every job. The LQ build is
released as 1.0 (see Release 1.0 below); the LB build is not yet released.

## Block diagram

```
     APB (LQ) or AXI4-Lite (LB)                       AHB-Lite (LQ) or AXI4 (LB)
         |                                                     ^
   +-----v------+   +---------+  job context  +---------------------------------+
   | apb_slv or |   | ldm_cmd |-------------->| ldm_idx (fetch, dedup) ldm_pool |---> pooled-vector
   | axil_slv,  |<->| ring,   |               | ldm_gacc  ldm_opt               |     stream (LB,
   | ldm_regs   |   | checks, |               | ldm_dfb ldm_topk ldm_pkt ldm_upq|     ldm_axis_out)
   |            |   |         |               |                                 |<--- gradient stream
   |            |   |         |               |                                 |     (LB, ldm_axis_in)
   +------------+   | status  |               +------+-------------------+------+
 irq_done, irq_error+----+----+                read clients         write clients
 Q-channel <-> ldm_pwr   |                           |                   |
 (clock gate per    +----v---------------------------v--+   +------------v-----+
  unit, quiescence) | ldm_gather: bursts, 8-slot reorder |   | ldm_wr: bursts,  |
                    | buffer, realign, hazard check      |   | strobes, hazard  |
                    +-------------------+----------------+   | table, barriers  |
                                        |                    +--------+---------+
                                        +----------+------------------+
                                              memory port (IDs, bursts)
                                                   |
                                      ldm_ahb_mst (LQ) or ldm_axi_mst (LB)
```

## Features

- Descriptor ring with doorbell, read-ahead of the next descriptor, field
  checks with status codes, status block written back behind a write
  barrier, completion and error interrupts, abort, halt after an error and
  resume.
- GATHER of bags of up to 32 lookups with sum, mean (reciprocal table) and
  weighted sum, rows at any 2-byte alignment. LQ pools in int32 with
  saturation and writes the vectors to memory. LB pools bfloat16 rows in
  binary32 on four lanes and sends one AXI4-Stream packet per bag.
- FENCE on a masked memory word with interval and timeout.
- One read engine for every client: bursts of up to 16 beats inside the 1 KB
  (AHB) or 4 KB (AXI) boundary, eight shared reorder slots with a per-job
  reservation rule, realignment, and a hazard check against every write not
  yet acknowledged.
- One write engine: bursts (cut at four beats on AHB), byte strobes, hazard
  table, barriers, row write-backs issued as one unit, first-error capture
  with its tag.
- AHB-Lite master that keeps the next address phase in the current data
  phase across bursts, clients and directions. AXI4 master with a register
  slice on every channel, read data accepted in any order and interleaved
  between IDs, and write responses matched by ID. AXI4-Lite slave on the same
  register map as APB.
- BACKWARD: gradient scatter-add into a 32 KB slot buffer through a 4-way
  hashed deduplicator, with eviction inside the job (the victim's slot is
  freed only once its write-back is acknowledged) and bags applied whole. LQ
  reads the pooled gradients from memory and adds in int32 with saturation.
  LB takes them from the AXI4-Stream gradient port, checks each packet's
  length, adds in binary32 and flushes the stream after a failed job
  (STATUS.FLUSH, CTRL.FLUSH_END).
- UPDATE: ascending flush of every occupied slot through SGD or row-wise
  Adagrad, with the inverse square root from a table and one Newton step, and
  rows pipelined through fetch, update and write-back. LQ works in fixed point
  with stochastic rounding from a job-seeded LFSR. LB works in binary32 and
  rounds the row to bfloat16 to nearest even.
- SELECT_PACK: delta and feedback, exact radix top-k with at most four
  histogram passes, packets with LEB128 index deltas, INT8 or raw values and
  CRC-32, and the upload ring. In LB the deltas and residuals are binary32,
  the INT8 scale exponent runs from -24 to 15 and raw values are bfloat16.
- Shared binary32 units for the LB datapaths: a three-stage adder, a
  multiplier built from 16 x 16 pieces of two stages, and bfloat16 rounding.
- A clock gate per unit, opened only for the jobs that use the unit, SRAM
  selects only on access, and the AMBA Q-channel.

## Building and testing

The test command is:

```
make lint elab test
```

`.ci/run` installs the packages it needs (the Python packages of the tests go
under `build/pydeps`), runs the same steps and then `make coverage`,
`make formal` and `make mutants`. In a fresh clone with an empty HOME on the
eight-core build machine it took 29 minutes and reported 406 passed, 0 failed.
Other targets are listed by `make help`.
The synthesis, layout, simulation and equivalence tools are named only in
`tools/`, whose `README.rst` gives their versions and which tool runs each
step.

| Folder | Contents |
|---|---|
| `rtl/` | RTL (`core/`, `lq/`, `lb/`), file lists `ldm_lq.f` and `ldm_lb.f` (simulation), `ldm_lq_syn.f` and `ldm_lb_syn.f` (synthesis), include files, RAM and clock gate wrappers |
| `dv/` | reference model, bus and stream models, top-level testbenches of both builds, unit testbenches, bound checkers and cover points, gate-level runs, mutation flow |
| `doc/` | interface specification, arithmetic, microarchitecture, design review, test plan |
| `model/` | Murphi models of the read engine and the slot pipeline (`make model`) |
| `formal/` | formal proofs and bounded checks (`make formal`) |
| `syn/` | timing constraints, and the unit-by-unit layout flow (`syn/pnr`) |
| `sw/` | C register header |
| `tools/` | everything that names the team's tools |

## Release 1.0

Release 1.0 is the LQ build at commit `66e22cf` (tag `lq-1.0`). Every target
in the table below ran on that one tree and passed. The LB build is not part
of the release.

| Figure | Target | Measured on the release tree | Make target |
|---|---|---|---|
| Unit-by-unit layout of the LQ build | every net routed, no DRC violation, no negative slack at both corners, routed netlist equal to RTL | all 15 units pass; worst setup slack 3.16 ns (slow corner), worst hold slack 0.09 ns (fast corner); every routed netlist proved equal | `make pnr` |
| LQ synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +1.14 ns; 327,135 cells, 61,444 registers, 16 SRAM macros | `make synth` |
| LQ synthesized netlist: rounds test, and control outputs known after reset from an unknown start | pass | rounds test passes (6 rounds); all 12 control outputs known in the 404 cycles after reset | `make gls` |
| Seeded LQ rounds of GATHER, BACKWARD, UPDATE and SELECT_PACK, bit-exact, packets decoded with their CRC checked | 200 pass | 200 passed, 0 failed (4.0 million cycles) | `make rounds` |
| LQ SELECT_PACK cycles against 1.1 x memory beats of the passes used + 500, N from 1 to 2^20 | ratio at most 1.0, at most 4 histogram passes | 10 points in one run; worst ratio 0.945 (N 65,536, k 16,384); N 2^20 at 0.942 and 0.941; every point at most 4 passes | `make cost-lq` |
| AHB cycles with a data phase, LQ GATHER of 32-lookup bags of 64-element rows, zero-wait memory | at least 90% | 99.9% | `make bw-lq` |
| Line and branch coverage of the LQ RTL over every LQ bench, and the test plan's cover points | 90% each, every point hit or excluded | 99.5% lines, 99.1% branches; 111 plan points hit, 3 excluded with reasons | `make coverage` |
| Formal proofs and bounded checks | pass | 12 tasks pass: 3 unbounded proofs (read-engine IDs and hazard, Q-channel), 1 cover, 8 bounded checks of depth 8 to 24 | `make formal` |
| One-line RTL faults (30 rows) | every row killed or settled, at most two waived | 25 killed (one by an added test), 3 proved equivalent, 2 waived (M08, M18) | `make mutants` |

## Measured results on this tree

The tree has moved on from the release: the LB build now runs BACKWARD,
UPDATE and SELECT_PACK, and the shared units changed with it (the
optimizer's pipeline, the flush path of the registers and the command
processor, the selector's end of a cut stream). The targets below ran on this
tree.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| LQ top-level tests | all pass | 79 passed, 0 failed | `make test-top` |
| LB top-level tests, with pooled vectors and SELECT_PACK jobs recomputed with NumPy and ml-dtypes and every BACKWARD and UPDATE write-back with SoftFloat | all pass | 76 passed, 0 failed: 73 tests, the NumPy check of 1,412 pooled vectors and of 47 SELECT_PACK jobs with 186 packets, and the SoftFloat check of 6,281 row write-backs, 0 differ in each | `make test-lb` |
| Unit testbenches: read engine on both bus widths, top-k and packetizer on both builds, slot pipeline on both builds, binary32 units and LB optimizer arithmetic against SoftFloat | all pass | read engine 42, top-k 36 (LQ) and 23 (LB), packetizer 22 and 22, slot pipeline 43 and 32, binary32 units 13, LB optimizer arithmetic 9; 0 failed | `make test` |
| AHB cycles with a data phase, LQ GATHER as above | at least 90% | 99.9% | `make bw-lq` |
| AXI R-channel cycles with a beat, LB GATHER of 32-lookup bags of 64-element rows, 40 cycles of read latency | at least 85% | 99.1% aligned, 98.9% misaligned (at most 8 bursts in flight) | `make bw-lb` |
| LB SELECT_PACK cycles against 1.1 x memory beats (read and write beats of 8 bytes added) of the passes used + 500, N from 1 to 2^20 | ratio at most 1.0, at most 4 histogram passes | 10 points; worst ratio 0.899 (N 65,536, k 16); N 2^20 at 0.898 and 0.896; every point at most 4 passes | `make cost-lb` |
| UPDATE cycles per row, 256 rows, doorbell to status block | no target in the requirements | LQ zero-wait: 8.37 (dim 8 SGD), 10.40 (dim 8 Adagrad), 129.5 and 131.5 (dim 128), AHB 97% to 99% busy. LB: 7.4 and 12.4 at dim 8 behind 40 cycles of read latency, 2.5 and 6.6 behind 4 cycles; 34.4 to 40.1 at dim 128 | `make opt-rate` |
| Seeded LQ rounds as above | 200 pass | 200 passed, 0 failed (4.0 million cycles) | `make rounds` |
| Seeded LB rounds of all four jobs, bit-exact, packets decoded with their CRC checked and recomputed with NumPy | 200 pass | 200 passed, 0 failed (1.3 million cycles); NumPy check of 200 jobs and 620 packets, 0 differ | `make rounds-lb` |
| Line and branch coverage of the LQ RTL, and the test plan's cover points | 90% each, every point hit or excluded | 99.0% lines, 98.5% branches; 111 plan points hit, 3 excluded with reasons | `make coverage` |
| Formal proofs and bounded checks | pass | 27 tasks pass: 10 unbounded proofs (read-engine IDs and hazard on both bus widths, Q-channel, AXI4 register slice, AXI4 master read, write and write order, pooled-vector packets), 3 covers, 14 bounded checks of depth 8 to 26 | `make formal` |
| One-line RTL faults | every row killed or settled, at most two waived | 52 rows: 43 killed, 2 killed by an added test, 4 proved equivalent, 2 waived (M08, M18), 1 open (M43) | `make mutants` |
| Murphi models of the read engine and the slot pipeline (both adder depths) | pass, old slot rule deadlocks | as expected | `make model` |
| LQ synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +1.04 ns; 327,001 cells, 61,337 registers | `make synth` |
| LB synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +1.10 ns; 531,838 cells, 89,939 registers | `make synth-lb` |
| LQ synthesized netlist: rounds test and start from X | pass | both pass | `make gls` |
| Unit-by-unit layout of the LQ build | as in the release | all 15 units pass; worst setup slack 3.16 ns (slow corner), worst hold slack 0.09 ns (fast corner); every routed netlist proved equal | `make pnr` |
| Unit clock gates and SRAM selects 16 cycles after the last job | all low | all low on both builds | `make test-top` (`idle_power`), `make test-lb` |

Notes on the figures:

- Synthesis timing is the tool's own estimate before placement. `make pnr`
  lays out every unit of the LQ top alone, because the LQ netlist is far past
  the 40,000 cells up to which a block is laid out whole
  (`syn/pnr/README.rst`). Paths between units are timed only by `make synth`.
- `make cost-lq` and `make cost-lb` run each point of the sweep in a process
  of its own, `JOBS` at a time. On the release tree `make cost-lq` took 1
  hour 52 minutes on a loaded machine.
- The LB cost counts 8-byte beats of the read and the write channel together,
  with 4 cycles of read latency. Counted on the read channel alone, points
  from N 8,192 up would exceed the allowance (ratio up to about 1.3), because
  the engine overlaps few of its writes with its reads.
- `make model` was run on the final slot pipeline of each build; the LB run
  has five lookups instead of six to stay within its time limit.

## Known issues

Every line below is a failing check, a missed target or a feature that is
not built, with its reason.

- The LB build is not released. It has no layout and no gate-level run, its
  RTL is outside the line and branch coverage, and it has no cover points of
  its own. The idle power of the LB netlist is not compared with the LQ one.
- The layout (`make pnr`) times each unit alone with port budgets of 30% of
  the period. The glue of `ldm_core` and `ldm_lq_top` is not laid out, and
  the PDK's DRC and LVS decks were run on no unit but the upload queue (DRC
  only). Hold repair adds many input buffers, because the minimum input
  delay is taken from an ideal clock edge.
- An LB Adagrad UPDATE at dim 8 takes 6.6 cycles per row behind 4 cycles of
  read latency, with the read channel 47% busy, so it is not bus-bound. The
  write engine takes whichever queued request already has its data, so the
  optimizer keeps a row and its state word together by holding the next row
  until the state word has been taken. The write engine's checker asserts
  that a row and its state word leave as one unit, but the engine itself
  does not enforce it.
- UPDATE and BACKWARD reserve a reorder slot for the state-word client with
  SGD as well, so seven of the eight read IDs carry rows. Behind 40 cycles of
  read latency this bounds an LB SGD UPDATE at dim 8 to 7.4 cycles per row.
- The LB selection cost counts read and write beats together. On the read
  channel alone, points from N 8,192 up would exceed the allowance.
- STATUS.FLUSH is not a Q-channel busy condition. A power-off after RESUME
  without CTRL.FLUSH_END loses the flag.
- LB holds gradients twice: two bags in the stream adapter and four in the
  accumulator, in eight 256 x 32 macros that are partly empty.
- Fourteen formal tasks are bounded, not proved: the read engine's beats,
  order, slots and words on both bus widths (depth 8 to 14), the write
  engine's hazard table (depth 10 and 11) and the slot pipeline of both builds
  (depth 24 and 26). None of the read and write engine depths covers a whole
  16-beat burst from request to retire with a colliding write, which takes
  about 25 cycles. k-induction with the invariants written so far did not
  finish in 10 minutes, abc pdr did not converge in 15, and the bounded runs
  slow steeply past depth 10 (`formal/README.rst`).
- Mutant M43 (LB pooling reciprocal for a bag count of 0 or above 32, which
  no bag reaches) survives and is open in `dv/mutants/known_issues.tsv`;
  equivalence cannot be proved on the unit alone, whose ports allow such a
  count. M19 was taken out of the table, because its line now chooses
  between the LQ and LB quantizers and the mutant no longer builds. A
  `MUTANTS_ROWS` filter that names no row runs every row.
- `make formal` sets no time limit on a task, so a proof that never closes
  holds the target until it is stopped.
- The LB testbench repeats parts of the LQ one instead of sharing them: its
  `main.cpp`, scenario helpers and parts of the bench class, and much of the
  SELECT_PACK and training test code (`dv/tb_lb/tests_select.cpp`,
  `select_lb.*` and `tests_train.cpp` against their `dv/tb_top`
  counterparts). The LB slot and optimizer benches repeat parts of the LQ
  slot and binary32 benches in the same way.
- The deduplication window is smaller than 256 rows for rows of more than 32
  elements: it is min(256, 8192 / P) rows with P the dimension rounded up to a
  power of two, so 128 rows at 64 elements and 64 rows at 128. The slot
  buffer is 32 KB, and 256 rows of 128 elements at 32 bits would need 128 KB.
  We keep the 32 KB figure and state the smaller window.
- `make rounds` (over an hour on a loaded machine), `make rounds-lb`,
  `make cost-lq`, `make cost-lb` and `make regions-lq` run outside CI.
  `make regions-lq` (two regions of 2^20 elements, about an hour) was last run
  before the write engine's four-beat bursts and not on the release tree; the
  same test at 2^12 elements per region runs in `make test-top`.
- The Murphi run of the LB slot pipeline has five lookups instead of six,
  because six took over five minutes; the six-lookup run (689,395 states, no
  error) was made outside `make model`.
- The SELECT_PACK status block follows the acknowledgement of the producer
  index word instead of sharing its barrier, which costs one write round trip
  per job (design review R12), so that a failed producer index write shows in
  the status block.
- STATUS[11:8] still shows the previous job's opcode while the next
  descriptor is fetched.
- In an UPDATE where a later row's read fails before an earlier row's state
  word read fails, the job reports the failure that came first in time, while
  write-backs stop at the earlier row. No test places two read errors so.
- In LB the testbench accepts ITEM and ERR_ADDR of a SELECT_PACK bus error
  anywhere in the failing AXI burst, because the whole burst fails. No test
  wraps UPQ_PROD at 2^16 or counts NaNs near 2^20.
- The gate-level run uses one seed, no bound checkers and no power tests, and
  its start from X checks the control outputs only.
- `select_leb_boundary` runs close to the 600 s wall-clock limit of a
  top-level test on a heavily loaded machine.
