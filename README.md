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
links to a neural accelerator. The LQ build runs every job. The LB build runs
GATHER and FENCE so far; its BACKWARD, UPDATE and SELECT_PACK end with the
UNSUPPORTED status until their binary32 datapaths are built.

## Block diagram

```
     APB (LQ) or AXI4-Lite (LB)                       AHB-Lite (LQ) or AXI4 (LB)
         |                                                     ^
   +-----v------+   +---------+  job context  +---------------------------------+
   | apb_slv or |   | ldm_cmd |-------------->| ldm_idx (fetch, dedup) ldm_pool |---> pooled-vector
   | axil_slv,  |<->| ring,   |               | ldm_gacc  ldm_opt               |     stream (LB,
   | ldm_regs   |   | checks, |               | ldm_dfb ldm_topk ldm_pkt ldm_upq|     ldm_axis_out)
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
- BACKWARD (LQ): gradient scatter-add into a 32 KB slot buffer through a 4-way
  hashed deduplicator, with eviction inside the job (the victim's slot is
  freed only once its write-back is acknowledged) and bags applied whole.
- UPDATE (LQ): ascending flush of every occupied slot through SGD or row-wise
  Adagrad in fixed point, with the inverse square root from a table and one
  Newton step and stochastic rounding from a job-seeded LFSR.
- SELECT_PACK (LQ): delta and feedback, exact radix top-k with at most four
  histogram passes, packets with LEB128 index deltas, INT8 or raw values and
  CRC-32, and the upload ring.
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
`make formal` and `make mutants`. Other targets are listed by `make help`.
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

## Measured results

Each figure was measured by the make target named beside it, with the tools
given in `tools/README.rst`. Synthesis timing is the tool's own estimate
before placement.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| AHB cycles with a data phase, LQ GATHER of 32-lookup bags of 64-element rows, zero-wait memory | at least 90% | 99.9% | `make bw-lq` |
| AXI R-channel cycles with a beat, LB GATHER of 32-lookup bags of 64-element rows, 40 cycles of read latency | at least 85% | 99.1% aligned, 98.9% misaligned (at most 8 bursts in flight) | `make bw-lb` |
| LQ SELECT_PACK cycles against 1.1 x memory beats of the passes used + 500 | ratio at most 1.0, at most 4 histogram passes | worst ratio 0.945 (N 65,536, k 16,384); every point at most 4 passes | `make cost-lq` (see below) |
| Unit clock gates and SRAM selects 16 cycles after the last job | all low | all low on both builds | `make test-top` (`idle_power`), `make test-lb` |
| LQ top-level tests | all pass | 78 passed, 0 failed | `make test-top` |
| LB top-level tests, pooled vectors also recomputed with NumPy and ml-dtypes | all pass | 38 passed, 0 failed (37 tests and the NumPy check of 1,389 packets) | `make test-lb` |
| Unit testbenches: read engine on both bus widths, top-k, packetizer, slot pipeline, binary32 units against SoftFloat | all pass | 42, 35, 22, 43 and 13 passed, 0 failed | `make test` |
| Seeded LQ rounds of GATHER, BACKWARD, UPDATE and SELECT_PACK, bit-exact, packets decoded with their CRC checked | 200 pass | 200 passed, 0 failed (4.0 million cycles) | `make rounds` |
| Two SELECT_PACK regions of 2^20 elements of one table under one round | pass | passed (9.8 million cycles) | `make regions-lq` |
| Line and branch coverage of the LQ RTL over every LQ bench, and the test plan's cover points | 90% each, every point hit or excluded | 99.5% lines, 99.1% branches; 111 plan points hit, 3 excluded with reasons | `make coverage` |
| Formal proofs and bounded checks | pass | 12 tasks pass: 3 unbounded proofs (read-engine IDs and hazard, Q-channel), 1 cover, 8 bounded checks of depth 8 to 24 | `make formal` |
| One-line RTL faults (30 rows) | every row killed or settled, at most two waived | 25 killed, 3 proved equivalent by eqy, 2 waived (M08, M18) | `make mutants` |
| Murphi models of the read engine and the slot pipeline | pass, old slot rule deadlocks | as expected | `make model` |
| LQ synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +1.14 ns, no negative slack; 327,135 cells, 61,444 registers, 16 SRAM macros | `make synth` |
| LB synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +1.79 ns, no negative slack; 189,323 cells, 35,747 registers | `make synth-lb` |
| LQ synthesized netlist: rounds test, and control outputs known after reset from an unknown start | pass | rounds test passes (6 rounds); all 12 control outputs known in the 404 cycles after reset | `make gls` |
| Unit-by-unit layout of the LQ build | every net routed, no DRC violation, no negative slack at both corners, routed netlist equal to RTL | all 15 units pass; worst setup slack 3.16 ns, worst hold slack 0.09 ns (fast corner) | `make pnr` |

Notes on the figures:

- `make cost-lq` sweeps N from 1 to 2^20. It was run with the write engine
  as it lands, before the other RTL changes of this landing were merged. One
  run covered every point up to N 65,536 (worst ratio 0.945 at k 16,384), and the
  two N 2^20 points (k 16 and k 16,384, ratio 0.942 and 0.941) were run alone
  with `LDM_COST_POINT`, because the whole sweep takes over two hours on a
  loaded machine. Every point used at most four histogram passes.
- `make regions-lq` took about an hour (9.8 million cycles). It was run
  before the write engine's four-beat bursts; the same test at 2^12 elements
  per region runs in `make test-top` on the final RTL.
- Synthesis timing is the tool's own estimate before placement. `make pnr`
  lays out every unit of the LQ top alone, because the LQ netlist is far past
  the 40,000 cells up to which a block is laid out whole
  (`syn/pnr/README.rst`). Paths between units are timed only by `make synth`.

## Known issues

Every line below is a failing check, a missed target or a feature that is
not built, with its reason.

- The LB build runs GATHER and FENCE only. BACKWARD, UPDATE and SELECT_PACK
  end with UNSUPPORTED, because the binary32 accumulator, optimizer, delta
  unit and packetizer are not built. The gradient stream adapter
  (`ldm_axis_in`) is written and linted alone but not connected, so
  S_AXIS_TREADY stays low and STATUS.FLUSH stays zero. The LB selection cost
  and the idle power comparison on the LB netlist are therefore not measured,
  and design review rows R9 (mid-BACKWARD), R13 and S4 have no LB test.
- The LB build has no cover points and no mutant rows, its RTL is outside
  the line and branch coverage, the read-engine formal tasks run only with
  the LQ bus width, and it has no layout or gate-level run.
- The LB testbench repeats parts of the LQ one (its `main.cpp`, scenario
  helpers and parts of the bench class) instead of sharing them.
- The deduplication window is smaller than 256 rows for rows of more than 32
  elements: it is min(256, 8192 / P) rows with P the dimension rounded up to a
  power of two, so 128 rows at 64 elements and 64 rows at 128. The slot
  buffer is 32 KB, and 256 rows of 128 elements at 32 bits would need 128 KB.
  We keep the 32 KB figure and state the smaller window.
- Eight formal tasks are bounded, not proved: the read engine's beats, order,
  slots and words (depth 8 to 14), the write engine's hazard table (depth 10
  and 11) and the slot pipeline (depth 24). None of the read and write engine
  depths covers a whole 16-beat burst from request to retire with a colliding
  write, which takes about 25 cycles. k-induction with the invariants written
  so far did not finish in 10 minutes, abc pdr did not converge in 15, and
  the bounded runs slow steeply past depth 10 (`formal/README.rst`).
- The layout (`make pnr`) times each unit alone with port budgets of 30% of
  the period. The glue of `ldm_core` and `ldm_lq_top` is not laid out, and
  the PDK's DRC and LVS decks were run on no unit but the upload queue (DRC
  only). Hold repair adds many input buffers, because the minimum input
  delay is taken from an ideal clock edge.
- `make rounds` (26 minutes) and `make regions-lq` (about an hour) run
  outside CI. `rounds_short` (six rounds) and the regions test at 2^12
  elements run in `make test`.
- The optimizer takes about seven cycles per row at dimension 8. That keeps up
  with the AHB bus on LQ but would not keep LB's separate read and write
  channels busy.
- The SELECT_PACK status block follows the acknowledgement of the producer
  index word instead of sharing its barrier, which costs one write round trip
  per job (design review R12), so that a failed producer index write shows in
  the status block.
- STATUS[11:8] still shows the previous job's opcode while the next
  descriptor is fetched.
- In an UPDATE where a later row's read fails before an earlier row's state
  word read fails, the job reports the failure that came first in time, while
  write-backs stop at the earlier row. No test places two read errors so.
- The gate-level run uses one seed, no bound checkers and no power tests, and
  its start from X checks the control outputs only.
- `select_leb_boundary` runs close to the 600 s wall-clock limit of a
  top-level test on a heavily loaded machine.
