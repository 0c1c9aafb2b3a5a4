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
links to a neural accelerator.

## Block diagram

```
        APB                                                 AHB-Lite
         |                                                     ^
   +-----v------+   +---------+  job context  +---------------------------------+
   | apb_slv    |   | ldm_cmd |-------------->| ldm_idx (fetch, dedup) ldm_pool |
   | ldm_regs   |<->| ring,   |               | ldm_gacc  ldm_opt               |
   +------------+   | checks, |               | ldm_dfb ldm_topk ldm_pkt ldm_upq|
 irq_done, irq_error| status  |               +------+-------------------+------+
                    +----+----+                read clients         write clients
 Q-channel <-> ldm_pwr   |                           |                   |
 (clock gates,      +----v---------------------------v--+   +------------v-----+
  quiescence)       | ldm_gather: bursts, 8-slot reorder |   | ldm_wr: bursts,  |
                    | buffer, realign, hazard check      |   | strobes, hazard  |
                    +-------------------+----------------+   | table, barriers  |
                                        |                    +--------+---------+
                                        +----------+------------------+
                                              memory port (IDs, bursts)
                                                   |
                                              ldm_ahb_mst
```

## Features

- Descriptor ring with doorbell, read-ahead of the next descriptor, field
  checks with status codes, status block written back behind a write
  barrier, completion and error interrupts, abort, halt after an error and
  resume.
- GATHER of bags of up to 32 lookups with sum, mean (reciprocal table) and
  weighted sum, int32 saturation, rows at any 2-byte alignment.
- FENCE on a masked memory word with interval and timeout.
- One read engine for every client: bursts of up to 16 beats inside the 1 KB
  (AHB) or 4 KB (AXI) boundary, eight shared reorder slots with a per-job
  reservation rule, realignment, and a hazard check against every write not
  yet acknowledged.
- One write engine: bursts, byte strobes, hazard table, barriers, row
  write-backs issued as one unit, first-error capture with its tag.
- AHB-Lite master that keeps the next address phase in the current data
  phase across bursts, clients and directions.
- BACKWARD: gradient scatter-add into a 32 KB slot buffer through a 4-way
  hashed deduplicator, with eviction inside the job (the victim's slot is
  freed only once its write-back is acknowledged) and bags applied whole.
- UPDATE: ascending flush of every occupied slot through SGD or row-wise
  Adagrad in LQ fixed point, with the inverse square root from a table and
  one Newton step and stochastic rounding from a job-seeded LFSR.
- SELECT_PACK: delta and feedback, exact radix top-k with at most four
  histogram passes, packets with LEB128 index deltas, INT8 or raw values and
  CRC-32, and the upload ring.
- Clock gate per unit, SRAM selects only on access, and the AMBA Q-channel.

## Building and testing

The test command is:

```
make lint elab test
```

`.ci/run` installs the packages it needs, runs the same steps and then
`make coverage`, `make formal` and `make mutants`. Other targets are listed
by `make help`. The synthesis, layout, simulation and
equivalence tools are named only in `tools/`, whose `README.rst` gives their
versions and which tool runs each step.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file lists `ldm_lq.f` (simulation) and `ldm_lq_syn.f` (synthesis), include files, RAM and clock gate wrappers |
| `dv/` | reference model, bus models, top-level and unit testbenches, bound checkers, mutation flow |
| `doc/` | interface specification, arithmetic, microarchitecture, design review |
| `model/` | Murphi models of the read engine and the slot pipeline (`make model`) |
| `syn/` | timing constraints |
| `sw/` | C register header |
| `tools/` | everything that names the team's tools |

## Measured results

Each figure was measured by the make target named beside it, on the LQ
build, with the simulator given in `tools/README.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| AHB cycles with a data phase, GATHER of 32-lookup bags of 64-element rows, zero-wait memory | at least 90% | 99.9% | `make bw-lq` |
| SELECT_PACK cycles against 1.1 x memory beats of the passes used + 500, N from 1 to 2^20 | ratio at most 1.0, at most 4 histogram passes | worst ratio 1.013 at N 65,536 and k 16,384, every other point below 1.0; 4 passes at most | `make cost-lq` |
| Unit clock gates and SRAM selects 16 cycles after the last job | all low | all low | `make test-top` (`idle_power`) |
| Top-level tests (GATHER, FENCE, ring, errors, Q-channel, BACKWARD, UPDATE, SELECT_PACK, rounds) | all pass | 60 passed, 0 failed | `make test-top` |
| Unit testbenches (read engine on both bus widths, top-k, packetizer, slot pipeline) | all pass | 42, 35, 22 and 43 passed, 0 failed | `make test` |
| Seeded rounds of GATHER, BACKWARD, UPDATE and SELECT_PACK, bit-exact, packets decoded with their CRC checked | 200 pass | 200 passed, 0 failed (4.1 million cycles) | `make rounds` |
| Line and branch coverage of the RTL over every bench | 90% each | 95.7% lines, 99.2% branches | `make coverage` |
| One-line RTL faults (25 rows) | every row killed or settled | 18 killed, 1 killed by an added test, 2 proved equivalent, 2 waived, 2 open (M23, M24) | `make mutants` |
| Bounded proofs of the read engine and the slot pipeline | pass | 8 tasks pass, depths 4 to 24 | `make formal` |
| Murphi models of the read engine and the slot pipeline | pass, old slot rule deadlocks | as expected | `make model` |
| Synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack -0.89 ns, total -19.3 ns, all in the accumulator lanes; 322,260 cells, 60,848 registers | `make synth` |
| Layout of each LQ unit at 64 MHz, slow and fast corners, and equivalence of each routed netlist | every net routed, no DRC violation, no negative setup or hold slack, proved equal | all 15 units pass; worst setup slack 2.92 ns, worst hold slack 0.09 ns | `make pnr` |

Synthesis timing is the tool's own estimate before placement. The LQ
netlist is far past the 40,000 cells up to which a block is laid out whole,
so `make pnr` lays out every unit of the LQ top alone, from one flow
configuration and one set of unit constraints (`syn/pnr/README.rst`).

## Known issues

Every line below is a failing check, a missed target or a feature that is
not built, with its reason.

- The LB build is not built: `ldm_lb_top`, the AXI4 master, the AXI4-Lite
  slave, the two AXI4-Stream adapters and the bfloat16 and binary32 datapaths
  of pooling, the accumulator, the optimizer, the delta unit and the
  packetizer. The LB targets (85% of R beats on gather, the LB selection cost
  and the idle power comparison on the LB netlist) are therefore not
  measured, and the design review rows that need LB (R9, R13, R14, S4) have
  no test.
- The deduplication window is smaller than 256 rows for rows of more than 32
  elements: it is min(256, 8192 / P) rows with P the dimension rounded up to a
  power of two, so 128 rows at 64 elements and 64 rows at 128. The slot
  buffer is 32 KB, and 256 rows of 128 elements at 32 bits would need 128 KB.
  We keep the 32 KB figure and state the smaller window.
- The gate-level test of the synthesized netlist from X is not written.
  Paths between units are timed only by the synthesis estimate of the full
  design, since `make pnr` lays out and times each unit alone.
- Two mutant rows of the accumulator are open and listed in
  `dv/mutants/known_issues.tsv`, which `make mutants` reports and does not
  run: M23 survives the training tests (only operand isolation is lost), and
  M24 is equivalent by zero extension but neither eqy nor a Yosys structural
  proof finished on it. The other 23 rows run in CI and are killed, proved
  equivalent or waived (`dv/mutants/README.rst`).
- The formal step is bounded only. abc pdr closed none of the properties, and
  the read engine's hazard task reaches depth 4 only, because step 4 had not
  finished after ten minutes. The write engine's hazard table has no proof.
- The LQ selection cost misses its target at one point of `make cost-lq`:
  N 65,536 with k 16,384 took 539,466 cycles against 532,396 allowed (ratio
  1.013). Every other point, N from 1 to 2^20, is below its allowance, and
  no region needed a fifth histogram pass. The emit pass writes 16,384
  scattered residual corrections as small write requests, and the write
  engine then issued one request every other cycle. It now takes requests
  back to back; the sweep has not been measured again since that change.
- Synthesis misses 64 MHz by 0.89 ns (total negative slack 19.3 ns, `make
  synth`). Every failing path runs in the accumulator lanes, from the
  registered bank read (`bank_s4`) to the saturating result (`result_s5`) of
  `ldm_gacc_lane_i16`. Earlier failing paths in the read engine, index
  fetcher, AHB master, delta unit, selector, packetizer and optimizer were
  pipelined away in this landing, and the accumulator lane is the next one
  to split. The tool's layout estimate meets the clock by 0.04 ns.
- `ldm_opt.v` passes the split guideline of about 600 lines of logic.
- The 200-round regression (`make rounds`) runs outside CI, because it took
  28 minutes here under load, beyond CI's half-hour aim for the added steps.
  `rounds_short` runs six rounds in `make test`.
- The optimizer takes about seven cycles per row at dimension 8. That keeps up
  with the AHB bus on LQ but would not keep LB's separate read and write
  channels busy.
- The SELECT_PACK status block follows the acknowledgement of the producer
  index word instead of sharing its barrier, which costs one write round trip
  per job (design review R12), so that a failed producer index write shows in
  the status block.
- Every LQ opcode is implemented, so the `unsupported_ops` test no longer
  sees the UNSUPPORTED code on this build.
- Coverage of the optimizer is 74.9% of lines, because the generated
  reciprocal table is reached only for the dimensions the tests use.
