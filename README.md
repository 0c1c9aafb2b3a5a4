# Loudi-EMB

Loudi-EMB is an embedding engine for a federated-learning edge chip on IHP
SG13G2 at 64 MHz. It gathers and pools embedding rows, scatter-adds gradients
with duplicate rows merged, applies SGD and row-wise Adagrad, and selects the
exact top k of a table region's accumulated deltas with error feedback, packed
into CRC-checked packets for the radio uplink. It merges the server's sparse
global update, received in the same packet format, back into the table and a
new snapshot. Software drives it through a
descriptor ring in memory and a few registers, so the engine's power domain
can be switched off between jobs.

Two builds come from one source tree. LQ holds int16 rows and masters an
AHB-Lite bus with APB configuration. LB holds bfloat16 rows with binary32
arithmetic and masters AXI4, with AXI4-Lite configuration and AXI4-Stream
links to a neural accelerator. Both builds run every job. The LQ build was
released as 1.0, the LB build as 2.0, both builds with the idle-power target
and the layout of every unit as 3.0, and both builds with the downlink merge
as 4.0 (see Releases below).

## Block diagram

```
     APB (LQ) or AXI4-Lite (LB)                       AHB-Lite (LQ) or AXI4 (LB)
         |                                                     ^
   +-----v------+   +---------+  job context  +---------------------------------+
   | apb_slv or |   | ldm_cmd |-------------->| ldm_idx (fetch, dedup) ldm_pool |---> pooled-vector
   | axil_slv,  |<->| ring,   |               | ldm_gacc  ldm_opt               |     stream (LB,
   | ldm_regs   |   | checks, |               | ldm_dfb ldm_topk ldm_pkt ldm_upq|     ldm_axis_out)
   |            |   |         |               | ldm_dnl (downlink decoder)      |<--- gradient stream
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
  table, barriers, row write-backs issued as one unit, and an error capture
  that names the failing burst whose error response came first (its first
  byte and that byte's row, bag or element). The units themselves report
  only read errors and the optimizer's held rows, so every failed write
  reaches the status through this one capture.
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
  length, holds them once in a two-bag buffer of the accumulator, adds in
  binary32 and flushes the stream after a failed job
  (STATUS.FLUSH, CTRL.FLUSH_END).
- UPDATE: ascending flush of every occupied slot through SGD or row-wise
  Adagrad, with the inverse square root from a table and one Newton step, and
  rows pipelined through fetch, update and write-back, up to eight rows
  written back at a time. A failing row that the job does not report is
  held and reported by the next job that reaches its slot. LQ works in fixed
  point with stochastic rounding from a job-seeded LFSR. LB works in binary32 and
  rounds the row to bfloat16 to nearest even.
- SELECT_PACK: delta and feedback, exact radix top-k with at most four
  histogram passes, packets with LEB128 index deltas, INT8 or raw values and
  CRC-32, and the upload ring. The CRC-32 unit takes a bus word a cycle and
  selects the last, partial word's result by its byte count without a
  byte-serial chain. In LB the deltas and residuals are binary32,
  the INT8 scale exponent runs from -24 to 15 and raw values are bfloat16.
- MERGE: the server's packets for a region are checked (header fields and
  CRC-32 at a bus word a cycle) before anything is written, then read again
  and decoded at one entry a cycle, dequantized (any finite FP16 scale for
  INT8, raw values) and added to the snapshot, and the new values are written
  to the table and to a second snapshot array. Rows packed without padding
  are read and written in runs of 128 elements across row boundaries, so
  small rows keep the bus busy, and padded rows in row parts. The job changes
  none of its inputs, so a failed, aborted or reset MERGE is cured by a
  rerun. A bad packet ends the job with BAD_PACKET, its number and one of 15
  reason codes.
- Shared binary32 units for the LB datapaths: a three-stage adder, a
  multiplier built from 16 x 16 pieces of two stages, and bfloat16 rounding.
- A clock gate per unit, opened only for the jobs that use the unit, SRAM
  selects only on access, and the AMBA Q-channel.
- Every output of both tops driven straight from a flop or a constant,
  including the LB gradient port's ready (Microarchitecture, Top-level
  outputs).

## Building and testing

The test command is:

```
make lint elab test
```

`.ci/run` installs the packages it needs (the Python packages of the tests go
under `build/pydeps`), runs the same steps and then `make coverage`,
`make formal` and `make mutants`. In CI the two top-level test steps run on
the open simulator's coverage build of each top, so one build per top serves
both its tests and its coverage (`dv/coverage/README.rst`); every other run
of the top-level tests uses the team's simulator. On the current tree
(Repairs after release 4.0 below), in a fresh clone with an empty HOME on
the eight-core build machine, it reported 688 passed, 0 failed, in 19
minutes of wall time and 69 minutes of user CPU time. The mutants step
builds each mutant in a kept copy per worker and takes about 5 minutes of
it.
Other targets are listed by `make help`; `make model` needs the `rumur`
package, which CI does not install.
The synthesis, layout, simulation and equivalence tools are named only in
`tools/`, whose `README.rst` gives their versions and which tool runs each
step.

| Folder | Contents |
|---|---|
| `rtl/` | RTL (`core/`, `lq/`, `lb/`), file lists `ldm_lq.f` and `ldm_lb.f` (simulation), `ldm_lq_syn.f` and `ldm_lb_syn.f` (synthesis), include files, RAM and clock gate wrappers |
| `dv/` | reference model, bus and stream models, one top-level testbench for both builds (`dv/tb`), unit testbenches, bound checkers and cover points, gate-level and power runs, mutation flow |
| `doc/` | interface specification, arithmetic, microarchitecture, design review, test plan |
| `model/` | Murphi models of the read engine and the slot pipeline (`make model`) |
| `formal/` | formal proofs and bounded checks (`make formal`) |
| `syn/` | timing constraints, and the unit-by-unit layout flow of both builds (`syn/pnr`) |
| `sw/` | C register header |
| `tools/` | everything that names the team's tools |

## Releases

### Release 1.0

Release 1.0 is the LQ build at commit `66e22cf`. Every target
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

### Releases 2.0 and 3.0

Release 2.0 is the LB build with AXI response reordering, deduplication
eviction under heavy repetition, the full radix select, Adagrad and
bfloat16. Release 3.0 is both builds with per-unit clock gating, the
quiescence handshake, the idle-power target and the layout of every unit.
Every figure below was measured on commit `1bf9432`, and both releases are
commit `a337bbd`, which adds this statement to it and changes nothing else. The tree brings the write-error report by failing
burst, the CRC-32 unit, the registered gradient-port ready, the slot
interlock proof for every job, the layout table check and one top-level
testbench for most tests of both builds.

| Figure | Target | Measured on the release tree | Make target |
|---|---|---|---|
| LQ top-level tests | all pass | 100 passed, 0 failed | `make test-top` |
| LB top-level tests, with pooled vectors and SELECT_PACK jobs recomputed with NumPy and ml-dtypes and every BACKWARD and UPDATE write-back with SoftFloat | all pass | 124 passed, 0 failed: 121 tests, the NumPy check of 2,020 pooled vectors and of 50 SELECT_PACK jobs with 190 packets, and the SoftFloat check of 13,852 row write-backs, 0 differ in each | `make test-lb` |
| Unit testbenches: read engine on both bus widths, top-k and packetizer on both builds, slot pipeline on both builds, binary32 units and LB optimizer arithmetic against SoftFloat | all pass | read engine 42, top-k 36 (LQ) and 23 (LB), packetizer 24 and 24 (with the CRC-32 unit against zlib), slot pipeline 45 and 48, binary32 units 13, LB optimizer arithmetic 9; 0 failed | `make test` |
| Seeded LQ rounds of all four jobs, bit-exact against the model, packets decoded with their CRC checked | 200 pass | 200 passed, 0 failed (4.0 million cycles) | `make rounds` |
| Seeded LB rounds of all four jobs, bit-exact, packets decoded with their CRC checked and recomputed with NumPy | 200 pass | 200 passed, 0 failed (1.34 million cycles); NumPy check of 200 jobs and 620 packets, 0 differ | `make rounds-lb` |
| AHB cycles with a data phase, LQ GATHER of 32-lookup bags of 64-element rows, zero-wait memory | at least 90% | 99.9% | `make bw-lq` |
| AXI R-channel cycles with a beat, LB GATHER of 32-lookup bags of 64-element rows, 40 cycles of read latency | at least 85% | 99.1% aligned, 98.9% misaligned (at most 8 bursts in flight) | `make bw-lb` |
| LQ SELECT_PACK cycles against 1.1 x memory beats of the passes used + 500, N from 1 to 2^20 | ratio at most 1.0, at most 4 histogram passes | 10 points in one run (43 minutes); worst ratio 0.945 (N 65,536, k 16,384); N 2^20 at 0.942 and 0.941; every point at most 4 passes | `make cost-lq` |
| LB SELECT_PACK cycles against 1.1 x memory beats (read and write beats of 8 bytes added) of the passes used + 500, N from 1 to 2^20 | ratio at most 1.0, at most 4 histogram passes | 10 points in one run; worst ratio 0.899 (N 65,536, k 16); N 2^20 at 0.898 and 0.896; every point at most 4 passes | `make cost-lb` |
| LB gradient stream, BACKWARD of 24 bags of 32 lookups of 64-element rows with a beat offered in every cycle | a beat taken in every offered cycle but for the stalls that the slot pipeline needs | 384 of 384 beats taken; 11,481 stall cycles, every one while the lanes issue, the interlock holds or before the first issue; no idle pipeline cycle; 12,925 cycles | `make stream-rate-lb` |
| UPDATE cycles per row, 256 rows, doorbell to status block | no target in the requirements | LQ zero-wait: 8.37 (dim 8 SGD), 10.40 (dim 8 Adagrad), 129.5 and 131.5 (dim 128), AHB 97% to 99% busy. LB: 6.5 (SGD) and 12.4 (Adagrad) at dim 8 behind 40 cycles of read latency, 2.5 and 6.6 behind 4 cycles; 34.4 to 40.1 at dim 128 | `make opt-rate` |
| Line and branch coverage of each build's RTL, and the test plan's cover points | 90% each per build, every point hit or excluded | LQ 98.6% lines, 98.5% branches, 111 plan points hit, 3 excluded with reasons; LB 94.5% lines, 99.1% branches, 57 plan points hit, none excluded | `make coverage` |
| Formal proofs and bounded checks, each task under a time limit of 900 s | pass | 35 tasks pass: 19 unbounded proofs (read-engine IDs and hazard at full size, beats, order and slots at 3 slots and 4-beat bursts, each on both bus widths; Q-channel on both builds with the flush rule; slot interlock of both builds for any number of jobs; AXI4 register slice, AXI4 master read, write and write order, pooled-vector packets), 8 covers, 8 bounded checks of depth 10 to 24 | `make formal` |
| One-line RTL faults | every row killed or settled, at most two waived | 52 rows: 43 killed, 2 killed by an added test, 5 proved equivalent (M43 by a miter of the pooled-vector unit for bags of 1 to 32 lookups), 2 waived (M08, M18), none open; 6 minutes in CI | `make mutants` |
| Murphi models of the read engine and the slot pipeline (both adder depths) | pass, old slot rule deadlocks | all five as expected (slot pipeline 478,013 states, LB slot pipeline 209,457) | `make model` |
| LQ synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +1.22 ns in the timing report, 0.01 ns to spare in the layout estimate; 328,520 cells, 61,582 registers, 16 SRAM macros | `make synth` |
| LB synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +0.60 ns in the timing report, 0.005 ns to spare in the layout estimate; 533,020 cells, 89,661 registers, 24 SRAM macros | `make synth-lb` |
| LQ synthesized netlist: six rounds of all four jobs, and every control output known after reset from an unknown start | pass | both pass (120,329 cycles; every control output known in the 404 cycles after reset) | `make gls` |
| LB synthesized netlist: the same | pass | both pass (39,300 cycles; every control output known in the 406 cycles after reset) | `make gls-lb` |
| Unit clock gates and SRAM selects 16 cycles after the last job | all low | all low on both builds | `make test-top` (`idle_power`), `make test-lb` |
| LB idle power: report_power on a VCD of the synthesized netlist, idle window 16 cycles after the last job against a gather window with the R channel busy (2,048 cycles each, typical corner) | under 3% | 0.39% (idle 0.362 mW, gather 92.40 mW); every pin of the netlist annotated from the VCD in both windows | `make power-lb` |
| Unit-by-unit layout of the LQ build | every net routed, no DRC violation, no negative slack at both corners, routed netlist equal to RTL | all 15 units pass; worst setup slack 3.16 ns (read engine, slow corner), worst hold slack 0.09 ns (optimizer, fast corner); every routed netlist proved equal | `make pnr-lq` |
| Unit-by-unit layout of the LB build | as above | all 17 units pass; worst setup slack 2.36 ns (read engine, slow corner), worst hold slack 0.05 ns (accumulator, fast corner); every routed netlist proved equal at its parameters | `make pnr-lb` |

Notes on the figures:

- Synthesis timing is the tool's own estimate before placement. Both builds
  are far past the 40,000 cells up to which a block is laid out whole, so
  `make pnr` lays out every unit of each top alone, one by one, at the
  parameters that `ldm_core` gives it in that build (`syn/pnr/units.txt`,
  which `make pnr-table` checks against the elaborated tops, and
  `syn/pnr/README.rst`). The LQ build has 15 units and the LB build 17 (the
  LQ units with the AXI4 master, the AXI4-Lite slave and both stream
  adapters in place of the AHB-Lite master and the APB slave). Paths between
  units are timed only by `make synth` and `make synth-lb`.
- Synthesis and the layouts were started on commit `b09326a`. Between it and
  the release commit only the testbench, the documents, the work folder of
  the layout table check and the clock list of the equivalence job of a unit
  with two clocks changed. `make pnr-lq` and `make pnr-lb` ran side by side,
  two cores each, 79 minutes of layout in all. The LB stream input first failed
  its equivalence check, because the check listed only `clk` and that unit
  also takes the ungated clock for its ready flop. The check now lists both
  clocks for such a unit with its clock control rule off, and
  `make pnr-lb UNIT=ldm_axis_in` was rerun whole and passed.
- The two synthesis figures differ because the layout estimate adds wires,
  a clock tree and port buffers to the timing report's paths. Synthesis
  trades the estimate's spare time for area, so both move between runs on
  paths that did not change. While the framer computed the CRC of a
  packet's last word byte by byte, `make synth-lb` gave +0.40 ns and 0.04
  ns to spare (framer CRC to tail, 13.66 ns of the 15.62 ns period). With
  the CRC-32 unit it gave +0.80 ns and 0.37 ns in the first run and the
  figures above on the release tree, where the latest paths are in the LB
  optimizer and the LQ read engine.
- The LB cost counts 8-byte beats of the read and the write channel together,
  with 4 cycles of read latency. Counted on the read channel alone, points
  from N 8,192 up would exceed the allowance (ratio up to about 1.3), because
  the engine overlaps few of its writes with its reads.
- The power figures use the cells' pin loads only, with no clock tree and no
  wires, and the clock port's own net has no driver to price it (about 42 to
  53 uW by hand, which would take the ratio to about 0.45%).
- The upload and command ring indices are run across 2^16 by
  `make index-wrap` (outside CI, because each run takes 6 to 30 minutes).
  Its four runs passed on both builds before the testbench was merged into
  the release tree, and were not repeated on it. `make test-top` and
  `make test-lb` run the same steps at index 256.

### Release 4.0

Release 4.0 adds the downlink merge (MERGE) to both builds: the job, the
downlink decoder `ldm_dnl`, the merge datapath of the delta unit, the
decoder's unit bench and the MERGE tests of both builds. The tree also has
the round regressions, training bus errors and other same-job tests written
once for both builds. Release 4.0 is commit `392c99f`, which adds this
statement. Synthesis, the gate-level and power runs, the layouts and the
cost, bandwidth and rate runs were made on commit `ddaa0c1`, and the round
regressions and `make index-wrap` on commit `2cb4d0c`. Between those commits
and the release commit only the testbench (the round stimulus, two checker
assertions and the top-k bench's idle MERGE ports), the mutation table and
its scripts, CI's step list and the documents changed. The test, coverage,
formal and mutation figures come from `.ci/run` on the release tree.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| LQ top-level tests | all pass | 116 passed, 0 failed | `make test-top` |
| LB top-level tests, with pooled vectors and SELECT_PACK jobs recomputed with NumPy and ml-dtypes, every BACKWARD and UPDATE write-back and every merged element with SoftFloat | all pass | 141 passed, 0 failed: 137 tests, the NumPy check of 2,026 pooled vectors and of 52 SELECT_PACK jobs with 196 packets, the SoftFloat check of 13,894 row write-backs and of 42 MERGE jobs with 17,373 merged elements, 0 differ in each | `make test-lb` |
| Unit testbenches | all pass | read engine 42, top-k 36 (LQ) and 23 (LB), packetizer 28 and 28 (with the CRC-32 unit at every byte count and its residue), downlink decoder 21 and 21, slot pipeline 45 and 48, binary32 units 13, LB optimizer arithmetic 9, merge model self-test; 0 failed | `make test` |
| MERGE cycles against 1.1 x memory beats of its two passes + 500, N from 1 to 2^20, one entry to every element, INT8 and raw | ratio at most 1.0 | LQ 27 points, worst 0.909 (N 2^20, every element named, INT8); LB 27 points, worst 0.906 (the same point) | `make merge-cost` |
| Seeded LQ rounds of GATHER, BACKWARD, UPDATE, SELECT_PACK and MERGE, bit-exact against the model, packets decoded with their CRC checked | 200 pass | 200 passed, 0 failed (4.15 million cycles) | `make rounds` |
| Seeded LB rounds of the same five jobs, bit-exact, packets recomputed with NumPy | 200 pass | 200 passed, 0 failed (1.38 million cycles); NumPy check of 200 jobs and 149 packets, 0 differ | `make rounds-lb` |
| Ring indices and MERGE packet numbers across 2^16 | pass | all six runs pass: the command and upload rings of both builds across index 2^16, and a MERGE of 65,540 one-entry packets after one whose SEQ repeats across the wrap (1.67 million cycles LQ, 0.81 million LB); 5 to 38 minutes a run | `make index-wrap` |
| AHB cycles with a data phase, LQ GATHER of 32-lookup bags of 64-element rows, zero-wait memory | at least 90% | 99.9% | `make bw-lq` |
| AXI R-channel cycles with a beat, LB GATHER of the same bags, 40 cycles of read latency | at least 85% | 99.1% aligned, 98.9% misaligned | `make bw-lb` |
| LQ SELECT_PACK cycles against 1.1 x memory beats of the passes used + 500, N from 1 to 2^20 | ratio at most 1.0, at most 4 passes | 10 points, worst 0.945 (N 65,536, k 16,384); every point at most 4 passes | `make cost-lq` |
| LB SELECT_PACK cycles, read and write beats added | ratio at most 1.0, at most 4 passes | 10 points, worst 0.899 (N 65,536, k 16); every point at most 4 passes | `make cost-lb` |
| LB gradient stream, 24 bags of 32 lookups of 64-element rows, a beat offered every cycle | every offered beat taken but for the slot pipeline's stalls | 384 of 384 beats; 12,925 cycles; no idle pipeline cycle | `make stream-rate-lb` |
| UPDATE cycles per row, 256 rows | no target in the requirements | unchanged from release 3.0 (LQ 8.37 to 131.5, LB 2.5 to 40.1) | `make opt-rate` |
| Line and branch coverage of each build's RTL, and the test plan's cover points | 90% each per build, every point hit or excluded | LQ 98.3% lines, 98.7% branches, 134 plan points hit (15 of them MERGE reason codes), 3 excluded with reasons; LB 95.0% lines, 99.2% branches, 57 plan points hit | `make coverage` |
| Formal proofs and bounded checks | pass | 35 tasks pass (unchanged from release 3.0, with the decoder's busy in the Q-channel proof) | `make formal` |
| One-line RTL faults | every row killed or settled, at most two waived | 64 rows, 12 of them on the new and changed MERGE lines: 51 killed, 6 killed by another or an added test, 5 proved equivalent, 2 waived (M08, M18), none open; 5 minutes in CI | `make mutants` |
| LQ synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +1.17 ns in the timing report, 0.02 ns to spare in the layout estimate; 366,645 cells, 68,067 registers, 16 SRAM macros | `make synth` |
| LB synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +0.69 ns in the timing report, 0.001 ns to spare in the layout estimate; 592,171 cells, 99,916 registers, 24 SRAM macros | `make synth-lb` |
| LQ synthesized netlist: six rounds of all five jobs, and every control output known after reset from an unknown start | pass | both pass (154,879 cycles; every control output known in the 404 cycles after reset) | `make gls` |
| LB synthesized netlist: the same | pass | both pass (48,107 cycles; every control output known in the 406 cycles after reset) | `make gls-lb` |
| Unit clock gates and SRAM selects 16 cycles after the last job, a MERGE included | all low | all low on both builds | `make test-top` (`idle_power`, `merge_quiesce_idle`), `make test-lb` |
| LB idle power against a gather window (report_power on the synthesized netlist, typical corner) | under 3% | 0.40% (idle 0.375 mW, gather 93.75 mW) | `make power-lb` |
| Unit-by-unit layout of the new and changed units of both builds (downlink decoder, delta unit, command processor, power controller, read engine, write engine) | every net routed, no DRC violation, no negative slack at both corners, routed netlist equal to RTL | all 12 layouts pass; worst setup slack 2.56 ns (LB read engine, slow corner), worst hold slack 0.15 ns (LB command processor, fast corner); every routed netlist proved equal; the decoder has 15,952 cells (LQ) and 17,808 (LB), the delta unit 47,714 and 96,571 | `make pnr UNIT=...` |

Notes on the figures:

- The other units of both builds (9 LQ and 11 LB) have the same RTL as on
  the release 3.0 tree, apart from new constants in the shared include file
  that they do not use, and their layouts from that tree stand. They were not
  laid out again.
- The LQ MERGE is bus-bound: every point's cycles are within 0.1% of its
  beats, so the ratio sits at 1/1.1. The LB dense points take about one cycle
  per entry, which the decoder and the merge datapath each sustain. The beats
  count the first `min(PKT_STRIDE, 1,048)` bytes of each slot in each pass,
  as the engine reads them, with a slot stride of 24 plus the payload limit
  rounded up to 8.
- The LB rounds send fewer packets than before (149 against 620 in release
  3.0), because after each MERGE the table equals the snapshot over the
  region, so the next SELECT_PACK sees only its own round's training and the
  residual.

### Work after release 4.0

The tree after release 4.0 is not a release. It reviews the MERGE landing
and lays the shared definitions and the first unit of clipping and noise:

- MERGE reads and writes tables whose rows are packed without padding in
  runs of 128 elements across row boundaries, and the write engine names
  the row in which a failing burst's first byte lies (interface
  specification, Merge pass and Write bursts). Padded rows keep one request
  per row part.
- The units no longer keep reports of failed writes that the status never
  used. Every failed write reaches the status through the write engine's
  capture, which reports the burst whose error response came first, and
  the specification says so for every job.
- The core's cover points are bound in both builds.
- Two failing write requests of one job are tested on both builds, answered
  out of order on AXI4, in UPDATE and BACKWARD (a row and its state word),
  SELECT_PACK and MERGE.
- The CLIP and NOISE options of SELECT_PACK are specified (interface
  specification, Clipping and noise; Loudi-EMB arithmetic, Clipping and
  noise; review rows N1 to N5) and are still refused with BAD_FIELD. The
  AES-128 unit `ldm_aes` is built with its unit bench and the model's own
  AES-128, and nothing instantiates it yet.

The figures below were measured before the repairs of the next section, on
commit `334ee2d` and the commits that the notes under the table name.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MERGE cycles against 1.1 x memory beats of its two passes + 500, dims 8, 16, 64 and 128, N from 1 to 2^20 (2^19 at dim 8), one entry to every element, INT8 and raw, padded rows of dim 8 | ratio at most 1.0 under the selection cost's memory | 116 points a build, every one passes: LQ worst 0.909 (dim 8, N 2^19, every element named); LB worst 0.906 (dim 16, N 2^20, every element named, INT8) | `make merge-cost` |
| The same points behind 40 cycles of read latency (LB), as the bandwidth runs set it | reported, no target | packed rows worst 0.906; padded rows of dim 8 up to 1.244 (three points above 1.0, listed in Known issues) | `make merge-cost` |
| Seeded LQ rounds of GATHER, BACKWARD, UPDATE, SELECT_PACK and MERGE, bit-exact against the model, packets decoded with their CRC checked | 200 pass | 200 passed, 0 failed (4.13 million cycles) | `make rounds` |
| Seeded LB rounds of the same five jobs, bit-exact, packets recomputed with NumPy | 200 pass | 200 passed, 0 failed (1.38 million cycles); NumPy check of 200 jobs and 149 packets, 0 differ | `make rounds-lb` |
| Line and branch coverage of each build's RTL, and the test plan's cover points | 90% each per build, every point hit or excluded | LQ 98.5% lines, 98.9% branches, 134 plan points hit, 3 excluded with reasons; LB 95.4% lines, 99.3% branches, 168 plan points hit, 4 excluded with reasons (the core's points now bound in LB as well) | `make coverage` |
| One-line RTL faults | every row killed or settled, at most two waived | 68 rows (M60 left with its line; M67 and M68 on the packed MERGE lines, M69 to M71 on the AES unit): 56 killed, 5 killed by another or an added test, 5 proved equivalent (re-proved on this tree by `make mutants-equiv`), 2 waived (M08, M18), none open | `make mutants` |
| Formal proofs and bounded checks | pass | 35 tasks pass, as in release 4.0 | `make formal` |
| LQ synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +0.94 ns in the timing report, 0.02 ns to spare in the layout estimate; 360,144 cells, 66,956 registers | `make synth` |
| LB synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +0.75 ns in the timing report, 0.05 ns to spare in the layout estimate; 582,447 cells, 99,061 registers | `make synth-lb` |
| CI in a fresh clone with an empty HOME | all pass | 637 passed, 0 failed, in 33 minutes of wall time and 120 minutes of user CPU time on eight cores | `.ci/run` |

`make rounds` and `make rounds-lb` ran on commit `7d81a4e`, which has the
RTL of this tree. After that commit only the reference model's option code
(off unless a test turns it on), the test files, CI's step list and the
documents changed. `make synth` and `make synth-lb` ran on the final tree.
The AES unit is in the synthesis file lists but nothing instantiates it, so
the two netlists do not contain it (`make synth-aes` gives +5.97 ns and
44,013 cells at the LQ parameters, +6.33 ns and 75,250 cells at LB's). The
unit layouts, the gate-level runs and the power run were not repeated on
that tree. They were made on the repaired tree (next section).

`make merge-cost` ran on commit `8d51752`, which has the packed MERGE
requests but not yet the removal of the units' unused write reports. Ten
of its points (five on each build, dims 8 to 128, a padded table among
them) were run again on `7d81a4e` and gave the same cycles. It took 74
minutes with six processes on the eight-core machine while other runs
loaded it, 56.9 million simulated cycles in all. LQ has no 40-cycle column
of its own, because its bandwidth run uses the same zero-wait memory as the
selection cost. A table holds at most 65,536 rows, so dim 8 runs 2^19
elements where the other dims run 2^20.

#### MERGE cost by point

Beats are the bus words of both passes as the test plan counts them, and a
ratio is cycles over 1.1 x beats + 500. A stride above twice the dim marks
padded rows.

| Build | Dim | Stride | N | Named | Values | Payload | Beats | Cycles | Ratio | Cycles, 40-cycle latency | Ratio, 40-cycle latency |
|---|---|---|---|---|---|---|---|---|---|---|---|
| LQ | 8 | 16 | 524288 | 100% | int8 | 1024 | 1324580 | 1324668 | 0.909 | 1324668 | 0.909 |
| LQ | 8 | 16 | 524288 | 100% | raw | 1024 | 1594440 | 1594528 | 0.909 | 1594528 | 0.909 |
| LQ | 8 | 16 | 524288 | one | raw | 1024 | 786956 | 787044 | 0.909 | 787044 | 0.909 |
| LQ | 8 | 16 | 100000 | 1% | int8 | 256 | 151400 | 151488 | 0.907 | 151488 | 0.907 |
| LQ | 8 | 16 | 100000 | 100% | int8 | 1024 | 252704 | 252795 | 0.908 | 252795 | 0.908 |
| LQ | 8 | 16 | 100000 | 50% | raw | 64 | 259516 | 259604 | 0.908 | 259604 | 0.908 |
| LQ | 8 | 16 | 30000 | 1% | int8 | 64 | 45484 | 45572 | 0.902 | 45572 | 0.902 |
| LQ | 8 | 16 | 30000 | 100% | int8 | 256 | 78180 | 78268 | 0.905 | 78268 | 0.905 |
| LQ | 8 | 16 | 20000 | 100% | raw | 256 | 63040 | 63128 | 0.904 | 63128 | 0.904 |
| LQ | 8 | 16 | 10000 | 1% | raw | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 8 | 16 | 10000 | 100% | raw | 256 | 31520 | 31608 | 0.899 | 31608 | 0.899 |
| LQ | 8 | 16 | 10000 | 50% | int8 | 1024 | 20240 | 20328 | 0.893 | 20328 | 0.893 |
| LQ | 8 | 16 | 10000 | one | int8 | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 8 | 16 | 8192 | 100% | int8 | 1024 | 21196 | 21284 | 0.894 | 21284 | 0.894 |
| LQ | 8 | 16 | 8192 | one | raw | 1024 | 12812 | 12900 | 0.884 | 12900 | 0.884 |
| LQ | 8 | 16 | 3000 | 100% | raw | 1024 | 9216 | 9304 | 0.875 | 9304 | 0.875 |
| LQ | 8 | 16 | 1000 | 1% | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 8 | 16 | 1000 | 100% | int8 | 64 | 2952 | 3040 | 0.811 | 3040 | 0.811 |
| LQ | 8 | 16 | 1000 | 50% | int8 | 256 | 2060 | 2148 | 0.777 | 2148 | 0.777 |
| LQ | 8 | 16 | 1000 | one | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 8 | 16 | 300 | 1% | int8 | 1024 | 974 | 1062 | 0.676 | 1062 | 0.676 |
| LQ | 8 | 16 | 100 | 100% | raw | 64 | 370 | 474 | 0.523 | 474 | 0.523 |
| LQ | 8 | 16 | 100 | 50% | int8 | 64 | 238 | 326 | 0.428 | 326 | 0.428 |
| LQ | 8 | 16 | 100 | one | int8 | 1024 | 674 | 777 | 0.626 | 777 | 0.626 |
| LQ | 8 | 16 | 10 | 100% | int8 | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 8 | 16 | 10 | 50% | raw | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 8 | 16 | 1 | one | int8 | 64 | 47 | 152 | 0.276 | 152 | 0.276 |
| LQ | 8 | 16 | 1 | one | raw | 1024 | 527 | 632 | 0.585 | 632 | 0.585 |
| LQ | 8 | 18 | 10000 | 100% | int8 | 1024 | 27355 | 27498 | 0.899 | 27498 | 0.899 |
| LQ | 8 | 24 | 100000 | 100% | int8 | 1024 | 252704 | 252846 | 0.908 | 252846 | 0.908 |
| LQ | 8 | 24 | 10000 | 100% | raw | 256 | 31520 | 31631 | 0.899 | 31631 | 0.899 |
| LQ | 8 | 24 | 1000 | 50% | int8 | 256 | 2060 | 2151 | 0.778 | 2151 | 0.778 |
| LQ | 16 | 32 | 1048576 | 100% | int8 | 1024 | 2648636 | 2648724 | 0.909 | 2648724 | 0.909 |
| LQ | 16 | 32 | 1048576 | 100% | raw | 1024 | 3188880 | 3188968 | 0.909 | 3188968 | 0.909 |
| LQ | 16 | 32 | 1048576 | one | raw | 1024 | 1573388 | 1573476 | 0.909 | 1573476 | 0.909 |
| LQ | 16 | 32 | 100000 | 1% | int8 | 256 | 151400 | 151488 | 0.907 | 151488 | 0.907 |
| LQ | 16 | 32 | 100000 | 100% | int8 | 1024 | 252704 | 252795 | 0.908 | 252795 | 0.908 |
| LQ | 16 | 32 | 100000 | 50% | raw | 64 | 259516 | 259604 | 0.908 | 259604 | 0.908 |
| LQ | 16 | 32 | 30000 | 1% | int8 | 64 | 45484 | 45572 | 0.902 | 45572 | 0.902 |
| LQ | 16 | 32 | 30000 | 100% | int8 | 256 | 78180 | 78268 | 0.905 | 78268 | 0.905 |
| LQ | 16 | 32 | 20000 | 100% | raw | 256 | 63040 | 63128 | 0.904 | 63128 | 0.904 |
| LQ | 16 | 32 | 10000 | 1% | raw | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 16 | 32 | 10000 | 100% | raw | 256 | 31520 | 31608 | 0.899 | 31608 | 0.899 |
| LQ | 16 | 32 | 10000 | 50% | int8 | 1024 | 20240 | 20328 | 0.893 | 20328 | 0.893 |
| LQ | 16 | 32 | 10000 | one | int8 | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 16 | 32 | 8192 | 100% | int8 | 1024 | 21196 | 21284 | 0.894 | 21284 | 0.894 |
| LQ | 16 | 32 | 8192 | one | raw | 1024 | 12812 | 12900 | 0.884 | 12900 | 0.884 |
| LQ | 16 | 32 | 3000 | 100% | raw | 1024 | 9216 | 9304 | 0.875 | 9304 | 0.875 |
| LQ | 16 | 32 | 1000 | 1% | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 16 | 32 | 1000 | 100% | int8 | 64 | 2952 | 3040 | 0.811 | 3040 | 0.811 |
| LQ | 16 | 32 | 1000 | 50% | int8 | 256 | 2060 | 2148 | 0.777 | 2148 | 0.777 |
| LQ | 16 | 32 | 1000 | one | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 16 | 32 | 300 | 1% | int8 | 1024 | 974 | 1062 | 0.676 | 1062 | 0.676 |
| LQ | 16 | 32 | 100 | 100% | raw | 64 | 370 | 474 | 0.523 | 474 | 0.523 |
| LQ | 16 | 32 | 100 | 50% | int8 | 64 | 238 | 326 | 0.428 | 326 | 0.428 |
| LQ | 16 | 32 | 100 | one | int8 | 1024 | 674 | 777 | 0.626 | 777 | 0.626 |
| LQ | 16 | 32 | 10 | 100% | int8 | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 16 | 32 | 10 | 50% | raw | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 16 | 32 | 1 | one | int8 | 64 | 47 | 152 | 0.276 | 152 | 0.276 |
| LQ | 16 | 32 | 1 | one | raw | 1024 | 527 | 632 | 0.585 | 632 | 0.585 |
| LQ | 64 | 128 | 1048576 | 100% | int8 | 1024 | 2648636 | 2648724 | 0.909 | 2648724 | 0.909 |
| LQ | 64 | 128 | 1048576 | 100% | raw | 1024 | 3188880 | 3188968 | 0.909 | 3188968 | 0.909 |
| LQ | 64 | 128 | 1048576 | one | raw | 1024 | 1573388 | 1573476 | 0.909 | 1573476 | 0.909 |
| LQ | 64 | 128 | 100000 | 1% | int8 | 256 | 151400 | 151488 | 0.907 | 151488 | 0.907 |
| LQ | 64 | 128 | 100000 | 100% | int8 | 1024 | 252704 | 252795 | 0.908 | 252795 | 0.908 |
| LQ | 64 | 128 | 100000 | 50% | raw | 64 | 259516 | 259604 | 0.908 | 259604 | 0.908 |
| LQ | 64 | 128 | 30000 | 1% | int8 | 64 | 45484 | 45572 | 0.902 | 45572 | 0.902 |
| LQ | 64 | 128 | 30000 | 100% | int8 | 256 | 78180 | 78268 | 0.905 | 78268 | 0.905 |
| LQ | 64 | 128 | 20000 | 100% | raw | 256 | 63040 | 63128 | 0.904 | 63128 | 0.904 |
| LQ | 64 | 128 | 10000 | 1% | raw | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 64 | 128 | 10000 | 100% | raw | 256 | 31520 | 31608 | 0.899 | 31608 | 0.899 |
| LQ | 64 | 128 | 10000 | 50% | int8 | 1024 | 20240 | 20328 | 0.893 | 20328 | 0.893 |
| LQ | 64 | 128 | 10000 | one | int8 | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 64 | 128 | 8192 | 100% | int8 | 1024 | 21196 | 21284 | 0.894 | 21284 | 0.894 |
| LQ | 64 | 128 | 8192 | one | raw | 1024 | 12812 | 12900 | 0.884 | 12900 | 0.884 |
| LQ | 64 | 128 | 3000 | 100% | raw | 1024 | 9216 | 9304 | 0.875 | 9304 | 0.875 |
| LQ | 64 | 128 | 1000 | 1% | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 64 | 128 | 1000 | 100% | int8 | 64 | 2952 | 3040 | 0.811 | 3040 | 0.811 |
| LQ | 64 | 128 | 1000 | 50% | int8 | 256 | 2060 | 2148 | 0.777 | 2148 | 0.777 |
| LQ | 64 | 128 | 1000 | one | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 64 | 128 | 300 | 1% | int8 | 1024 | 974 | 1062 | 0.676 | 1062 | 0.676 |
| LQ | 64 | 128 | 100 | 100% | raw | 64 | 370 | 474 | 0.523 | 474 | 0.523 |
| LQ | 64 | 128 | 100 | 50% | int8 | 64 | 238 | 326 | 0.428 | 326 | 0.428 |
| LQ | 64 | 128 | 100 | one | int8 | 1024 | 674 | 777 | 0.626 | 777 | 0.626 |
| LQ | 64 | 128 | 10 | 100% | int8 | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 64 | 128 | 10 | 50% | raw | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 64 | 128 | 1 | one | int8 | 64 | 47 | 152 | 0.276 | 152 | 0.276 |
| LQ | 64 | 128 | 1 | one | raw | 1024 | 527 | 632 | 0.585 | 632 | 0.585 |
| LQ | 128 | 256 | 1048576 | 100% | int8 | 1024 | 2648636 | 2648724 | 0.909 | 2648724 | 0.909 |
| LQ | 128 | 256 | 1048576 | 100% | raw | 1024 | 3188880 | 3188968 | 0.909 | 3188968 | 0.909 |
| LQ | 128 | 256 | 1048576 | one | raw | 1024 | 1573388 | 1573476 | 0.909 | 1573476 | 0.909 |
| LQ | 128 | 256 | 100000 | 1% | int8 | 256 | 151400 | 151488 | 0.907 | 151488 | 0.907 |
| LQ | 128 | 256 | 100000 | 100% | int8 | 1024 | 252704 | 252795 | 0.908 | 252795 | 0.908 |
| LQ | 128 | 256 | 100000 | 50% | raw | 64 | 259516 | 259604 | 0.908 | 259604 | 0.908 |
| LQ | 128 | 256 | 30000 | 1% | int8 | 64 | 45484 | 45572 | 0.902 | 45572 | 0.902 |
| LQ | 128 | 256 | 30000 | 100% | int8 | 256 | 78180 | 78268 | 0.905 | 78268 | 0.905 |
| LQ | 128 | 256 | 20000 | 100% | raw | 256 | 63040 | 63128 | 0.904 | 63128 | 0.904 |
| LQ | 128 | 256 | 10000 | 1% | raw | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 128 | 256 | 10000 | 100% | raw | 256 | 31520 | 31608 | 0.899 | 31608 | 0.899 |
| LQ | 128 | 256 | 10000 | 50% | int8 | 1024 | 20240 | 20328 | 0.893 | 20328 | 0.893 |
| LQ | 128 | 256 | 10000 | one | int8 | 1024 | 15524 | 15612 | 0.888 | 15612 | 0.888 |
| LQ | 128 | 256 | 8192 | 100% | int8 | 1024 | 21196 | 21284 | 0.894 | 21284 | 0.894 |
| LQ | 128 | 256 | 8192 | one | raw | 1024 | 12812 | 12900 | 0.884 | 12900 | 0.884 |
| LQ | 128 | 256 | 3000 | 100% | raw | 1024 | 9216 | 9304 | 0.875 | 9304 | 0.875 |
| LQ | 128 | 256 | 1000 | 1% | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 128 | 256 | 1000 | 100% | int8 | 64 | 2952 | 3040 | 0.811 | 3040 | 0.811 |
| LQ | 128 | 256 | 1000 | 50% | int8 | 256 | 2060 | 2148 | 0.777 | 2148 | 0.777 |
| LQ | 128 | 256 | 1000 | one | raw | 1024 | 2024 | 2112 | 0.775 | 2112 | 0.775 |
| LQ | 128 | 256 | 300 | 1% | int8 | 1024 | 974 | 1062 | 0.676 | 1062 | 0.676 |
| LQ | 128 | 256 | 100 | 100% | raw | 64 | 370 | 474 | 0.523 | 474 | 0.523 |
| LQ | 128 | 256 | 100 | 50% | int8 | 64 | 238 | 326 | 0.428 | 326 | 0.428 |
| LQ | 128 | 256 | 100 | one | int8 | 1024 | 674 | 777 | 0.626 | 777 | 0.626 |
| LQ | 128 | 256 | 10 | 100% | int8 | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 128 | 256 | 10 | 50% | raw | 64 | 59 | 161 | 0.285 | 161 | 0.285 |
| LQ | 128 | 256 | 1 | one | int8 | 64 | 47 | 152 | 0.276 | 152 | 0.276 |
| LQ | 128 | 256 | 1 | one | raw | 1024 | 527 | 632 | 0.585 | 632 | 0.585 |
| LB | 8 | 16 | 524288 | 100% | int8 | 1024 | 662290 | 660118 | 0.905 | 660297 | 0.906 |
| LB | 8 | 16 | 524288 | 100% | raw | 1024 | 797220 | 727988 | 0.830 | 728132 | 0.830 |
| LB | 8 | 16 | 524288 | one | raw | 1024 | 393478 | 262447 | 0.606 | 262591 | 0.606 |
| LB | 8 | 16 | 100000 | 1% | int8 | 256 | 75700 | 50496 | 0.603 | 50640 | 0.605 |
| LB | 8 | 16 | 100000 | 100% | int8 | 1024 | 126352 | 126016 | 0.903 | 126160 | 0.904 |
| LB | 8 | 16 | 100000 | 50% | raw | 64 | 129692 | 83727 | 0.585 | 83872 | 0.586 |
| LB | 8 | 16 | 30000 | 1% | int8 | 64 | 22764 | 15274 | 0.598 | 15418 | 0.604 |
| LB | 8 | 16 | 30000 | 100% | int8 | 256 | 39090 | 38669 | 0.889 | 38813 | 0.892 |
| LB | 8 | 16 | 20000 | 100% | raw | 256 | 31520 | 28635 | 0.814 | 28779 | 0.818 |
| LB | 8 | 16 | 10000 | 1% | raw | 1024 | 7762 | 5271 | 0.583 | 5415 | 0.599 |
| LB | 8 | 16 | 10000 | 100% | raw | 256 | 15760 | 14395 | 0.807 | 14539 | 0.815 |
| LB | 8 | 16 | 10000 | 50% | int8 | 1024 | 10120 | 6928 | 0.596 | 7089 | 0.609 |
| LB | 8 | 16 | 10000 | one | int8 | 1024 | 7762 | 5303 | 0.587 | 5447 | 0.603 |
| LB | 8 | 16 | 8192 | 100% | int8 | 1024 | 10598 | 10697 | 0.880 | 10868 | 0.894 |
| LB | 8 | 16 | 8192 | one | raw | 1024 | 6406 | 4399 | 0.583 | 4543 | 0.602 |
| LB | 8 | 16 | 3000 | 100% | raw | 1024 | 4608 | 4335 | 0.778 | 4479 | 0.804 |
| LB | 8 | 16 | 1000 | 1% | raw | 1024 | 1012 | 803 | 0.498 | 947 | 0.587 |
| LB | 8 | 16 | 1000 | 100% | int8 | 64 | 1476 | 1541 | 0.726 | 1685 | 0.793 |
| LB | 8 | 16 | 1000 | 50% | int8 | 256 | 1030 | 841 | 0.515 | 990 | 0.606 |
| LB | 8 | 16 | 1000 | one | raw | 1024 | 1012 | 924 | 0.573 | 1068 | 0.662 |
| LB | 8 | 16 | 300 | 1% | int8 | 1024 | 487 | 562 | 0.543 | 706 | 0.682 |
| LB | 8 | 16 | 100 | 100% | raw | 64 | 185 | 310 | 0.441 | 454 | 0.645 |
| LB | 8 | 16 | 100 | 50% | int8 | 64 | 119 | 215 | 0.341 | 359 | 0.569 |
| LB | 8 | 16 | 100 | one | int8 | 1024 | 337 | 441 | 0.506 | 603 | 0.693 |
| LB | 8 | 16 | 10 | 100% | int8 | 64 | 31 | 131 | 0.245 | 275 | 0.515 |
| LB | 8 | 16 | 10 | 50% | raw | 64 | 31 | 126 | 0.236 | 270 | 0.506 |
| LB | 8 | 16 | 1 | one | int8 | 64 | 25 | 118 | 0.224 | 262 | 0.497 |
| LB | 8 | 16 | 1 | one | raw | 1024 | 265 | 358 | 0.452 | 520 | 0.657 |
| LB | 8 | 18 | 10000 | 100% | int8 | 1024 | 15551 | 12825 | 0.728 | 16782 | 0.953 |
| LB | 8 | 24 | 100000 | 100% | int8 | 1024 | 126352 | 126034 | 0.904 | 161254 | 1.156 (above 1) |
| LB | 8 | 24 | 10000 | 100% | raw | 256 | 15760 | 14374 | 0.806 | 21420 | 1.201 (above 1) |
| LB | 8 | 24 | 1000 | 50% | int8 | 256 | 1030 | 866 | 0.530 | 2031 | 1.244 (above 1) |
| LB | 16 | 32 | 1048576 | 100% | int8 | 1024 | 1324318 | 1319839 | 0.906 | 1320015 | 0.906 |
| LB | 16 | 32 | 1048576 | 100% | raw | 1024 | 1594440 | 1455819 | 0.830 | 1455963 | 0.830 |
| LB | 16 | 32 | 1048576 | one | raw | 1024 | 786694 | 524591 | 0.606 | 524735 | 0.606 |
| LB | 16 | 32 | 100000 | 1% | int8 | 256 | 75700 | 50496 | 0.603 | 50640 | 0.605 |
| LB | 16 | 32 | 100000 | 100% | int8 | 1024 | 126352 | 126016 | 0.903 | 126160 | 0.904 |
| LB | 16 | 32 | 100000 | 50% | raw | 64 | 129692 | 83727 | 0.585 | 83872 | 0.586 |
| LB | 16 | 32 | 30000 | 1% | int8 | 64 | 22764 | 15274 | 0.598 | 15418 | 0.604 |
| LB | 16 | 32 | 30000 | 100% | int8 | 256 | 39090 | 38669 | 0.889 | 38813 | 0.892 |
| LB | 16 | 32 | 20000 | 100% | raw | 256 | 31520 | 28635 | 0.814 | 28779 | 0.818 |
| LB | 16 | 32 | 10000 | 1% | raw | 1024 | 7762 | 5271 | 0.583 | 5415 | 0.599 |
| LB | 16 | 32 | 10000 | 100% | raw | 256 | 15760 | 14395 | 0.807 | 14539 | 0.815 |
| LB | 16 | 32 | 10000 | 50% | int8 | 1024 | 10120 | 6928 | 0.596 | 7089 | 0.609 |
| LB | 16 | 32 | 10000 | one | int8 | 1024 | 7762 | 5303 | 0.587 | 5447 | 0.603 |
| LB | 16 | 32 | 8192 | 100% | int8 | 1024 | 10598 | 10697 | 0.880 | 10868 | 0.894 |
| LB | 16 | 32 | 8192 | one | raw | 1024 | 6406 | 4399 | 0.583 | 4543 | 0.602 |
| LB | 16 | 32 | 3000 | 100% | raw | 1024 | 4608 | 4335 | 0.778 | 4479 | 0.804 |
| LB | 16 | 32 | 1000 | 1% | raw | 1024 | 1012 | 803 | 0.498 | 947 | 0.587 |
| LB | 16 | 32 | 1000 | 100% | int8 | 64 | 1476 | 1541 | 0.726 | 1685 | 0.793 |
| LB | 16 | 32 | 1000 | 50% | int8 | 256 | 1030 | 841 | 0.515 | 990 | 0.606 |
| LB | 16 | 32 | 1000 | one | raw | 1024 | 1012 | 924 | 0.573 | 1068 | 0.662 |
| LB | 16 | 32 | 300 | 1% | int8 | 1024 | 487 | 562 | 0.543 | 706 | 0.682 |
| LB | 16 | 32 | 100 | 100% | raw | 64 | 185 | 310 | 0.441 | 454 | 0.645 |
| LB | 16 | 32 | 100 | 50% | int8 | 64 | 119 | 215 | 0.341 | 359 | 0.569 |
| LB | 16 | 32 | 100 | one | int8 | 1024 | 337 | 441 | 0.506 | 603 | 0.693 |
| LB | 16 | 32 | 10 | 100% | int8 | 64 | 31 | 131 | 0.245 | 275 | 0.515 |
| LB | 16 | 32 | 10 | 50% | raw | 64 | 31 | 126 | 0.236 | 270 | 0.506 |
| LB | 16 | 32 | 1 | one | int8 | 64 | 25 | 118 | 0.224 | 262 | 0.497 |
| LB | 16 | 32 | 1 | one | raw | 1024 | 265 | 358 | 0.452 | 520 | 0.657 |
| LB | 64 | 128 | 1048576 | 100% | int8 | 1024 | 1324318 | 1319839 | 0.906 | 1320015 | 0.906 |
| LB | 64 | 128 | 1048576 | 100% | raw | 1024 | 1594440 | 1455819 | 0.830 | 1455963 | 0.830 |
| LB | 64 | 128 | 1048576 | one | raw | 1024 | 786694 | 524591 | 0.606 | 524735 | 0.606 |
| LB | 64 | 128 | 100000 | 1% | int8 | 256 | 75700 | 50496 | 0.603 | 50640 | 0.605 |
| LB | 64 | 128 | 100000 | 100% | int8 | 1024 | 126352 | 126016 | 0.903 | 126160 | 0.904 |
| LB | 64 | 128 | 100000 | 50% | raw | 64 | 129692 | 83727 | 0.585 | 83872 | 0.586 |
| LB | 64 | 128 | 30000 | 1% | int8 | 64 | 22764 | 15274 | 0.598 | 15418 | 0.604 |
| LB | 64 | 128 | 30000 | 100% | int8 | 256 | 39090 | 38669 | 0.889 | 38813 | 0.892 |
| LB | 64 | 128 | 20000 | 100% | raw | 256 | 31520 | 28635 | 0.814 | 28779 | 0.818 |
| LB | 64 | 128 | 10000 | 1% | raw | 1024 | 7762 | 5271 | 0.583 | 5415 | 0.599 |
| LB | 64 | 128 | 10000 | 100% | raw | 256 | 15760 | 14395 | 0.807 | 14539 | 0.815 |
| LB | 64 | 128 | 10000 | 50% | int8 | 1024 | 10120 | 6928 | 0.596 | 7089 | 0.609 |
| LB | 64 | 128 | 10000 | one | int8 | 1024 | 7762 | 5303 | 0.587 | 5447 | 0.603 |
| LB | 64 | 128 | 8192 | 100% | int8 | 1024 | 10598 | 10697 | 0.880 | 10868 | 0.894 |
| LB | 64 | 128 | 8192 | one | raw | 1024 | 6406 | 4399 | 0.583 | 4543 | 0.602 |
| LB | 64 | 128 | 3000 | 100% | raw | 1024 | 4608 | 4335 | 0.778 | 4479 | 0.804 |
| LB | 64 | 128 | 1000 | 1% | raw | 1024 | 1012 | 803 | 0.498 | 947 | 0.587 |
| LB | 64 | 128 | 1000 | 100% | int8 | 64 | 1476 | 1541 | 0.726 | 1685 | 0.793 |
| LB | 64 | 128 | 1000 | 50% | int8 | 256 | 1030 | 841 | 0.515 | 990 | 0.606 |
| LB | 64 | 128 | 1000 | one | raw | 1024 | 1012 | 924 | 0.573 | 1068 | 0.662 |
| LB | 64 | 128 | 300 | 1% | int8 | 1024 | 487 | 562 | 0.543 | 706 | 0.682 |
| LB | 64 | 128 | 100 | 100% | raw | 64 | 185 | 310 | 0.441 | 454 | 0.645 |
| LB | 64 | 128 | 100 | 50% | int8 | 64 | 119 | 215 | 0.341 | 359 | 0.569 |
| LB | 64 | 128 | 100 | one | int8 | 1024 | 337 | 441 | 0.506 | 603 | 0.693 |
| LB | 64 | 128 | 10 | 100% | int8 | 64 | 31 | 131 | 0.245 | 275 | 0.515 |
| LB | 64 | 128 | 10 | 50% | raw | 64 | 31 | 126 | 0.236 | 270 | 0.506 |
| LB | 64 | 128 | 1 | one | int8 | 64 | 25 | 118 | 0.224 | 262 | 0.497 |
| LB | 64 | 128 | 1 | one | raw | 1024 | 265 | 358 | 0.452 | 520 | 0.657 |
| LB | 128 | 256 | 1048576 | 100% | int8 | 1024 | 1324318 | 1319839 | 0.906 | 1320015 | 0.906 |
| LB | 128 | 256 | 1048576 | 100% | raw | 1024 | 1594440 | 1455819 | 0.830 | 1455963 | 0.830 |
| LB | 128 | 256 | 1048576 | one | raw | 1024 | 786694 | 524591 | 0.606 | 524735 | 0.606 |
| LB | 128 | 256 | 100000 | 1% | int8 | 256 | 75700 | 50496 | 0.603 | 50640 | 0.605 |
| LB | 128 | 256 | 100000 | 100% | int8 | 1024 | 126352 | 126016 | 0.903 | 126160 | 0.904 |
| LB | 128 | 256 | 100000 | 50% | raw | 64 | 129692 | 83727 | 0.585 | 83872 | 0.586 |
| LB | 128 | 256 | 30000 | 1% | int8 | 64 | 22764 | 15274 | 0.598 | 15418 | 0.604 |
| LB | 128 | 256 | 30000 | 100% | int8 | 256 | 39090 | 38669 | 0.889 | 38813 | 0.892 |
| LB | 128 | 256 | 20000 | 100% | raw | 256 | 31520 | 28635 | 0.814 | 28779 | 0.818 |
| LB | 128 | 256 | 10000 | 1% | raw | 1024 | 7762 | 5271 | 0.583 | 5415 | 0.599 |
| LB | 128 | 256 | 10000 | 100% | raw | 256 | 15760 | 14395 | 0.807 | 14539 | 0.815 |
| LB | 128 | 256 | 10000 | 50% | int8 | 1024 | 10120 | 6928 | 0.596 | 7089 | 0.609 |
| LB | 128 | 256 | 10000 | one | int8 | 1024 | 7762 | 5303 | 0.587 | 5447 | 0.603 |
| LB | 128 | 256 | 8192 | 100% | int8 | 1024 | 10598 | 10697 | 0.880 | 10868 | 0.894 |
| LB | 128 | 256 | 8192 | one | raw | 1024 | 6406 | 4399 | 0.583 | 4543 | 0.602 |
| LB | 128 | 256 | 3000 | 100% | raw | 1024 | 4608 | 4335 | 0.778 | 4479 | 0.804 |
| LB | 128 | 256 | 1000 | 1% | raw | 1024 | 1012 | 803 | 0.498 | 947 | 0.587 |
| LB | 128 | 256 | 1000 | 100% | int8 | 64 | 1476 | 1541 | 0.726 | 1685 | 0.793 |
| LB | 128 | 256 | 1000 | 50% | int8 | 256 | 1030 | 841 | 0.515 | 990 | 0.606 |
| LB | 128 | 256 | 1000 | one | raw | 1024 | 1012 | 924 | 0.573 | 1068 | 0.662 |
| LB | 128 | 256 | 300 | 1% | int8 | 1024 | 487 | 562 | 0.543 | 706 | 0.682 |
| LB | 128 | 256 | 100 | 100% | raw | 64 | 185 | 310 | 0.441 | 454 | 0.645 |
| LB | 128 | 256 | 100 | 50% | int8 | 64 | 119 | 215 | 0.341 | 359 | 0.569 |
| LB | 128 | 256 | 100 | one | int8 | 1024 | 337 | 441 | 0.506 | 603 | 0.693 |
| LB | 128 | 256 | 10 | 100% | int8 | 64 | 31 | 131 | 0.245 | 275 | 0.515 |
| LB | 128 | 256 | 10 | 50% | raw | 64 | 31 | 126 | 0.236 | 270 | 0.506 |
| LB | 128 | 256 | 1 | one | int8 | 64 | 25 | 118 | 0.224 | 262 | 0.497 |
| LB | 128 | 256 | 1 | one | raw | 1024 | 265 | 358 | 0.452 | 520 | 0.657 |

### Repairs after release 4.0

The current tree is not a release. Against release 4.0 it differs in these
points:

- The write engine's hazard entries and the read engine's ranges hold the
  last byte of a request, so a request that ends at 0xFFFFFFFF is ordered
  like any other.
- UPDATE writes back up to eight rows, each with its state word, at a time,
  and one fewer for every held row. A row whose write-back fails and that
  the job does not report is held, and the next UPDATE or BACKWARD that
  reaches its slot reports it, so the recovery of the interface
  specification (UPDATE, Recovering from a write error) applies every
  gradient exactly once. An UPDATE abort also stops the optimizer's reads.
- In BACKWARD and UPDATE a failed row or state word write-back is reported
  whatever failure of another kind came first.
- The write engine marks a request that it dropped after a stop at its
  acknowledgement, and shows the range of every write it accepts to the read
  engine in the same cycle, so a new write entry no longer holds the reads
  for a cycle.
- A unit port wired to a port of its top takes the delays of the top's
  constraints in the unit layouts, and `make pnr-table` checks the lists of
  such ports against the tops.
- Lint no longer waives unused handshakes of the core's clients.

The interface specification also states several rules that the design
keeps but the text gave otherwise or left open: the bag charged for a
bag-list error, a late MERGE abort, the reads left after a SELECT_PACK
abort, the gradient stream flush after a failed check, the opcode field of
the status block, FENCE counts, the region check, and aborts around the
command ring.

Every figure below was measured on this tree, whose RTL is that of commit
`7e0389b`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unit-by-unit layout of both builds, with the tops' port delays on every unit port wired to a top-level port | every net routed, no DRC violation, no negative slack at both corners, routed netlist equal to RTL | all 34 units pass (16 LQ, 18 LB); worst setup slack 1.496 ns (LB read engine, slow corner), worst hold slack 0.084 ns (LB accumulator, fast corner); every routed netlist proved equal to its RTL | `make pnr` |
| LQ synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +0.87 ns in the timing report, 0.008 ns to spare in the layout estimate; 363,399 cells, 67,366 registers, 16 SRAM macros | `make synth` |
| LB synthesis at 64 MHz, SG13G2 slow corner | no negative slack | worst slack +0.53 ns in the timing report, 0.01 ns to spare in the layout estimate; 588,720 cells, 99,722 registers, 24 SRAM macros | `make synth-lb` |
| LQ synthesized netlist: six rounds of all five jobs, and every control output known after reset from an unknown start | pass | both pass (156,199 cycles; every control output known in the 404 cycles after reset) | `make gls` |
| LB synthesized netlist: the same | pass | both pass (47,386 cycles; every control output known in the 406 cycles after reset) | `make gls-lb` |
| LB idle power against a gather window (report_power on the synthesized netlist, typical corner) | under 3% | 0.40% (idle 0.375 mW, gather 94.08 mW) | `make power-lb` |
| AHB cycles with a data phase, LQ GATHER of 32-lookup bags of 64-element rows, zero-wait memory | at least 90% | 99.9% | `make bw-lq` |
| AXI R-channel cycles with a beat, LB GATHER of the same bags, 40 cycles of read latency | at least 85% | 99.1% aligned, 98.9% misaligned | `make bw-lb` |
| LB gradient stream, 24 bags of 32 lookups of 64-element rows, a beat offered every cycle | every offered beat taken but for the slot pipeline's stalls | 384 of 384 beats; 12,925 cycles; no idle pipeline cycle | `make stream-rate-lb` |
| UPDATE cycles per row, 256 rows, write responses 3 cycles after the last beat | at or below the rates of the tree before the one-row write-back (the bounds of `update_rate` and `update_rate_lb`) | LQ zero-wait: 8.36 (bound 8.37, dim 8 SGD), 10.39 (10.40, dim 8 Adagrad), 129.45 (129.48) and 131.45 (131.48) at dim 128. LB behind 4 cycles of read latency: 2.49 (2.5) and 6.57 (6.6) at dim 8, 34.40 (34.4) and 37.97 (38.0) at dim 128; behind 40 cycles: 6.49 (6.5), 12.38 (12.4), 36.09 (36.1), 40.09 (40.1) | `make opt-rate` |
| Seeded LQ rounds of GATHER, BACKWARD, UPDATE, SELECT_PACK and MERGE, bit-exact against the model, packets decoded with their CRC checked | 200 pass | 200 passed, 0 failed (4.12 million cycles) | `make rounds` |
| Seeded LB rounds of the same five jobs, bit-exact, packets recomputed with NumPy | 200 pass | 200 passed, 0 failed (1.38 million cycles); NumPy check of 200 jobs and 149 packets, 0 differ | `make rounds-lb` |
| Line and branch coverage of each build's RTL, and the test plan's cover points | 90% each per build, every point hit or excluded | LQ 98.5% lines, 98.9% branches, 146 plan points hit, 5 excluded with reasons; LB 95.8% lines, 99.3% branches, 182 plan points hit, 4 excluded with reasons | `make coverage` |
| Formal proofs and bounded checks | pass | 35 tasks pass, the read engine's hazard environment with the write engine's announcement of each accepted write | `make formal` |
| One-line RTL faults | every row killed or settled, at most two waived | 81 rows: 66 killed, 6 killed by another or an added test, 7 proved equivalent, 2 waived (M08, M18), none open | `make mutants` |
| CI in a fresh clone with an empty HOME | all pass | 688 passed, 0 failed, in 19 minutes of wall time and 69 minutes of user CPU time on eight cores | `.ci/run` |

The layouts of the command processor, the optimizer, the read engine and the
write engine of both builds ran on this tree's RTL, two at a time with two
cores each. The other 26 units' RTL and constraints are those of commit
`7cedcb1`, and their layouts are from that run. The synthesized netlists of
the gate-level and power runs are those of `make synth` and `make synth-lb`
above. The equivalence proofs of the seven settled mutants
(`make mutants-equiv`) all hold on this tree. `make cost-lq`, `make cost-lb`,
`make merge-cost`, `make index-wrap` and `make regions-lq` were not run on
this tree, and `.ci/run` ran on commit `b5c554d`, after which only
documents changed.

#### Unit layouts

Worst setup slack at the slow corner and worst hold slack at the fast
corner of each unit, from `make pnr`:

| Unit | LQ cells | LQ setup / hold (ns) | LB cells | LB setup / hold (ns) |
|---|---|---|---|---|
| `ldm_apb_slv` | 437 | 1.914 / 0.208 | | |
| `ldm_axil_slv` | | | 941 | 5.133 / 0.186 |
| `ldm_ahb_mst` | 6,218 | 4.200 / 0.188 | | |
| `ldm_axi_mst` | | | 2,785 | 3.974 / 0.189 |
| `ldm_axis_in` | | | 2,527 | 4.317 / 0.197 |
| `ldm_axis_out` | | | 2,469 | 3.841 / 0.196 |
| `ldm_pwr` | 155 | 4.233 / 0.207 | 155 | 4.233 / 0.207 |
| `ldm_regs` | 1,946 | 4.873 / 0.194 | 1,941 | 4.834 / 0.201 |
| `ldm_cmd` | 19,332 | 4.635 / 0.142 | 19,580 | 4.604 / 0.157 |
| `ldm_idx` | 86,752 | 3.139 / 0.163 | 89,750 | 3.353 / 0.174 |
| `ldm_pool` | 67,201 | 7.509 / 0.186 | 116,109 | 6.137 / 0.177 |
| `ldm_gacc` | 32,384 | 4.393 / 0.108 | 66,880 | 2.234 / 0.084 |
| `ldm_opt` | 67,722 | 3.626 / 0.119 | 210,303 | 2.438 / 0.151 |
| `ldm_dfb` | 46,293 | 4.087 / 0.172 | 95,718 | 3.466 / 0.171 |
| `ldm_dnl` | 15,952 | 4.908 / 0.168 | 17,808 | 4.694 / 0.166 |
| `ldm_topk` | 15,558 | 4.652 / 0.152 | 19,822 | 4.149 / 0.170 |
| `ldm_pkt` | 33,876 | 5.308 / 0.156 | 36,613 | 5.577 / 0.185 |
| `ldm_upq` | 1,859 | 4.366 / 0.194 | 1,879 | 4.287 / 0.194 |
| `ldm_gather` | 65,769 | 3.184 / 0.186 | 52,782 | 1.496 / 0.185 |
| `ldm_wr` | 26,075 | 2.280 / 0.164 | 34,139 | 2.263 / 0.165 |

## Known issues

Every line below is a failing check, a missed target, a weakness or a
feature that is not built, with its reason.

- The later features of the requirements after the downlink merge
  (norm clipping with noise, secure-aggregation masking, INT4 rows and
  quotient-remainder tables) are not built. SELECT_PACK refuses the CLIP and
  NOISE control bits with BAD_FIELD, as it refuses every reserved bit. Of
  clipping and noise, the specification, the register header's fields, the
  AES-128 unit with its unit bench and the reference model's part are in
  the tree. The clip and noise units, the command processor's option checks,
  the noise block read, the packetizer's correction and every top-level test
  of the options are not built, and review rows N1 to N5 have no test yet.
- Each MERGE pass reads the first ``min(PKT_STRIDE, 1,048)`` bytes of every
  slot, padding included, so that its requests never wait for a packet's
  LENGTH. A slot stride much larger than the packets costs bus beats.
- A MERGE of a table whose rows are padded (STRIDE above 2 x dim) still
  makes one request per row part, so at dim 8 a request is two LB beats and
  the eight reorder slots hold only about 16 snapshot words. Behind 40 cycles
  of read latency such a merge is below the bus rate, and three padded
  points of `make merge-cost` at dim 8 and stride 24 come to 1.156, 1.201
  and 1.244 there. The target's memory settings (4 cycles of latency) give
  at most 0.904 on the same points.
- In the merge pass the failures of the decoder, of the snapshot reads and
  of the two write clients are reported in the order in which they reach the
  command processor. Two failing writes of one MERGE are tested
  (`merge_two_write_errors`, `merge_packed_error_limits`), but a decoder
  failure and a bus error in one job are not. The model cannot
  tell in which pass an abort took effect, so after an abort it does not
  check that the table region and SNAP_OUT are untouched, which the
  specification promises for an abort in the check pass.
- The decoder's unit bench does not feed the coverage step, which takes the
  decoder's coverage from the top-level tests. The LB build excludes four
  plan points with their reasons (`doc/test_plan.rst`), and the 16 lines of
  the CRC-32 unit's constant function count as missed in both builds,
  because the exclusion list cannot name a line range.
- The LB rounds check their MERGE jobs against the model only; the SoftFloat
  merge check takes the dumps of the MERGE tests.
- `duplicates` pairs the recovery steps of the UPDATE recovery and abort
  tests with each other, the LB merge check's dump reader with the selection
  check's, the merge datapath's table and SNAP_OUT write blocks with each
  other, the command processor's capture branches with each other, the two
  copies of the report logic in the command processor's mutant miter, the
  read engine bench's announced-write tests with each other, and setup blocks
  inside `tests_merge_errors.cpp`, `tests_held_rows.cpp` and the decoder
  bench.
- Seven modules have more than 600 lines that are neither blank nor
  comments, port lists included: `ldm_opt.v` (795, with the held-row table's
  wiring and the write-back start), `ldm_dfb.v` (786, with the MERGE report
  and the shared snapshot client beside the delta pass), `ldm_cmd.v` (685),
  `ldm_wr.v` (685, with the row of a failing MERGE burst, the drop flag and
  the write announcement added), `ldm_idx_dedup.v` (619), `ldm_gacc.v` (615)
  and `ldm_dfb_merge.v` (601). The requirements split a module past about 600 lines of logic,
  and these were not split.
- Eight formal tasks stay bounded (`formal/README.rst`). The read engine's
  per-client beat count is proved only to depth 13 and its response words to
  depth 15, on both bus widths, at 3 slots and bursts of up to 4 beats: depth
  13 reaches the last beat of the fastest 4-beat burst and depth 15 the last
  word of the fastest request that fills one, and nothing slower. k-induction
  did not finish in 10 minutes and abc pdr did not converge in 15 on either.
  The write engine's hazard table stays bounded (depth 10 and 11), and so
  does the slot pipeline's order (depth 24 LQ, 22 LB, which covers one whole
  operation and part of the next). The formal environment of the slot
  pipeline asserts reset only in the first cycle, so a reset in mid-job is
  covered by simulation alone. The simulation mirror of the read-engine
  properties keeps the widths of 8 slots, and the LB build has no mirror of
  the slot pipeline's order properties.
- `tests_select.cpp` still repeats some of its own setup blocks inside the
  file, as each build's file did before (`duplicates` lists them). They are
  not repeats between the builds.
- The layout times each unit alone. A unit port wired to a port of its top
  takes the delays of the top's constraints, and every other port 30% of
  the period (`syn/pnr/README.rst`, Constraints). A path from a top-level
  input through one unit into another, such as PSEL through the APB slave to
  the register block's clock gate, is timed whole only by the full-size
  synthesis, and each unit times its ports from its own clock pin, without
  the clock gate and the top's clock tree. The glue of `ldm_core` and of
  both tops is not laid out, and the PDK's DRC and LVS decks were run on no
  unit but the LQ upload queue (DRC only). Hold repair adds many input
  buffers, because the minimum input delay is taken from an ideal clock
  edge. `make pnr-table` elaborates the tops with the open elaborator, not
  the synthesis tool, and compares only the parameters that a unit can be
  given.
- The LB stream input takes the ungated clock for its ready flop beside its
  gated one, so its equivalence check runs with the clock control rule off,
  and glitches on its clocks are not looked for there.
- The layout estimate of both synthesis runs leaves only a few picoseconds
  (0.01 ns LQ, 0.005 ns LB) on paths inside the read engine and the LB
  optimizer, although the timing reports give +1.22 ns and +0.60 ns and
  every unit layout meets timing by at least 2.36 ns. Synthesis spends spare
  time on area, and the estimate moves between runs.
- 60% of the LB idle power is the AXI4-Lite slave's 149 registers on the
  free-running clock. The target is met, and a clock gate that opens on a
  register access would remove most of it.
- Several UPDATE rates sit within 0.03 cycles per row of the bounds of
  `update_rate` and `update_rate_lb` (LB 2.49 against 2.5 and 34.40 against
  34.4, LQ 8.36 against 8.37), so a change of a cycle in the write-back or
  the reads can fail them. The write engine's checker asserts that a row and
  its state word leave as one unit, but the engine itself does not enforce
  it.
- When the status block write of an UPDATE or BACKWARD fails, the ERR
  registers show that failure only. A row write error that the block
  reported then leaves its row undefined, neither held nor named by a later
  job (interface specification, Status block; design review W5). Keeping
  the row held until the block is acknowledged could leave eight rows held
  and close the write-back window.
- The LB selection cost counts read and write beats together. On the read
  channel alone, points from N 8,192 up would exceed the allowance.
- With bags of one or two lookups the LB lanes stall between bags, because
  the bag buffer holds two bags (design review T5): at most 67% of cycles
  issue at dim 8 and 97% at dim 128. No requirement sets a gradient stream
  rate, and `make stream-rate-lb` measures 32-lookup bags only.
- The gradient port takes a beat offered in the cycle of a stop and drops
  it, and it stays open for one cycle after CTRL.FLUSH_END clears the flush,
  so software must read STATUS.FLUSH as 0 before it lets the accelerator
  send a later job's gradients (design review U1 and U2). The new gradient
  port assertions run in simulation only, and the APB slave's ready relies
  on a rule (a register answer only for an issued access) that a checker
  asserts in simulation but no proof covers.
- On LQ the AHB-Lite returns reads in order, so `update_two_read_errors`
  never places the later row's error first there; LB does. Cover points
  bound in units with a gated clock may miss events while that clock is
  closed (the flush points were moved to the top's clock for this reason).
- `update_abort_read_error` accepts ABORTED with any prefix of at most the
  rows below the failing one written back, because the ports do not show
  when a row starts. An UPDATE abort also stops the optimizer's reads, and
  every run of the test on both builds ends ABORTED, so the READ_ERROR
  outcome that the specification also allows there is not seen. Two failing write
  requests answered out of order on AXI4 are tested in UPDATE (a row and its
  state word), BACKWARD (a row and its state word), SELECT_PACK and MERGE,
  but on LQ the second request of SELECT_PACK and of MERGE never reaches the
  bus after the first error, so the report between two requests is checked
  on LB only there. The bench fails a whole LB bus word, so a fault on a word
  that two state words share fails both (`held_row_state_word` expects the
  lower row first).
- After a BACKWARD failure that no victim caused (a bag-list read error or
  a stream error), the model still accepts write-backs of several later
  victims in lookup order, although one victim is written back at a time.
  After a failed victim it accepts none. It also accepts READ_ERROR or
  STREAM_ERROR at the lookup that would evict a held row, or a victim that
  the bus does not show written, because the ports do not show whether that
  lookup was reached.
- The model checks that no more than 8 - H rows are being written at once
  from the bus's write bursts only in the tests that watch rows
  (`dv/tb/row_recovery.h`). Other UPDATE tests, the rate tests among them,
  check only that at most 8 - H rows fail. On LQ a row's first address phase
  falls in the cycle of the previous row's last response, so an overlap of
  one cycle is not seen.
- On LQ no test fails a bag-list read while a victim write-back is on the
  bus, because the index fetcher reads ahead and then waits for the lookups,
  and none is applied while a lookup waits for its victim. The LQ late-victim
  tests use a failed check, an abort and a gradient read error instead.
- The specification does not say what a region, a ring or an array that
  would run past the top of the address space does. The tests place the
  last byte of a request at 0xFFFFFFFF (`addr_top_*`) but never across it.
- The deduplication window is smaller than 256 rows for rows of more than 32
  elements: it is min(256, 8192 / P) rows with P the dimension rounded up to a
  power of two, so 128 rows at 64 elements and 64 rows at 128. The slot
  buffer is 32 KB, and 256 rows of 128 elements at 32 bits would need 128 KB.
  We keep the 32 KB figure and state the smaller window.
- `make rounds` (30 minutes under load), `make rounds-lb`, `make cost-lq`,
  `make cost-lb`, `make merge-cost`, `make index-wrap` and `make regions-lq`
  run outside CI.
  `make regions-lq` (two regions of 2^20 elements, about an hour) was last run
  before the write engine's four-beat bursts and not on the release tree; the
  same test at 2^12 elements per region runs in `make test-top`. The full
  `make index-wrap` runs take longer than the 600 s limit of a top-level
  test (up to 30 minutes), so CI runs the same steps at index 256.
- The Murphi run of the LB slot pipeline has five lookups instead of six,
  because six took over five minutes; the six-lookup run (689,395 states, no
  error) was made outside `make model`, which needs the `rumur` package.
- The SELECT_PACK status block follows the acknowledgement of the producer
  index word instead of sharing its barrier, which costs one write round trip
  per job (design review R12), so that a failed producer index write shows in
  the status block. No test counts NaNs near 2^20.
- The gate-level runs use one seed, no bound checkers and no power tests, and
  their start from X checks the control outputs only. M19 was taken out of
  the mutant table, because its line now chooses between the LQ and LB
  quantizers and the mutant no longer builds. A `MUTANTS_ROWS` filter that names no row runs every row.
