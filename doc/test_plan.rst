Test plan
=========

This plan maps every feature of the Loudi-EMB interface specification to the
tests that exercise it and to the cover points that show it was reached. It
covers the LQ build. The LB build runs the shared top-level tests below and
its own (``make test-lb``) for GATHER, BACKWARD, UPDATE, FENCE, its bus ports
and both streams, with every row write-back of BACKWARD and UPDATE recomputed
with SoftFloat. It also has unit testbenches of the binary32 units
(``make test-fp32``) and of the LB optimizer arithmetic
(``make test-optf32``). Its cover points are listed under LB cover points.

Testbenches
-----------

Every test is self-checking. Expected values come from the transaction-level
reference model in ``dv/model`` or, for the selection and the optimizer, from
an independent NumPy recomputation. The top level runs with the bound
assertion checkers on, from a random initial state, with wait states and
injected bus errors where a test asks for them.

============== ==================== ===============================================
Bench          Make target          Scope
============== ==================== ===============================================
``tb_lq``      ``make test-top``    LQ top level through APB, AHB-Lite, interrupts
                                    and the Q-channel, against the reference model
``tb_lb``      ``make test-lb``     LB top level through AXI4-Lite, AXI4, both
                                    streams, interrupts and the Q-channel, against
                                    the reference model, NumPy and SoftFloat
``tb_gather``  ``make test-gather`` read engine on 4-byte and 8-byte buses, with
                                    ID reordering and beat interleaving
``tb_topk``    ``make test-topk``   top-k selector against the model and NumPy
``tb_pkt``     ``make test-pkt``    packetizer and upload queue, packets decoded
                                    and their CRC checked with zlib
``tb_slot``    ``make test-slot``   deduplicator, accumulator and optimizer; the
                                    same bench and tests built for LB, with the
                                    gradient stream port, against the model's
                                    binary32 arithmetic
``tb_dnl``     ``make test-dnl``    downlink decoder of both builds with random and
                                    corrupted packets, against the model's decoder
``tb_aes``     ``make test-aes``    AES-128 keystream unit at one block every two
                                    cycles (LQ) and every cycle (LB), against the
                                    model's AES-128 and typed-in known answers
============== ==================== ===============================================

The selection and packetizer benches also build for LB (``make
test-topk-lb``, ``make test-pkt-lb``), with binary32 lanes, a 64-bit bus and
expected values from the model's LB arithmetic. They run the same tests, and
``pkt:scale_clamp`` takes its scales to the LB limits of -24 and 15.

The packetizer bench also holds the CRC-32 unit alone, once with 32-bit and
once with 64-bit words, in both builds. ``pkt:crc_word32`` and
``pkt:crc_word64`` run packets of random bytes through it, a word a cycle with
random gaps and random bytes above the count, and compare the result with
zlib's crc32 after every word. Every byte count of the last word comes up at
several lengths, and packets start from reset, from a start of their own and
with start beside their first word, with one reset in mid-packet.

Both top-level benches are built from one harness in ``dv/tb``. The bench
core, the scenario library and the tests in ``tests_*.cpp`` compile into both
binaries. Each build adds its port adapter (``bus_ahb.cpp`` with APB, or
``bus_axi.cpp`` with AXI4-Lite and ``stream.cpp``) and the tests of what it
alone has, in files that end in ``_lq`` or ``_lb``. A shared test keeps a seed
per build, so each build runs the stimulus of the test it replaced, and a
build that had no such test gets a seed of its own. These tests run on both
builds:

- ``gather_sum``, ``gather_mean``, ``gather_weighted``, ``gather_start``
- ``fence_basic``, ``fence_match``, ``fence_poll_change``,
  ``fence_timeout``, ``fence_abort``, ``fence_bus_error``, ``fence_interval``,
  ``ring_queue_doorbell``, ``ring_disable``, ``reg_access``,
  ``reg_refused_busy``, ``irq_w1c``, ``unsupported_ops``
- ``err_bad_field``, ``err_bad_table``, ``err_index_range``,
  ``err_bag_too_long``, ``err_bag_checks``, ``err_bus_descriptor``,
  ``err_bus_bag_list``, ``err_bus_row``, ``err_bus_status``, ``abort_gather``,
  ``abort_fence``, ``err_abort``
- ``q_deny_fence``, ``q_deny_halted``, ``q_deny_irq``, ``q_inflight_resume``,
  ``q_doorbell_race_resume``, ``q_status_race_resume``
- ``status_opcode_fetch``, ``update_two_read_errors``
- ``train_repeat_evict``, ``train_q_slots``
- ``cmd_index_wrap``, ``upq_index_wrap``, ``update_abort_read_error``
- ``update_write_error_recovery``, ``update_write_error_recovery_adagrad``,
  ``update_abort_write_error``, ``backward_abort_write_error``
- ``victim_late_error_index_range``, ``victim_late_error_bag_too_long``,
  ``victim_late_error_abort``
- ``held_rows_update``, ``held_row_state_word``, ``held_row_backward_evict``,
  ``held_row_rerun_fails``, ``held_row_abort``, ``held_rows_reset``
- ``select_basic``, ``select_equal``, ``select_k0``, ``select_k_above``,
  ``select_invariants``, ``select_leb_boundary``, ``select_payload``,
  ``select_ring_full``, ``select_abort``, ``select_bus_error``,
  ``select_emit_read_error``, ``select_reset``, ``select_gating``,
  ``select_bad_fields``, ``select_cost``, ``spec_select_word14``
- ``addr_top_select``, ``addr_top_select_control``, ``addr_top_prod_word``,
  ``addr_top_ring``

Some shared bodies run under a name per build, because the release targets,
the gate-level runs or the mutation table name them:

- the round regressions, ``rounds_short`` on LQ and ``rounds_short_lb`` on
  LB, where ``rounds_select_lb`` runs the same rounds without BACKWARD and
  UPDATE
- the training modes, ``train_modes`` on LQ and ``train_modes_sgd_lb`` and
  ``train_modes_adagrad_lb`` on LB
- the reset in mid-BACKWARD, ``train_first_after_reset`` on LQ after its
  first job from reset, and ``train_reset_lb``
- the training bus errors, which the LQ ``train_errors`` runs in turn before
  its table mismatch and abort, and LB as ``train_row_write_error_lb``,
  ``train_state_errors_lb`` and ``train_eviction_error_lb``

The rounds check every SELECT_PACK against the stable sort of the keys on LQ
as well, which covers the error-feedback check that LQ made before.
``train_reset_lb`` also checks the BACKWARD status and the empty slot buffer
after its UPDATE, and the LQ state word write error checks ITEM and the UPDATE
that follows.

A shared test writes its stimulus and checks once. The element format, the
bus timing of a step and the port that a check watches come from the bench,
and where the two builds differ in a value (the acc of an element, the size of
a region, the wait pattern) the test gives both. The SELECT_PACK tests take
their region inputs, expectations and checks from ``select_region.cpp``,
which computes acc and the keys as int16 and int32 (LQ) or bfloat16 and
binary32 (LB).

Some shared tests replace tests that had other names. The old names are no
longer run:

============================== ================================================
Test                           Replaces
============================== ================================================
``train_repeat_evict``         LB ``train_repeat_evict_lb``
``train_q_slots``              LB ``train_idle_q_lb``
``err_bad_field``              LB ``err_bad_opcode_field``
``select_basic`` and the other LB ``select_lb_basic``, ``select_lb_equal``,
SELECT_PACK tests above        ``select_lb_k0``, ``select_lb_k_above``,
                               ``select_lb_invariants``,
                               ``select_lb_leb_boundary``,
                               ``select_lb_payload``, ``select_lb_ring_full``,
                               ``select_lb_abort``, ``select_lb_bus_error``,
                               ``select_lb_emit_read_error``,
                               ``select_lb_reset``, ``select_lb_gating``,
                               ``select_lb_bad_fields``, ``select_lb_cost``
                               (each by the name without ``lb_``)
``select_emit_read_error``     the emit-pass read error case of the LQ
                               ``select_bus_error``
============================== ================================================

``select_emit_read_error``, ``select_reset`` and ``select_gating`` are new on
LQ, and ``spec_select_word14`` is new on LB. ``select_bus_error`` now injects
on every client on both builds, ``select_bad_fields`` runs the full list of
field checks on both, and ``select_k0`` checks on both that k of zero reads no
residual-out. ``train_q_slots`` checks the clock gates and SRAM selects after
its BACKWARD and UPDATE on LQ as well. ``err_bad_field`` checks a nonzero
START[20] and an odd WEIGHTS address that is not read on LB as well.
``gather_start`` and ``err_bad_table`` run the cases of both former tests on
each build.

``fence_interval`` keeps a check of its own per bus. On the AHB every poll
takes the same cycles beyond INTERVAL, and on AXI4 a poll is requested at
least two cycles after INTERVAL has passed.

In the tables below a bare test name is a top-level test. A unit-bench test
carries its bench as a prefix (``gather:``, ``topk:``, ``pkt:``, ``slot:``,
``fp32:``, ``optf32:``). The binary32 benches run all their vector groups in
one process, which the coverage run names ``vectors``.

Coverage
--------

``make coverage`` builds every bench of both builds again with line and user
coverage and runs every test. It fails when lines or branches of the RTL of
either build fall below 90%, and it fails when a cover point of this plan is
not hit in its build, unless the table Excluded cover points (LQ) or LB
excluded points (LB) gives it a reason. The cover points are
``cover property`` statements in the checkers of ``dv/checkers/cover``, bound
to the unit that sees the event. The run reads this document itself. It
fails on a line of a cover point table that it cannot parse, on a point
listed here that is missing from the coverage data, on a point of
``dv/checkers/cover`` that is not listed here, and on a name in a Tests
column that no bench lists. The state of every point is written to
``cover_points.txt`` in the coverage report folder.

Features
--------

Each row is a feature of the specification, named by its section. The cover
points are described under Cover points.

Registers and command ring
~~~~~~~~~~~~~~~~~~~~~~~~~~

============================ ========================================== =============================
Feature                      Tests                                      Cover points
============================ ========================================== =============================
Register map, strobes,       ``reg_access`` ``reg_refused_busy``        none
PSLVERR, refused writes
IRQ_STATUS W1C, interrupt    ``irq_w1c`` ``q_deny_irq``                 none
lines
Doorbell, ring order, wrap   ``ring_queue_doorbell`` ``ring_wrap``      ``c_status_ok``
Ring indices across 2^16     ``cmd_index_wrap`` (``make index-wrap``)   none
Clearing CTRL.ENABLE         ``ring_disable`` ``q_deny_pending``        ``c_q_deny_doorbell``
Read-ahead discarded on halt ``ring_prefetch_rewrite``                  none
Halt after a failure, resume ``err_bad_field`` ``err_index_range``      ``c_q_deny_halted``
                             ``q_deny_halted``
Field checks and their order ``err_bad_field`` ``err_bad_table``        ``c_status_bad_opcode``
                             ``select_bad_fields``                      ``c_status_bad_field``
                                                                        ``c_status_bad_table``
Status block and ERR         ``err_bus_status`` ``err_bus_random``      ``c_wr_err_status``
registers                                                               ``c_wr_barrier_status``
Empty jobs of every kind     ``unsupported_ops`` ``q_deny_pending``     ``c_job_fence_nowait``
STATUS opcode, zero while a  ``status_opcode_fetch``                    none
descriptor is fetched
============================ ========================================== =============================

Jobs
~~~~

============================ ========================================== =============================
Feature                      Tests                                      Cover points
============================ ========================================== =============================
GATHER sum, mean, weighted   ``gather_sum`` ``gather_mean``             ``c_job_gather_sum``
sum                          ``gather_weighted`` ``gather_random``      ``c_job_gather_mean``
                                                                        ``c_job_gather_weighted``
GATHER rows at any 2-byte    ``gather_align`` ``gather:boundary``       none
alignment, 1 KB boundary     ``gather:align_size_sweep``
GATHER saturation            ``gather_saturate``                        none
GATHER from START            ``gather_start``                           none
GATHER row dimensions        ``gather_random`` ``rounds_short``         ``c_dim_gather_8`` to
                                                                        ``c_dim_gather_128``
FENCE wait, interval, limit  ``fence_basic`` ``fence_poll_change``      ``c_job_fence_wait``
                             ``fence_interval`` ``fence_timeout``       ``c_status_fence_timeout``
BACKWARD pooling modes and   ``train_modes`` ``train_basic``            ``c_job_backward_sum_sgd`` to
optimizers                   ``slot:sum_d8`` ``slot:weighted_d13``      ``c_job_backward_weighted_adagrad``
BACKWARD continued from      ``train_errors`` ``slot:start_mid_bag``    none
START and LOOKUP
Deduplication, eviction      ``train_repeat_evict``                     ``c_dedup_hit``
inside the job               ``slot:thrash_set_d8``                     ``c_dedup_evict``
                             ``slot:repeat32_d8``                       ``c_dedup_victim_wait``
UPDATE with SGD and Adagrad  ``train_modes`` ``update_every_dim``       ``c_job_update_sgd``
                                                                        ``c_job_update_adagrad``
UPDATE at every row          ``update_every_dim``                       ``c_dim_update_8`` to
dimension                                                               ``c_dim_update_128``
Adagrad sum of zero raised   ``update_zero_sum``                        none
to one
Slot buffer of another table ``train_errors``                           ``c_status_table_mismatch``
SELECT_PACK selection and    ``select_basic`` ``select_invariants``     ``c_topk_passes_1`` to
passes                       ``topk:random_large`` ``topk:max_k``       ``c_topk_passes_4``
SELECT_PACK value formats    ``select_invariants`` ``pkt:random_int8``  ``c_job_select_int8``
                             ``pkt:random_raw``                         ``c_job_select_raw``
                                                                        ``c_pkt_int8`` ``c_pkt_raw``
Packet payload limits        ``select_payload`` ``pkt:payload_64``      ``c_pkt_payload_64_full``
                             ``pkt:payload_1024``                       ``c_pkt_payload_1024_full``
Upload ring, full ring       ``select_ring_full``                       ``c_upq_full_wait``
                             ``pkt:ring_full_late_consumer``            ``c_upq_full_resume``
Upload ring indices across   ``upq_index_wrap`` (``make index-wrap``)   none
2^16, full and not full
Producer index publication   ``select_basic`` ``pkt:write_error_prod``  ``c_wr_barrier_publish``
Two regions of one table     ``select_regions``                         none
under one round
State left by a failure      ``spec_lfsr_failed_row``                   none
(LFSR steps, set pointer,    ``spec_set_pointer_after_failure``
slots after an UPDATE read   ``spec_update_read_error_slots``
error, ERR_COUNT, word 14)   ``spec_err_count_writebacks``
                             ``spec_select_word14``
                             ``bus_error_opt_row``
                             ``bus_error_opt_state``
Two read errors in one       ``update_two_read_errors``                 ``c_rd_err_ostate``
UPDATE, the lowest slot
reported
Abort after an UPDATE read   ``update_abort_read_error``                none
error
Recovery from a failed       ``update_write_error_recovery``            ``c_opt_held_insert``
UPDATE write-back, every     ``update_write_error_recovery_adagrad``    ``c_wr_drop_orow``
gradient applied once        ``update_write_error_recovery_reversed``   ``c_wr_drop_ostate``
                             ``update_write_error_recovery_last_burst``
Abort ahead of a failing     ``update_abort_write_error``               ``c_cmd_row_write_over_abort``
row write-back               ``backward_abort_write_error``
Victim write-back failing    ``victim_late_error_index_read``           ``c_cmd_row_write_over_read``
after another failure of     ``victim_late_error_short_packet``         ``c_cmd_row_write_over_stream``
its BACKWARD                 ``victim_late_error_short_packet_late``    ``c_cmd_row_write_over_check``
                             ``victim_late_error_index_range``          ``c_cmd_row_write_over_abort``
                             ``victim_late_error_bag_too_long``
                             ``victim_late_error_abort``
                             ``victim_late_error_gradient_read``
Held rows, reported one by   ``held_rows_update``                       ``c_opt_held_report_update``
one in the UPDATE recovery   ``held_rows_update_reversed``              ``c_opt_held_withheld``
                             ``held_row_state_word``                    ``c_opt_row_start_held``
                             ``held_row_rerun_fails``
Held row met by a BACKWARD   ``held_row_backward_evict``                ``c_opt_held_evict_backward``
eviction, an abort and a     ``held_row_abort`` ``held_rows_reset``
reset
UPDATE rate                  ``update_rate`` ``update_rate_lb``         ``c_opt_window_full``
                             (``make opt-rate``)
Rounds of all four jobs      ``rounds_short``                           none
============================ ========================================== =============================

The ring indices count modulo 2^16 and start at zero after reset, so only
65,536 jobs or packets take one across its wrap. ``cmd_index_wrap`` and
``upq_index_wrap`` cross it under ``make index-wrap``, which runs outside CI.
In ``make test-top`` and ``make test-lb`` they take the same steps at index
256: the doorbell over both sides, the failing jobs' ring indices, and the
upload ring filling with UPQ_CONS held two packets short of the index. These
runs check the ring order and the full ring but not the wrap itself.

We ran the four runs of ``make index-wrap`` one at a time rather than through
the target. ``cmd_index_wrap`` passed on LQ (2,459,024 cycles, 411 s) and on
LB (2,005,850 cycles, 346 s), and ``upq_index_wrap`` passed on LQ (8,773,094
cycles, 1,812 s) and on LB (3,967,405 cycles, 1,557 s).

Read and write engines, bus and power
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================ ========================================== =============================
Feature                      Tests                                      Cover points
============================ ========================================== =============================
Bursts, 1 KB boundary, AHB   ``gather_align`` ``bw_lq``                 none
burst types
Reorder buffer, return order ``gather:reorder_interleave``              ``c_gather_slots_all``
                             ``gather:in_order`` ``gather:soak``        ``c_gather_out_of_order``
Slot reservation             ``gather:reservation``                     ``c_gather_reserve_hold``
                             ``gather:reservation_join``
Engine reads after engine    ``gather:hazard_directed``                 ``c_gather_hazard_hold``
writes                       ``gather:hazard_random`` ``select_equal``  ``c_gather_announce_head_load``
                             ``gather:hazard_top``                      ``c_gather_announce_head_overlap``
                             ``gather:hazard_head_load``
Write barriers               ``select_basic`` ``err_bus_status``        ``c_wr_barrier_status_wait``
                                                                        ``c_wr_barrier_publish_wait``
Q-channel accept and deny    ``q_accept_idle`` ``q_deny_bursts``        ``c_q_accept``
                             ``q_deny_fence`` ``q_deny_halted``         ``c_q_deny_job`` and the
                             ``q_deny_irq`` ``train_q_slots``           other ``c_q_deny`` points
                             ``q_deny_pending``
Q-channel around a doorbell  ``q_doorbell_race`` ``q_status_race``      ``c_q_accept``
and a job's last status
write
Power-off and power-on after ``q_inflight_resume``                      ``c_q_accept``
an accept, ring resumed      ``q_doorbell_race_resume``
                             ``q_status_race_resume``
Clock gate per job           ``gate_per_job``                           none
Idle power                   ``idle_power``                             none
Idle power of the LB netlist ``power_windows_lb`` (``make power-lb``)   none
Gather bandwidth             ``bw_lq``                                  none
Requests that end at the     ``addr_top_select``                        none
last byte of the address     ``addr_top_select_control``
space                        ``addr_top_prod_word`` ``addr_top_ring``
============================ ========================================== =============================

The four ``addr_top`` tests place the memory of one kind of request in the
last bytes of the address space, with reads that answer in 4 cycles and
writes that complete 400 cycles after their last data beat (LB), or 3 wait
states on every read transfer and 400 on the last write transfer of every
burst (LQ). Every result is compared with the model.

- ``addr_top_select`` runs a SELECT_PACK of INT8 values, FIRST 0, N 16, k 5
  and PAYLOAD 64 with RES_OUT at 0xFFFFFFC0, so that the delta pass writes
  the last 64 bytes and every later pass reads them back. It checks the
  packets, the residual-out words, the error feedback, UPQ_PROD, the
  published word and the status block. On LB it also checks that no AR
  handshake overlaps a write whose BRESP is still owed, and that the passes
  read the words back.
- ``addr_top_select_control`` runs the same job with RES_OUT at an ordinary
  address.
- ``addr_top_prod_word`` publishes UPQ_PROD at 0xFFFFFFFC after two
  SELECT_PACK jobs, each behind the write barrier.
- ``addr_top_ring`` runs GATHER, SELECT_PACK, FENCE and GATHER in a ring of
  two entries at 0xFFFFFF80, whose second entry writes its status block to
  0xFFFFFFF0 to 0xFFFFFFFF, and then a FENCE, a SELECT_PACK that fails its
  checks in that entry and the job after it in entry 0.

Every one of them also fails on a request below the set-up memory, where a
burst that wrapped past the top would land.

The read engine bench's ``hazard_top`` holds one hazard entry near the top of
the address space for 300 cycles and issues one read against it. A read that
overlaps the entry must wait until the entry drops, and one that does not
must finish within 120 cycles. Besides overlaps where either end lies at
2^32, it has the exact neighbours that must not wait: a read of 64 bytes at
0xFFFFFF40 below an entry from 0xFFFFFF80 to the top, and a read of the last
64 bytes above an entry that ends at 0xFFFFFFBF. The same two pairs must wait
when they share one byte, with the entry starting at 0xFFFFFF7F or ending at
0xFFFFFFC0.

Corner cases of the requirements
--------------------------------

================================== ============================================ ============================
Corner case                        Tests                                        Cover points
================================== ============================================ ============================
One row repeated 32 times in a bag ``train_repeat_evict`` ``slot:repeat32_d8``  ``c_dedup_row_32_in_bag``
and again across the eviction      ``slot:repeat32_d128``                       ``c_dedup_evicted_row_back``
                                                                                ``c_dedup_victim_row_wanted``
All magnitudes equal, the boundary ``select_equal`` ``topk:equal_n8``           ``c_topk_bin_holds_all``
bin holds all N                    ``topk:equal_n1000``
k of zero                          ``select_k0`` ``topk:k_zero``                ``c_topk_k_zero``
k above the non-zero count         ``select_k_above`` ``topk:k_above_nonzero``  ``c_topk_k_above_nonzero``
Index delta beyond two LEB128      ``select_leb_boundary``                      ``c_pkt_leb3_boundary``
bytes at a packet boundary         ``pkt:wide_delta_boundary``
Bus error in the middle of a row   ``train_errors``                             ``c_wr_err_orow``
write-back, the job fails with     ``slot:eviction_write_error``                ``c_status_write_error``
that row reported                  ``slot:flush_write_error``
                                   ``update_write_error_recovery``
Quiescence request with bursts in  ``q_deny_bursts``                            ``c_q_deny_bursts``
flight
                                   ``q_inflight_resume``
================================== ============================================ ============================

Status codes
------------

Every code that the LQ build can write is reached by a test and counted by
a cover point on the status block write.

================== ================================================ ============================
Code               Tests                                            Cover point
================== ================================================ ============================
OK                 ``gather_sum`` and most others                   ``c_status_ok``
BAD_OPCODE         ``err_bad_field``                                ``c_status_bad_opcode``
BAD_FIELD          ``err_bad_field`` ``select_bad_fields``          ``c_status_bad_field``
BAD_TABLE          ``err_bad_table`` ``select_bad_fields``          ``c_status_bad_table``
INDEX_RANGE        ``err_index_range`` ``select_bad_fields``        ``c_status_index_range``
BAG_TOO_LONG       ``err_bag_too_long``                             ``c_status_bag_too_long``
TABLE_MISMATCH     ``train_errors``                                 ``c_status_table_mismatch``
READ_ERROR         ``err_bus_descriptor`` ``err_bus_row``           ``c_status_read_error``
                   ``fence_bus_error`` ``select_bus_error``
WRITE_ERROR        ``err_bus_pooled`` ``err_bus_status``            ``c_status_write_error``
                   ``train_errors`` ``select_bus_error``
ABORTED            ``abort_gather`` ``abort_fence``                 ``c_status_aborted``
                   ``abort_update`` ``select_abort``
                   ``train_errors``
FENCE_TIMEOUT      ``fence_timeout``                                ``c_status_fence_timeout``
STREAM_ERROR       none, LB only                                    ``c_status_stream_error``
UNSUPPORTED        none, every LQ opcode is implemented             ``c_status_unsupported``
BAD_PACKET         ``merge_bad_packet_check``                       ``c_status_bad_packet``
                   ``merge_bad_packet_merge``
================== ================================================ ============================

Bus errors by client
--------------------

A bus error is injected on every read and write client, and the job must
fail with the code, ITEM and ERR_TAG of the failure tables of the
specification. The top-level cover points see the error response as the
read engine or the write engine returns it to the client.

====== ================================ ============================================ ===================
Client Read client                      Tests                                        Cover point
====== ================================ ============================================ ===================
0      descriptors and FENCE polls      ``err_bus_descriptor`` ``fence_bus_error``   ``c_rd_err_cmd``
1      offsets, indices and weights     ``err_bus_bag_list``                         ``c_rd_err_bag``
2      gather rows                      ``err_bus_row`` ``err_bus_random``           ``c_rd_err_row``
3      pooled gradients                 ``bus_error_gradient``                       ``c_rd_err_grad``
                                        ``slot:gradient_read_error``
4      optimizer rows                   ``bus_error_opt_single``                     ``c_rd_err_orow``
                                        ``bus_error_opt_row``
5      optimizer state words            ``bus_error_opt_single``                     ``c_rd_err_ostate``
                                        ``bus_error_opt_state``
6      current rows                     ``select_bus_error``                         ``c_rd_err_cur``
7      snapshot rows                    ``select_bus_error``                         ``c_rd_err_snap``
8      residuals                        ``select_bus_error``                         ``c_rd_err_res``
9      downlink packets                 ``merge_read_errors``                        ``c_rd_err_dnl``
====== ================================ ============================================ ===================

====== ================================ ============================================ ===================
Client Write client                     Tests                                        Cover point
====== ================================ ============================================ ===================
0      status blocks                    ``err_bus_status``                           ``c_wr_err_status``
1      pooled vectors                   ``err_bus_pooled``                           ``c_wr_err_pool``
2      optimizer rows                   ``train_errors``                             ``c_wr_err_orow``
3      optimizer state words            ``train_errors``                             ``c_wr_err_ostate``
4      residual-out, delta pass         ``select_bus_error``                         ``c_wr_err_res``
5      packets and residual corrections ``select_bus_error``                         ``c_wr_err_pkt``
6      upload ring producer index       ``select_bus_error``                         ``c_wr_err_upq``
7      merged table rows                ``merge_write_errors``                       ``c_wr_err_mtab``
                                        ``merge_packed_errors``
8      SNAP_OUT rows                    ``merge_write_errors``                       ``c_wr_err_msnap``
                                        ``merge_packed_errors``
====== ================================ ============================================ ===================

The tests below inject one write error on a burst in the middle of a request
of several bursts, or on a request that goes out as a single burst, and check
ITEM, ERR_TAG, ERR_ADDR and ERR_COUNT exactly against the burst rules of the
specification. They run on both builds unless the table says LQ.

================================== ==============================================
Write client                       Tests
================================== ==============================================
Optimizer rows and state words in  ``werr_update_row_burst``
UPDATE
Victim row in BACKWARD             ``werr_evict_row_burst``
Residual-out of the delta pass,    ``werr_select_bursts``
a packet, a residual correction
run, the producer index and a
status block
Pooled vectors (LQ)                ``werr_pooled_burst``
Two failing requests in one UPDATE ``werr_update_two_requests``
Two failing requests in one        ``werr_evict_two_requests``
BACKWARD
Two failing requests in one        ``werr_select_two_requests``
SELECT_PACK
Table and SNAP_OUT writes failing  ``merge_two_write_errors``
in one MERGE
================================== ==============================================

``werr_update_two_requests`` fails two write requests in one UPDATE of
Adagrad rows, and the report must name the one whose error response the
engine took first:

- A middle row burst and the row's state word, then the last row burst and
  the state word. Both belong to one write-back unit, so both reach the bus
  and ERR_COUNT is 2.
- The last burst of one row and the first burst of a row two slots later.
  In LB the later row starts while the earlier one is on the bus, so both
  bursts go out, the later one is answered first and reported, ERR_COUNT
  is 2 and the earlier row is held. In LQ the later row reaches the bus only
  when its first transfer went out before the error response, so the test
  takes one or two failing bursts and ERR_COUNT must equal the number issued.

In LB the bench's AXI4 memory holds back the BRESP of whichever failing burst
was issued first until the master has taken the other's error response, so
the later-issued burst is answered first, and the test checks that this
happened. In LQ the AHB-Lite slave answers in bus order, and the test checks
that the burst issued first was answered first. The bench records the issue
and response order, and both the test and the model expect ITEM, ERR_TAG and
ERR_ADDR of the first-answered burst. After each failure the images are
compared, and UPDATE runs on the restored rows until one completes with OK.
Each run that reports a held row must give ERR_COUNT 0 and ERR_ADDR at the
start of the row's failed request, and every run must match the model.

``merge_two_write_errors`` does the same in a MERGE, with the middle burst
of a table row write and that of the next row's SNAP_OUT write, so the two
reports differ in client, ITEM and ERR_ADDR. In LB both bursts go out,
the SNAP_OUT burst is answered first and ERR_COUNT is 2. In LQ the table
burst fails first and the SNAP_OUT write of the next row is not issued, so
ERR_COUNT is 1. Nothing outside the status block and the region is written,
and the rerun must merge exactly.

``werr_evict_two_requests`` fails two write requests of one BACKWARD:

- The middle row burst and the state word of one Adagrad victim. They leave
  as one unit, so both reach the bus and ERR_COUNT is 2. In LB the state word
  is answered first and reported.
- The last row burst of one victim and the first row burst of the victim of
  the next lookup, in another set. A victim is read only once the write-back
  of the one before it has been acknowledged, so only the first victim is
  written, which the test and the model check, and ERR_COUNT is 1. The LB
  hold then ends at its limit.

``werr_select_two_requests`` fails two write requests of one SELECT_PACK of
2,048 elements with k = N: the second burst of residual-out request 3 and the
first burst of request 4 in the delta pass, then requests 2 and 3 of packet 1
in its slot. In LB both go out, the later one is answered first and reported,
and ERR_COUNT is 2. In LQ the engine stops after the first error and does not
issue the second request, so ERR_COUNT is 1. With packet 1 failing, COUNT must
be 1. After each failure the residual-in array must be unchanged, and a rerun
of the same descriptor must match the model bit for bit and give every packet
of the failed run again under its SEQ.

The recovery tests follow a failed UPDATE through to the end. A table of 16
rows of 128 elements at STRIDE 256 holds rows 3 and 5 in slots after one
BACKWARD of the bag {3, 5}, with the learning rate at 0.5. In LB reads answer
after 2 cycles and write responses come 60 cycles after the last beat, and in
LQ the AHB has no wait states. The first UPDATE meets an error on bytes 128
to 255 of both rows, which in LB is the second burst of each. In LB row 5
must start before the last write response of row 3, so both rows fail. In LQ
row 5 fails only when its first transfer went out before row 3's error
response, and the test requires it only with the last burst failing.

The first UPDATE must end with WRITE_ERROR, COUNT 0 and STATUS.SLOTS high,
and no row but 3 and 5 may be written. The report names the failed request
whose error response the engine took first, with ERR_ADDR at the start of
its failing burst, and ERR_COUNT counts every failed request of both rows.
The other failing row becomes held. Software then follows the recovery of
the specification: it restores the reported row and its state word from the
copy taken before the first UPDATE, writes CTRL.RESUME and runs UPDATE
without faults, and repeats this while the job ends with WRITE_ERROR. A run
that reports the held row must give ERR_COUNT 0 and ERR_ADDR at the start of
the row's failed request, and the test requires one run more than there
were held rows.

- ``update_write_error_recovery`` (SGD, both builds, seeds 981 and 982) fails
  the row bytes alone. In LB row 3 is reported with ERR_TAG 0xC2000003,
  ERR_ADDR at byte 128 of row 3 and ERR_COUNT 2, and the next run reports
  row 5.
- ``update_write_error_recovery_adagrad`` (both builds, seeds 983 and 984)
  also fails the state words of rows 3 and 5. A row's row request and state
  word both fail, so ERR_COUNT is 4 when both rows fail, and the report names
  the request whose error the engine took first.
- ``update_write_error_recovery_reversed`` (LB, seed 986) holds back the
  response of row 3's failing burst for up to 3,000 cycles, until row 5's
  has been taken. The test requires that row 5 was answered first, so row 5
  is reported and row 3 is held until the next run reaches it.
- ``update_write_error_recovery_last_burst`` (LQ, seed 987) fails only the
  last AHB burst of each row, bytes 240 to 255, so that row 3's error
  returns as late as it can and row 5 must fail behind it. ERR_ADDR is byte
  240 of row 3.

After the last run the status is OK and the slot buffer is empty, in the
engine and in the model. Every row and state word of the table must then
equal the copy with one application of its gradient, computed with the
model's optimizer and the LFSR of the run that wrote the row, bit for bit.
The model and the memory images are compared after every job as in every
test.

Two tests write CTRL.ABORT while a row write-back that will fail is on the
bus. The specification reports WRITE_ERROR for that row also after an abort,
because the row is left undefined. Both tests use the bus timing of the
recovery tests and fail only the last burst of the row (bytes 128 to 255 in
LB, 240 to 255 in LQ). The abort is written 5 cycles after the row's first
write address, and the test fails unless the abort write completes before
the row's error response.

- ``update_abort_write_error`` (both builds, seeds 991 and 992) uses the
  rows 3 and 5 of the recovery tests with SGD. It expects WRITE_ERROR with
  ITEM 3, ERR_TAG 0xC2000003, ERR_ADDR at the last burst, ERR_COUNT 1 and
  STATUS.SLOTS high. Row 5 may have started before the abort, and then its
  first write address must come before row 3's error response, it must not
  fail and COUNT must be 1. Otherwise it is not written and COUNT is 0. Row 3
  is then restored from the copy, and one more UPDATE must complete with OK
  and leave every row equal to the copy with one application of its
  gradient.
- ``backward_abort_write_error`` (both builds, seeds 993 and 994) fills one
  set with s0 to s3 in bag 0 and looks up row 8 and then s4 in bag 1, so s4
  evicts s0. It expects WRITE_ERROR for s0 with COUNT 1 and LOOKUP 1, no
  table write but s0's, and s0 undefined and still in its slot. After s0 is
  restored, the BACKWARD continues from bag 1 lookup 1 and an UPDATE
  follows. The images must match the model, and in LB every lookup must
  reach its row exactly once over the logged write-backs.

Two LQ tests of the specification's rules on the state left by a failure
cover rows written behind a failed one. The AHB adds up to 2 wait states to
10% of the transfers, rows 0 to 19 of a table of 8 elements a row hold
slots, and the memory images must match the model after every job.

- ``spec_lfsr_failed_row`` (seed 801) fails the first transfer of row 5.
  It expects WRITE_ERROR for row 5 with ERR_COUNT 1, and
  the rows written behind it must be a run from row 6 on, with COUNT 5 plus
  that run. After row 5 is restored, the next UPDATE must complete with the
  rest. A read error on row 12 then ends the write-backs at row 12 with
  COUNT 12, and nothing from row 12 on is written.
- ``spec_err_count_writebacks`` (seed 804) fails the first transfer of row 6
  and bytes 6 and 7 of row 7, which must reach the bus behind row 6. The job
  reports row 6 with ERR_COUNT 2, and row 7 becomes held. After row 6 is
  restored, the next UPDATE writes row 6 and reports row 7 with ERR_TAG
  0xC2000007, ERR_ADDR at the row's start, ERR_COUNT 0 and COUNT 1. After
  row 7 is restored, a third UPDATE completes.

The late victim tests fail a victim write-back after another failure of the
same BACKWARD, while the victim is on the bus. The specification reports
WRITE_ERROR for the victim whatever failure came first, because the row is
left undefined. A table of 256 rows of 128 elements at STRIDE 256 uses SGD
with LR 0.5 and POOL sum, and rows 0x00, 0x11, 0x22, 0x33 and 0x44 fall into
set 0. In LB reads answer after 2 cycles and write responses come 300 cycles
after the last beat. A first BACKWARD of the bag {0x00, 0x11, 0x22, 0x33}
fills set 0. A second one of the bags {0x44}, {0x01 to 0x21 without 0x11}
and {0x40} evicts row 0x00 in its first lookup, and the last burst of row
0x00 (bytes 128 to 255) answers SLVERR. Each test expects WRITE_ERROR with
ITEM 0, ERR_TAG 0xC2000000, ERR_ADDR at byte 128 of row 0x00, COUNT 0,
LOOKUP 0 and ERR_COUNT 1, and no table write but row 0x00's. It fails unless
the victim's failing burst reached the bus and the other failure came before
its error response. Software then restores the row that a WRITE_ERROR names,
ends the flush, continues the BACKWARD from COUNT and LOOKUP with the same
gradients and runs UPDATE. Both jobs must end OK, and every row of the table
must equal the copy taken before the second BACKWARD with one SGD update by
its bag's gradient, computed with the model's LB optimizer, bit for bit.

- ``victim_late_error_index_read`` (LB, seed 995) fails the read of bag 2's
  index word. The reads accepted within 16 cycles after the one that carries
  index word 31 answer after 165 cycles, so the error returns about 30 cycles
  after the victim's first write address.
- ``victim_late_error_short_packet`` (LB, seed 996) ends bag 1's packet one
  beat early and offers it 160 cycles after the doorbell, after bag 0's
  packet. ``victim_late_error_short_packet_late`` (LB, seed 997) offers it
  280 cycles after the doorbell, once the victim is on the bus.

The same set-up runs further failures of the job, on both builds unless
noted. In LQ the AHB has no wait states, the victim's last burst is bytes 240
to 255, and the images are compared with the model's alone, because the LQ
update rounds with the job's LFSR.

- ``victim_late_error_index_range`` (seeds 998 and 999) puts row 256, out of
  range, in bag 2. In LB the index returns while the victim is on the bus,
  as in the read error test. In LQ the whole bag list is read before the
  victim is written, and the check takes effect only once bag 0 is applied.
- ``victim_late_error_bag_too_long`` (seeds 1000 and 1001) gives bag 2
  33 lookups, which the offsets show before the victim is written.
- In both check tests software restores the reported row and rewrites bag 2
  as {0x40} before it continues.
- ``victim_late_error_abort`` (seeds 1002 and 1003) writes CTRL.ABORT 5
  cycles after the victim's first write address.
- ``victim_late_error_gradient_read`` (LQ, seed 1004) fails the read of the
  pooled gradient of bag 2 at byte 256, which LQ reads while the victim is
  written. The last transfer of every write burst takes 40 wait states, so
  the victim stays on the bus for about 800 cycles.

In LQ we found no way to fail a bag list read while a victim is on the bus.
In every run the engine read the index list ahead and then paused, and it
read again only after lookups had been applied, which none is while one waits
for its victim. We tried 8 more bags of 32 hits behind bag 2, bag 0 led by
31 hits, none, 2 or 6 wait states on every read and none or 40 on the last
write transfer of a burst. The last index read always came before the
victim's first write address, and so did the read of bag 1's gradient.

The held-row tests fail the write-backs of several rows in one UPDATE. In LB
reads answer after 2 cycles and write responses come 300 cycles after the
last beat, so up to eight rows are on the bus together, and in LQ the AHB has
no wait states. The tables hold rows of 128 elements at STRIDE 256, and rows
0 to 11 fall into slots 0, 4, 8 and so on up to 44. Software follows the
recovery of the specification: it restores the reported row from its copy,
resumes and runs UPDATE again while the job ends with WRITE_ERROR.

The tests take the expected report of every run from the bus. A run with a
failed write request reports the request whose error response came first,
with ERR_COUNT the number of failed requests, and its other failing rows
become held. A run without one reports the first held row of its visit with
ERR_TAG 0xC2 or 0xC3, ERR_ADDR the start of its failed request and ERR_COUNT
0. COUNT must be the number of rows written without error. The rows written
back must be the lowest slots in order, and a held row is neither read nor
written. In LB a row write-back may start only while fewer than 8 - H others
are on the bus, with H the rows held at the start of the job. After the last
run every row and state word must equal the copy with one application of its
gradient, computed with the model's optimizer and, in LQ, with the LFSR of the
run that wrote the row, stepped for every row that the run issued before it.

- ``held_rows_update`` (both builds, seeds 1101 and 1102) fails the second
  burst of row 1 and the whole of rows 3 and 5 in LB. Row 1 is reported and
  the next runs report rows 3 and 5 in turn.
- ``held_rows_update_reversed`` (LB, seed 1103) holds back row 1's error
  response until row 5's has been taken, so row 3 is reported first, then
  rows 1 and 5. Where the memory cannot answer row 5 first because the rows
  share an AWID, the hold ends at its limit and the order is 1, 3 and 5.
- ``held_row_state_word`` (both builds, seeds 1104 and 1105) uses Adagrad
  and fails row 1's second burst and row 3's state word alone. In LB the
  state words of rows 2 and 3 share one bus word, and the bench's memory
  fails the whole beat, so row 2's state word fails as well. The second run
  must report the lowest held row, held for its state word alone, which in LB
  is row 2 with ERR_TAG 0xC3000002 and ERR_ADDR ``STATE + 8``. Row 3 must be
  reported by a later run with ERR_TAG 0xC3000003 and ERR_ADDR ``STATE + 12``.
- ``held_row_backward_evict`` (both builds, seeds 1106 and 1107) holds row 1
  and s0, the first row of set 3, besides row 0. The UPDATE fails on row 1's
  last burst and on all of s0. A BACKWARD of the bag {s1, s2, s3, s4} then
  fills set 3, and s4 would evict the held s0. It must fail with WRITE_ERROR
  for s0, ERR_ADDR the start of s0, ERR_COUNT 0, COUNT 0 and LOOKUP 3. After
  s0 is restored the BACKWARD continues from lookup 3 and writes s0 back as
  its victim.
- ``held_row_rerun_fails`` (both builds, seeds 1108 and 1109) fails row 1
  again in the run after the first, ahead of held row 3. That run reports
  row 1 with ERR_COUNT 1 and row 3 stays held until the run after.
- ``held_row_abort`` (both builds, seeds 1110 and 1111) writes CTRL.ABORT 5
  cycles after row 1's first write address in the run after the first. The
  run must report either the held row 3 or ABORTED.
- ``held_rows_reset`` (both builds, seeds 1112 and 1113) resets the engine
  after the first run of the several-rows case. STATUS and the four ERR
  registers must read zero, an UPDATE must complete with COUNT 0 and no table traffic, and new rows in
  the slots of the held ones must be written back by one UPDATE.

In LQ the first failing row loses only its last transfer (bytes 252 to 255)
and the rows failing with it are the next ones in slot order, rows 2 and 3
where LB fails rows 3 and 5, and row 2 where LB fails row 3. Such a row can
fail only if its first transfer went out before the error response, which
the specification leaves to the design. The LQ runs
therefore check whichever case the bus shows, and only LB requires the held
rows to form.

The model bounds the rows written at once in every test that watches the
rows of its table, which are the held-row, recovery, abort and late victim
tests. It takes every answered write burst (LQ transfer) with the cycle of
its address and that of its response, and counts a row from the address of
its first burst to the response of its last, its state word included. An
UPDATE fails the check when more than 8 - H rows, with H the rows held at
its start, were being written at once, and a BACKWARD when more than one
was. This holds in every response order. In every test that logs write
beats, the model also fails an UPDATE in which more than 8 - H rows met a
write error, because no row starts once the first error response has come
back.

``update_rate`` (LQ, seed 611) and ``update_rate_lb`` (seed 809) time UPDATE
from the doorbell to its status block and divide by COUNT. One BACKWARD of
distinct rows with no eviction fills the slot buffer before each UPDATE. The
points are dims 8 and 128 with SGD and with Adagrad, on zero-wait memory in
LQ, and in LB behind 40 and then 4 cycles of read latency with write
responses 3 cycles after the last beat. LB takes 256 rows a point, and so
does LQ under ``make opt-rate``, where ``make test-top`` times one window.
Every point fails when its cycles per row exceed the rate that the
microarchitecture stated while the optimizer wrote back several rows at a
time. The bounds stand in one table in each test and are printed beside the
measured figures, with the busy share of AHB data phases (LQ) or R-channel
cycles (LB).

Reset
-----

The block has one reset, ``rst_n``, shared with its bus partners. Each test
below resets the bench's bus models with the engine, so no response owed
before the reset arrives after it.

============================== ============================================ ============================
Case                           Tests                                        Cover points
============================== ============================================ ============================
Reset with the engine idle     ``reset_mid_gather``                         ``c_reset_idle``
Reset in mid-traffic           ``reset_mid_gather``                         ``c_reset_mid_job``
                               ``train_first_after_reset``                  ``c_reset_mid_burst``
                               ``gather:reset_mid_traffic``
                               ``slot:reset_mid_update``
                               ``pkt:reset_mid_job`` ``topk:reset_mid_job``
Access in the first cycle      ``reset_mid_gather``                         ``c_reset_first_access``
after reset                    ``gather:first_cycle_after_reset``           ``c_reset_access_waits``
First job from a random        ``train_first_after_reset``                  none
initial state                  ``slot:first_job_after_reset``
============================== ============================================ ============================

Cover points
------------

A cover point is hit when its event happens at least once in a passing test
of any bench. A test that fails adds no coverage. The Tests column names the
tests that reach the point, the directed one first. Most points sit in the
checkers bound to ``ldm_core`` and to the units. The write engine is seen
only at its ports from ``ldm_core``, and the optimizer's held rows and
write-back window from a checker bound to ``ldm_opt``.

The tables below are those of the LQ build. Every checker of this section is
also bound in the LB build, where the same points are counted again over the
LB benches and listed under LB cover points, with the points that cannot
occur there excluded.

Jobs
~~~~

Bound to ``ldm_core``, on ``job_go`` with the job's descriptor and table
descriptor. A FENCE with WAIT 0 completes in the command processor without
``job_go``, so ``c_job_fence_nowait`` is bound to ``ldm_cmd``.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_job_gather_sum``                 GATHER starts with POOL sum                  ``gather_sum`` ``gather_random``
``c_job_gather_mean``                GATHER starts with POOL mean                 ``gather_mean`` ``abort_gather``
``c_job_gather_weighted``            GATHER starts with POOL weighted sum         ``gather_weighted`` ``gather_align``
``c_job_backward_sum_sgd``           BACKWARD, sum, SGD table                     ``train_modes`` ``train_basic``
``c_job_backward_mean_sgd``          BACKWARD, mean, SGD table                    ``train_modes`` ``train_first_after_reset``
``c_job_backward_weighted_sgd``      BACKWARD, weighted sum, SGD table            ``train_modes`` ``train_errors``
``c_job_backward_sum_adagrad``       BACKWARD, sum, Adagrad table                 ``train_modes`` ``train_q_slots``
``c_job_backward_mean_adagrad``      BACKWARD, mean, Adagrad table                ``train_modes`` ``train_errors``
``c_job_backward_weighted_adagrad``  BACKWARD, weighted sum, Adagrad table        ``train_modes`` ``train_repeat_evict``
``c_job_update_sgd``                 UPDATE of an SGD table                       ``train_modes`` ``train_basic``
``c_job_update_adagrad``             UPDATE of an Adagrad table                   ``train_modes`` ``update_every_dim``
``c_job_select_int8``                SELECT_PACK with FMT INT8                    ``select_basic`` ``select_invariants``
``c_job_select_raw``                 SELECT_PACK with FMT raw 16-bit              ``select_basic`` ``select_payload``
                                                                                  ``select_dims``
``c_job_fence_nowait``               FENCE with WAIT 0                            ``q_deny_pending``
``c_job_fence_wait``                 FENCE with WAIT 1                            ``fence_basic`` ``fence_timeout``
``c_merge_job``                      MERGE starts                                 ``merge_basic`` ``merge_round``
==================================== ============================================ ================================================

Row dimensions
~~~~~~~~~~~~~~

Bound to ``ldm_core``, on ``job_go``, for every job that reads a table.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_dim_gather_8``                   GATHER starts on a table of dim 8            ``gather_sum``
``c_dim_gather_16``                  GATHER starts on a table of dim 16           ``gather_saturate`` ``ring_wrap``
``c_dim_gather_32``                  GATHER starts on a table of dim 32           ``gather_start``
``c_dim_gather_64``                  GATHER starts on a table of dim 64           ``gather_align`` ``bw_lq``
``c_dim_gather_128``                 GATHER starts on a table of dim 128          ``gather_mean``
``c_dim_backward_8``                 BACKWARD starts on a table of dim 8          ``train_modes`` ``train_repeat_evict``
``c_dim_backward_16``                BACKWARD starts on a table of dim 16         ``train_modes`` ``train_first_after_reset``
``c_dim_backward_32``                BACKWARD starts on a table of dim 32         ``train_modes`` ``train_errors``
``c_dim_backward_64``                BACKWARD starts on a table of dim 64         ``train_modes`` ``update_every_dim``
``c_dim_backward_128``               BACKWARD starts on a table of dim 128        ``train_modes`` ``train_repeat_evict``
``c_dim_update_8``                   UPDATE starts on a table of dim 8            ``train_modes`` ``update_every_dim``
``c_dim_update_16``                  UPDATE starts on a table of dim 16           ``train_modes`` ``update_every_dim``
``c_dim_update_32``                  UPDATE starts on a table of dim 32           ``train_modes`` ``update_every_dim``
``c_dim_update_64``                  UPDATE starts on a table of dim 64           ``train_modes`` ``update_every_dim``
``c_dim_update_128``                 UPDATE starts on a table of dim 128          ``train_modes`` ``update_every_dim``
``c_dim_select_8``                   SELECT_PACK starts on a table of dim 8       ``select_basic`` ``select_dims``
``c_dim_select_16``                  SELECT_PACK starts on a table of dim 16      ``select_equal`` ``select_dims``
``c_dim_select_32``                  SELECT_PACK starts on a table of dim 32      ``select_k_above`` ``select_dims``
``c_dim_select_64``                  SELECT_PACK starts on a table of dim 64      ``select_dims``
``c_dim_select_128``                 SELECT_PACK starts on a table of dim 128     ``select_leb_boundary`` ``select_dims``
==================================== ============================================ ================================================

Abort
~~~~~

Bound to ``ldm_core``, on the abort request passed to the units while the job
runs.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_abort_gather``                   CTRL.ABORT reaches a running GATHER          ``abort_gather``
``c_abort_backward``                 CTRL.ABORT reaches a running BACKWARD        ``train_errors``
``c_abort_update``                   CTRL.ABORT reaches a running UPDATE          ``abort_update``
``c_abort_select``                   CTRL.ABORT reaches a running SELECT_PACK     ``select_abort``
``c_abort_fence``                    CTRL.ABORT reaches a waiting FENCE           ``abort_fence``
``c_merge_abort``                    CTRL.ABORT reaches a running MERGE           ``merge_abort``
==================================== ============================================ ================================================

Bus errors
~~~~~~~~~~

Bound to ``ldm_core``, on ``rd_rsp_valid`` with ``rd_rsp_err`` and on
``wr_ack_valid`` with ``wr_ack_err`` of each client.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_rd_err_cmd``                     read client 0 takes an error response        ``err_bus_descriptor`` ``fence_bus_error``
``c_rd_err_bag``                     read client 1 takes an error response        ``err_bus_bag_list``
``c_rd_err_row``                     read client 2 takes an error response        ``err_bus_row`` ``err_bus_random``
``c_rd_err_grad``                    read client 3 takes an error response        ``bus_error_gradient``
``c_rd_err_orow``                    read client 4 takes an error response        ``bus_error_opt_single``
``c_rd_err_ostate``                  read client 5 takes an error response        ``bus_error_opt_single``
``c_rd_err_cur``                     read client 6 takes an error response        ``select_dims``
``c_rd_err_snap``                    read client 7 takes an error response        ``select_bus_error``
``c_rd_err_res``                     read client 8 takes an error response        ``select_bus_error``
``c_rd_err_dnl``                     read client 9 takes an error response        ``merge_read_errors``
``c_wr_err_status``                  write client 0 takes an error response       ``err_bus_status``
``c_wr_err_pool``                    write client 1 takes an error response       ``err_bus_pooled`` ``err_bus_random``
``c_wr_err_orow``                    write client 2 takes an error response       ``train_errors``
``c_wr_err_ostate``                  write client 3 takes an error response       ``train_errors``
``c_wr_err_res``                     write client 4 takes an error response       ``select_bus_error``
``c_wr_err_pkt``                     write client 5 takes an error response       ``select_bus_error``
``c_wr_err_upq``                     write client 6 takes an error response       ``select_bus_error``
``c_wr_err_mtab``                    write client 7 takes an error response       ``merge_write_errors``
``c_wr_err_msnap``                   write client 8 takes an error response       ``merge_write_errors``
==================================== ============================================ ================================================

Dropped write-backs
~~~~~~~~~~~~~~~~~~~

Bound to ``ldm_core``, on ``wr_ack_valid`` with ``wr_ack_drop``. After the
stop the write engine drops every request of a unit that has not reached the
bus, and acknowledges it with an error without writing it.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_wr_drop_orow``                   write client 2 takes the acknowledgement of  ``update_write_error_recovery``
                                     a request dropped after the stop
``c_wr_drop_ostate``                 write client 3 takes the acknowledgement of  none
                                     a request dropped after the stop
==================================== ============================================ ================================================

Write barriers
~~~~~~~~~~~~~~

Bound to ``ldm_core``, on a request with ``wr_req_barrier`` taken by the write
engine, against ``haz_valid``.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_wr_barrier_status``              the write engine takes a status block        ``gather_sum`` ``fence_basic``
                                     barrier
``c_wr_barrier_status_wait``         the status block barrier is taken while      none
                                     other writes are in the hazard table
``c_wr_barrier_publish``             the write engine takes the producer index    ``select_basic`` ``rounds_short``
                                     barrier
``c_wr_barrier_publish_wait``        the producer index barrier is taken while    ``select_k0`` ``select_k_above``
                                     other writes are in the hazard table         ``select_abort``
==================================== ============================================ ================================================

Status codes
~~~~~~~~~~~~

Bound to ``ldm_cmd``, on the status block request taken by the write engine.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_status_ok``                      a status block with OK is issued             ``gather_sum`` ``fence_basic``
``c_status_bad_opcode``              a status block with BAD_OPCODE               ``err_bad_field``
``c_status_bad_field``               a status block with BAD_FIELD                ``err_bad_field`` ``select_bad_fields``
``c_status_bad_table``               a status block with BAD_TABLE                ``err_bad_table`` ``select_bad_fields``
``c_status_index_range``             a status block with INDEX_RANGE              ``err_index_range`` ``select_bad_fields``
``c_status_bag_too_long``            a status block with BAG_TOO_LONG             ``err_bag_too_long``
``c_status_table_mismatch``          a status block with TABLE_MISMATCH           ``train_errors``
``c_status_read_error``              a status block with READ_ERROR               ``err_bus_row`` ``fence_bus_error``
                                                                                  ``select_bus_error``
``c_status_write_error``             a status block with WRITE_ERROR              ``err_bus_pooled`` ``train_errors``
                                                                                  ``select_bus_error``
``c_status_aborted``                 a status block with ABORTED                  ``abort_gather`` ``abort_fence``
                                                                                  ``select_abort``
``c_status_fence_timeout``           a status block with FENCE_TIMEOUT            ``fence_timeout`` ``fence_interval``
``c_status_stream_error``            a status block with STREAM_ERROR             none
``c_status_unsupported``             a status block with UNSUPPORTED              none
``c_status_bad_packet``              a status block with BAD_PACKET               ``merge_bad_packet_check``
==================================== ============================================ ================================================

Row write errors over other failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bound to ``ldm_cmd``, on the job's result. A row or state word write-back
that fails after another failure of the same BACKWARD or UPDATE replaces
that failure in the status block, because the row is left undefined. A
failed check is any code other than READ_ERROR, STREAM_ERROR, ABORTED and
WRITE_ERROR, which in these jobs means INDEX_RANGE or BAG_TOO_LONG.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_cmd_row_write_over_read``        the result turns to a row write error while  ``victim_late_error_gradient_read``
                                     it holds a READ_ERROR
``c_cmd_row_write_over_stream``      the result turns to a row write error while  none
                                     it holds a STREAM_ERROR
``c_cmd_row_write_over_check``       the result turns to a row write error while  ``victim_late_error_index_range``
                                     it holds the code of a failed check          ``victim_late_error_bag_too_long``
``c_cmd_row_write_over_abort``       the result turns to a row write error while  ``victim_late_error_abort``
                                     it holds ABORTED                             ``update_abort_write_error``
                                                                                  ``backward_abort_write_error``
==================================== ============================================ ================================================

Read engine
~~~~~~~~~~~

Bound to ``ldm_gather`` in the top level and in the read-engine bench. A
head loaded at an edge shows ``head_new`` in the next cycle, so the announce
points compare it with the write announced in the cycle before. The
return order is tracked from the memory port alone. AHB returns in order, so
only the read-engine bench, whose memory model reorders IDs, reaches
``c_gather_out_of_order``.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_gather_slots_all``               all eight reorder slots are busy             ``gather_align`` ``select_cost`` ``gather:soak``
``c_gather_reserve_hold``            a client with a burst ready is refused a     ``gather_align`` ``gather:reservation``
                                     free slot, which is held for an active
                                     client that has none
``c_gather_out_of_order``            a beat returns on an ID while an ID accepted ``gather:reorder_interleave`` ``gather:soak``
                                     earlier still owes beats
``c_gather_hazard_hold``             a client's next burst is held because it     ``select_basic`` ``train_errors``
                                     overlaps a hazard table entry                ``gather:hazard_directed``
``c_gather_announce_head_load``      a write is announced on ``haz_next`` in the  ``gather:hazard_head_load``
                                     cycle in which a queue head loads            ``gather:hazard_announce_rate`` ``train_modes``
``c_gather_announce_head_overlap``   the same, with the announced write           ``gather:hazard_head_load``
                                     overlapping the loaded request
==================================== ============================================ ================================================

Deduplicator
~~~~~~~~~~~~

Bound to ``ldm_idx_dedup`` in the top level and in the slot-pipeline bench.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_dedup_hit``                      a lookup hits a valid way                    ``rounds_short`` ``train_repeat_evict``
                                                                                  ``slot:repeat32_d8``
``c_dedup_row_32_in_bag``            32 contributions of one bag to one slot in a ``train_repeat_evict`` ``slot:repeat32_d8``
                                     row                                          ``slot:repeat32_d128``
``c_dedup_full_set``                 a lookup finds all four ways of its set      ``train_repeat_evict`` ``slot:thrash_set_d8``
                                     valid
``c_dedup_evict``                    a lookup evicts the way at the pointer       ``train_repeat_evict`` ``slot:thrash_set_d8``
``c_dedup_evict_sets64``             an eviction with 64 sets (dim up to 32)      ``slot:thrash_set_d8`` ``slot:mean_d16``
``c_dedup_evict_sets32``             an eviction with 32 sets (dim 33 to 64)      ``slot:sum_d64`` ``slot:mean_d64``
``c_dedup_evict_sets16``             an eviction with 16 sets (dim 65 to 128)     ``train_repeat_evict`` ``slot:repeat32_d128``
``c_dedup_victim_wait``              a lookup waits for its victim's write-back   ``slot:thrash_set_d8``
                                                                                  ``slot:held_row_evicted_twice``
``c_dedup_victim_set_wanted``        the next lookup wants the same set while the ``slot:thrash_set_d8``
                                     victim is in write-back                      ``slot:held_row_evicted_twice``
``c_dedup_victim_row_wanted``        the next lookup is the victim row itself     ``slot:held_row_evicted_twice``
                                     while its write-back is outstanding          ``slot:repeat32_d8``
``c_dedup_evicted_row_back``         the row evicted last is allocated a slot     ``train_repeat_evict`` ``train_modes``
                                     again
==================================== ============================================ ================================================

Optimizer
~~~~~~~~~

Bound to ``ldm_opt`` in the top level and in the slot-pipeline bench. H is
the number of held rows. A write-back unit is in flight from its row
request until its row and its state word are both acknowledged.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_opt_held_insert``                a row whose write-back met a bus error       ``held_rows_update`` ``held_row_state_word``
                                     enters the held-row table                    ``spec_err_count_writebacks``
``c_opt_held_report_update``         an UPDATE reaches a held row and reports it  ``held_rows_update`` ``held_row_state_word``
                                                                                  ``update_write_error_recovery_last_burst``
``c_opt_held_evict_backward``        a BACKWARD eviction reaches a held row       ``held_row_backward_evict``
``c_opt_held_withheld``              a job that reached a held row ends without   ``held_row_rerun_fails``
                                     reporting it, because a write-back of the
                                     same job met a bus error
``c_opt_window_full``                8 - H write-back units of an UPDATE are in   ``rounds_short`` ``train_modes``
                                     flight
``c_opt_row_start_held``             a row write-back starts with H above zero    ``held_rows_update`` ``held_row_rerun_fails``
                                                                                  ``spec_err_count_writebacks``
==================================== ============================================ ================================================

Selection, packets and upload ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bound to ``ldm_topk``, ``ldm_pkt`` and ``ldm_upq`` in the top level and in
their unit benches.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_topk_passes_1``                  a selection ends after one histogram pass    ``select_basic`` ``select_k0``
``c_topk_passes_2``                  a selection ends after two histogram passes  ``select_invariants``
                                                                                  ``topk:alternating_two_bins``
``c_topk_passes_3``                  a selection ends after three histogram       ``select_basic`` ``topk:alternating_three_bins``
                                     passes
``c_topk_passes_4``                  a selection ends after four histogram passes ``select_equal`` ``topk:alternating_low_byte``
``c_topk_bin_holds_all``             the boundary bin of pass 1 holds every non-  ``select_equal`` ``topk:equal_n8``
                                     zero key                                     ``topk:equal_n1000``
``c_topk_k_zero``                    the boundary search starts with k zero       ``select_k0`` ``topk:k_zero``
``c_topk_k_above_nonzero``           the boundary search starts with k above a    ``select_k_above`` ``topk:k_above_nonzero``
                                     non-zero count
==================================== ============================================ ================================================

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_pkt_int8``                       an INT8 packet closes                        ``select_basic`` ``pkt:random_int8``
``c_pkt_raw``                        a raw 16-bit packet closes                   ``select_payload`` ``pkt:random_raw``
``c_pkt_payload_64_full``            an entry does not fit a 64-byte payload and  ``pkt:payload_64`` ``select_dims``
                                     starts the next packet
``c_pkt_payload_1024_full``          an entry does not fit a 1,024-byte payload   ``select_payload`` ``pkt:payload_1024``
                                     and starts the next packet
``c_pkt_leb3_boundary``              an entry whose delta takes three LEB128      ``select_leb_boundary``
                                     bytes does not fit and starts the next       ``pkt:wide_delta_boundary``
                                     packet
==================================== ============================================ ================================================

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_upq_full_wait``                  the packetizer waits for a slot of a full    ``select_ring_full``
                                     ring                                         ``pkt:ring_full_late_consumer``
``c_upq_full_resume``                the packetizer gets a slot after waiting on  ``select_ring_full``
                                     a full ring                                  ``pkt:ring_full_late_consumer``
==================================== ============================================ ================================================

MERGE
~~~~~

Bound to ``ldm_core``, on the decoder's report of a failed MERGE.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_merge_fail_check``               a MERGE fails in its check pass              ``merge_bad_packet_check`` ``merge_read_errors``
``c_merge_fail_merge``               a MERGE fails in its merge pass              ``merge_bad_packet_merge`` ``merge_read_errors``
``c_merge_bp_magic``                 BAD_PACKET with reason MAGIC                 ``merge_bad_packet_check``
``c_merge_bp_version``               BAD_PACKET with reason VERSION               ``merge_bad_packet_check``
``c_merge_bp_table``                 BAD_PACKET with reason TABLE                 ``merge_bad_packet_check``
``c_merge_bp_format``                BAD_PACKET with reason FORMAT                ``merge_bad_packet_check``
``c_merge_bp_round``                 BAD_PACKET with reason ROUND                 ``merge_bad_packet_check``
``c_merge_bp_region``                BAD_PACKET with reason REGION                ``merge_bad_packet_check``
``c_merge_bp_seq``                   BAD_PACKET with reason SEQ                   ``merge_bad_packet_check``
``c_merge_bp_entries``               BAD_PACKET with reason ENTRIES               ``merge_bad_packet_check``
``c_merge_bp_length``                BAD_PACKET with reason LENGTH                ``merge_bad_packet_check``
``c_merge_bp_scale``                 BAD_PACKET with reason SCALE                 ``merge_bad_packet_check``
``c_merge_bp_crc``                   BAD_PACKET with reason CRC                   ``merge_bad_packet_check``
``c_merge_bp_delta``                 BAD_PACKET with reason DELTA                 ``merge_bad_packet_merge``
``c_merge_bp_payload``               BAD_PACKET with reason PAYLOAD               ``merge_bad_packet_merge``
``c_merge_bp_order``                 BAD_PACKET with reason ORDER                 ``merge_bad_packet_merge``
``c_merge_bp_range``                 BAD_PACKET with reason RANGE                 ``merge_bad_packet_merge``
==================================== ============================================ ================================================

Q-channel
~~~~~~~~~

Bound to ``ldm_pwr``. The answer is registered, so the reason of a denial is
the state of the cycle before ``QDENY`` rises. Several reasons can hold at
once.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_q_accept``                       QACCEPTn falls                               ``q_accept_idle`` ``train_q_slots``
``c_q_deny_job``                     QDENY rises with a job running               ``q_deny_bursts`` ``q_deny_fence``
``c_q_deny_doorbell``                QDENY rises with an entry pending and no job ``q_deny_pending``
                                     running
``c_q_deny_bursts``                  QDENY rises with a burst outstanding         ``q_deny_bursts``
``c_q_deny_slots``                   QDENY rises with the slot buffer holding     ``train_q_slots``
                                     gradients
``c_q_deny_halted``                  QDENY rises with the ring halted             ``q_deny_halted``
``c_q_deny_irq``                     QDENY rises with an enabled interrupt status ``q_deny_irq``
                                     bit set
==================================== ============================================ ================================================

Reset
~~~~~

Counted by ``ldm_reset_cov``, which ``ldm_lq_top_cov`` places on the APB and
AHB ports of ``ldm_lq_top``. The LB top level places the same module on its
AXI4-Lite and AXI4 ports. These points watch the reset itself, so no reset
disables them. The power-on reset from the random initial state is left out
of the first three by requiring an APB access before the reset.

==================================== ============================================ ================================================
Cover point                          Event                                        Tests
==================================== ============================================ ================================================
``c_reset_idle``                     rst_n falls with QACTIVE low, after software ``reset_mid_gather``
                                     has used the block
``c_reset_mid_job``                  rst_n falls with QACTIVE high, after         ``reset_mid_gather`` ``train_first_after_reset``
                                     software has used the block
``c_reset_mid_burst``                rst_n falls with an AHB data phase           ``reset_mid_gather``
                                     outstanding
``c_reset_first_access``             PSEL is high in the first cycle after rst_n  ``reset_mid_gather``
                                     rises
``c_reset_access_waits``             an APB access waits with PREADY low while    ``reset_mid_gather``
                                     the logic is still in reset
==================================== ============================================ ================================================

Excluded cover points
---------------------

A point below is reported with its count and reason and does not fail the
run.

==================================== ==============================================================================================
Excluded point                       Reason
==================================== ==============================================================================================
``c_status_stream_error``            STREAM_ERROR belongs to the LB gradient stream. The LQ build never writes it, and the LB
                                     build counts it under LB cover points.
``c_status_unsupported``             Every opcode of the specification is implemented in LQ, so the code cannot be written on this
                                     build.
``c_wr_barrier_status_wait``         The command processor issues the status block only once the write engine is idle, so this
                                     barrier never finds another write in the hazard table. The barrier is kept for the LB build,
                                     and the point shows it if that order changes.
``c_cmd_row_write_over_stream``      STREAM_ERROR belongs to the LB gradient stream, so no LQ job holds it when a row write error
                                     arrives. The LB build counts the point under LB cover points.
``c_wr_drop_ostate``                 No LQ test drops a state word after the stop, and we have not shown that it cannot happen (see
                                     Gaps). The write engine's drop logic is the same RTL in both builds, and the LB build hits the
                                     point in ``werr_update_row_burst``.
==================================== ==============================================================================================

LB cover points
---------------

These points are counted over the LB benches only: the LB top level
(``tb_lb``), the 8-byte read engine bench, the LB builds of the selection,
packetizer and slot benches, and the two binary32 benches. The checkers are
bound from ``dv/checkers/checkers_lb.f``, and those of the binary32 units
also from ``dv/checkers/checkers_fp32.f`` for their own benches. A checker
that both builds bind is one module, so a point shared with LQ has the same
name and event in both, and its LB row below names the LB tests that reach
it. A point bound to a unit counts every instance of it, so the adder points
sum the pooling, accumulator, optimizer, delta and quantizer lanes.

AXI4 master
~~~~~~~~~~~

Bound to ``ldm_axi_mst``, on the AXI4 side of its register slices. A burst
is in flight from its address handshake to its last R beat or its B
response.

==================================== ============================================ ================================================
LB cover point                       Event                                        Tests
==================================== ============================================ ================================================
``c_axi_r_interleave_all_ids``       with all eight read IDs in flight, an R beat ``select_bus_error`` ``qchannel_deny``
                                     of another ID interrupts an open burst and   ``select_payload``
                                     passes an older burst
``c_axi_r_out_of_order``             an R beat passes a burst whose address went  ``gather_mean`` ``select_bus_error``
                                     out earlier
``c_axi_r_slverr_middle``            SLVERR on an R beat that is neither the      ``err_read_slverr`` ``select_bus_error``
                                     first nor the last of its burst
``c_axi_r_decerr_middle``            DECERR on an R beat that is neither the      ``err_read_decerr`` ``select_bus_error``
                                     first nor the last of its burst
``c_axi_b_slverr``                   a B response with SLVERR                     ``err_status_write`` ``select_bus_error``
``c_axi_b_decerr``                   a B response with DECERR                     ``err_status_write`` ``train_state_errors_lb``
``c_axi_b_out_of_order``             a B response passes an older write burst of  ``select_payload`` ``select_bus_error``
                                     another ID
``c_axi_ar_split_4k``                a read burst of less than 16 beats ends on a ``gather_align`` ``bw_lb_misaligned``
                                     4 KB boundary and the next one starts there
``c_axi_aw_split_4k``                a write burst of less than 16 beats ends on  ``train_modes_sgd_lb`` ``train_random_lb``
                                     a 4 KB boundary and the next one starts      ``select_payload``
                                     there
==================================== ============================================ ================================================

Streams and abort
~~~~~~~~~~~~~~~~~

Bound to ``ldm_axis_in`` (gradients), ``ldm_axis_out`` (pooled vectors) and
``ldm_lb_top``. The gradient port drops beats under the flush while its clock
gate is closed, so the two flush points sample on the clock of the top level.

==================================== ============================================ ================================================
LB cover point                       Event                                        Tests
==================================== ============================================ ================================================
``c_axis_in_ready_low_mid``          S_AXIS_TVALID high and S_AXIS_TREADY low in  ``train_stream_error_lb`` ``slot:abort_mid_job``
                                     the middle of a packet                       ``slot:stream_tlast_early``
``c_axis_in_tlast_early``            TLAST before the last beat of a packet       ``train_stream_error_lb`` ``slot:stream_tlast_early``
``c_axis_in_tlast_missing``          no TLAST on the last beat of a packet        ``train_stream_error_lb``
                                                                                  ``slot:stream_tlast_missing``
``c_lb_flush_junk``                  a beat offered while STATUS.FLUSH is set     ``cover_flush_junk_lb`` ``train_stream_error_lb``
``c_lb_flush_end``                   STATUS.FLUSH falls on CTRL.FLUSH_END         ``cover_flush_junk_lb`` ``train_stream_error_lb``
``c_axis_out_ready_low_long``        M_AXIS_TVALID high with M_AXIS_TREADY low    ``stream_stall_hold`` ``stream_cut_abort``
                                     for 64 cycles                                ``random_mix_stall``
``c_lb_abort_receiver_stopped``      the abort reaches the units while the        ``stream_cut_abort`` ``stream_stall_hold``
                                     pooled-vector receiver holds TREADY low on a
                                     valid beat
==================================== ============================================ ================================================

Binary32 and bfloat16 arithmetic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bound to ``ldm_fp32_add``, ``ldm_fp32_mul`` and ``ldm_bf16_round``. A tie is
a result whose bits below the kept ones are exactly one half of its last
place.

==================================== ============================================ ================================================
LB cover point                       Event                                        Tests
==================================== ============================================ ================================================
``c_fp32_add_subnormal_in``          an adder operand is subnormal                ``fp32:vectors`` ``gather_special``
``c_fp32_add_subnormal_out``         the adder returns a subnormal                ``fp32:vectors`` ``select_invariants``
``c_fp32_add_overflow``              a finite sum overflows to infinity           ``fp32:vectors`` ``gather_special``
``c_fp32_add_nan_in``                an adder operand is a NaN                    ``fp32:vectors`` ``gather_special_mean``
``c_fp32_add_inf_in``                an adder operand is an infinity              ``fp32:vectors`` ``gather_special_mean``
``c_fp32_add_tie_even``              a sum on a tie is rounded to even            ``fp32:vectors`` ``gather_weighted``
``c_fp32_mul_subnormal_in``          a multiplier operand is subnormal            ``fp32:vectors`` ``gather_special_weighted``
``c_fp32_mul_subnormal_out``         the multiplier returns a subnormal           ``fp32:vectors`` ``train_special_lb``
``c_fp32_mul_overflow``              a finite product overflows to infinity       ``fp32:vectors`` ``gather_special_weighted``
``c_fp32_mul_nan_in``                a multiplier operand is a NaN                ``fp32:vectors`` ``train_special_lb``
``c_fp32_mul_inf_in``                a multiplier operand is an infinity          ``fp32:vectors`` ``train_special_lb``
``c_fp32_mul_tie_even``              a product on a tie is rounded to even        ``fp32:vectors`` ``train_modes_sgd_lb``
``c_bf16_tie``                       a binary32 value on a bfloat16 tie           ``fp32:vectors`` ``update_rate_lb``
``c_bf16_carry_exponent``            bfloat16 rounding carries out of the         ``fp32:vectors`` ``train_modes_sgd_lb``
                                     fraction into the exponent
==================================== ============================================ ================================================

Optimizer and quantizer
~~~~~~~~~~~~~~~~~~~~~~~

Bound to ``ldm_opt_param_f32``, ``ldm_opt_rsqrt_f32`` and
``ldm_pkt_quant_bf16``. A finite input to the inverse square root takes seed
entries 16 to 63 of the shared table.

==================================== ============================================ ================================================
LB cover point                       Event                                        Tests
==================================== ============================================ ================================================
``c_opt_adagrad_zero_state``         an Adagrad row starts from a state word of   ``optf32:vectors`` ``train_special_lb``
                                     zero
``c_opt_rsqrt_table_first``          a finite inverse square root takes seed      ``optf32:vectors`` ``train_random_lb``
                                     entry 16
``c_opt_rsqrt_table_last``           a finite inverse square root takes seed      ``optf32:vectors`` ``train_repeat_evict``
                                     entry 63
``c_pkt_scale_exp_min``              an INT8 value is quantized with the scale    ``select_lb_special`` ``pkt:scale_clamp``
                                     exponent -24
``c_pkt_scale_exp_max``              an INT8 value is quantized with the scale    ``select_lb_special`` ``pkt:scale_clamp``
                                     exponent 15                                  ``select_invariants``
==================================== ============================================ ================================================

Shared units under the LB parameters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers of the read engine, the deduplicator and the selector that the
LQ build uses are also bound in the LB build. Their events are described
under Cover points above. In the LB build the selector's keys are binary32
magnitudes of the delta, so ``c_topk_bin_holds_all`` is reached with every
bfloat16 row equal.

==================================== ============================================ ================================================
LB cover point                       Event                                        Tests
==================================== ============================================ ================================================
``c_gather_slots_all``               as in the LQ build                           ``gather:reservation`` ``select_bus_error``
``c_gather_reserve_hold``            as in the LQ build                           ``gather:soak`` ``gather_mean``
``c_gather_out_of_order``            as in the LQ build                           ``gather:boundary`` ``gather_mean``
``c_gather_hazard_hold``             as in the LQ build                           ``gather:hazard_directed`` ``update_rate_lb``
``c_gather_announce_head_load``      as in the LQ build                           ``gather:hazard_head_load`` ``update_rate_lb``
                                                                                  ``rounds_short_lb``
``c_gather_announce_head_overlap``   as in the LQ build                           ``gather:hazard_head_load``
                                                                                  ``stream_tlast_early_full_lb``
``c_dedup_hit``                      as in the LQ build                           ``train_repeat_evict`` ``slot:sum_d128``
``c_dedup_row_32_in_bag``            as in the LQ build                           ``train_repeat_evict``
                                                                                  ``cover_row_back_after_eviction_lb``
                                                                                  ``slot:repeat32_d8``
``c_dedup_full_set``                 as in the LQ build                           ``train_repeat_evict`` ``slot:mean_d100``
``c_dedup_evict``                    as in the LQ build                           ``train_repeat_evict`` ``slot:mean_d100``
``c_dedup_evict_sets64``             as in the LQ build                           ``train_repeat_evict`` ``slot:mean_d8``
``c_dedup_evict_sets32``             as in the LQ build                           ``train_repeat_evict`` ``slot:mean_d64``
``c_dedup_evict_sets16``             as in the LQ build                           ``train_repeat_evict`` ``slot:sum_d128``
``c_dedup_victim_wait``              as in the LQ build                           ``train_repeat_evict`` ``slot:weighted_d128``
``c_dedup_victim_set_wanted``        as in the LQ build                           ``train_repeat_evict`` ``slot:mean_d100``
``c_dedup_victim_row_wanted``        as in the LQ build                           ``cover_row_back_after_eviction_lb``
                                                                                  ``train_repeat_evict`` ``slot:weighted_d128``
``c_dedup_evicted_row_back``         as in the LQ build                           ``train_random_lb``
``c_topk_passes_1``                  as in the LQ build                           ``select_k_above`` ``topk:single_element``
``c_topk_passes_2``                  as in the LQ build                           ``select_invariants``
                                                                                  ``topk:alternating_two_bins``
``c_topk_passes_3``                  as in the LQ build                           ``select_basic``
                                                                                  ``topk:alternating_three_bins``
``c_topk_passes_4``                  as in the LQ build                           ``select_equal`` ``topk:alternating_low_byte``
``c_topk_bin_holds_all``             as in the LQ build                           ``select_equal`` ``topk:equal_n8``
``c_topk_k_zero``                    as in the LQ build                           ``select_k0`` ``topk:k_zero``
``c_topk_k_above_nonzero``           as in the LQ build                           ``select_k_above`` ``topk:k_above_nonzero``
==================================== ============================================ ================================================

Core, command processor, optimizer, packetizer, upload ring and Q-channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers bound to ``ldm_core``, ``ldm_cmd``, ``ldm_opt``, ``ldm_pkt``,
``ldm_upq`` and ``ldm_pwr`` in the LQ build are bound in the LB build as
well, so the job mix, aborts, bus errors by client, dropped write-backs,
write barriers, status codes, row write errors over other failures, held
rows, the write-back window, MERGE failures, packet limits, the full upload
ring and the Q-channel answers are counted on LB too. Their events are
described under Cover points above. The packetizer and upload ring points
are also reached in the LB build of the packetizer bench.

No other LB test starts a BACKWARD or an UPDATE on a table of dim 32, so
``cover_dim32_lb`` runs both on a dim-32 table, once with SGD and once with
Adagrad, and is checked against the model and SoftFloat like the other LB
training tests. Four points cannot occur in LB and are
excluded under LB excluded points.

==================================== ============================================ ================================================
LB cover point                       Event                                        Tests
==================================== ============================================ ================================================
``c_job_gather_sum``                 as in the LQ build                           ``gather_sum`` ``q_deny_halted``
``c_job_gather_mean``                as in the LQ build                           ``gather_mean`` ``abort_gather``
``c_job_gather_weighted``            as in the LQ build                           ``gather_weighted`` ``gather_align``
``c_job_backward_sum_sgd``           as in the LQ build                           ``train_modes_sgd_lb`` ``index_error_silent_lb``
``c_job_backward_mean_sgd``          as in the LQ build                           ``train_modes_sgd_lb`` ``train_start_lb``
``c_job_backward_weighted_sgd``      as in the LQ build                           ``train_modes_sgd_lb``
                                                                                  ``train_eviction_error_lb``
``c_job_backward_sum_adagrad``       as in the LQ build                           ``train_modes_adagrad_lb`` ``qch_flush_deny``
``c_job_backward_mean_adagrad``      as in the LQ build                           ``train_modes_adagrad_lb``
                                                                                  ``train_state_errors_lb``
``c_job_backward_weighted_adagrad``  as in the LQ build                           ``train_modes_adagrad_lb``
                                                                                  ``train_repeat_evict``
``c_job_update_sgd``                 as in the LQ build                           ``train_modes_sgd_lb`` ``unsupported_ops``
``c_job_update_adagrad``             as in the LQ build                           ``train_modes_adagrad_lb`` ``qch_flush_deny``
``c_job_select_int8``                as in the LQ build                           ``select_basic`` ``select_invariants``
``c_job_select_raw``                 as in the LQ build                           ``select_basic`` ``select_payload``
``c_job_fence_wait``                 as in the LQ build                           ``fence_basic`` ``fence_timeout``
``c_merge_job``                      as in the LQ build                           ``merge_basic`` ``merge_round``
``c_dim_gather_8``                   as in the LQ build                           ``gather_sum`` ``irq_w1c``
``c_dim_gather_16``                  as in the LQ build                           ``ring_prefetch_rewrite`` ``err_status_write``
``c_dim_gather_32``                  as in the LQ build                           ``select_gating`` ``err_bus_bag_list``
``c_dim_gather_64``                  as in the LQ build                           ``q_deny_halted`` ``q_deny_irq``
``c_dim_gather_128``                 as in the LQ build                           ``gather_mean`` ``stream_stall_hold``
``c_dim_backward_8``                 as in the LQ build                           ``train_modes_sgd_lb``
                                                                                  ``train_modes_adagrad_lb``
``c_dim_backward_16``                as in the LQ build                           ``index_error_silent_lb`` ``unsupported_ops``
``c_dim_backward_32``                as in the LQ build                           ``cover_dim32_lb``
``c_dim_backward_64``                as in the LQ build                           ``train_modes_sgd_lb``
                                                                                  ``train_modes_adagrad_lb``
``c_dim_backward_128``               as in the LQ build                           ``train_modes_sgd_lb``
                                                                                  ``train_modes_adagrad_lb``
``c_dim_update_8``                   as in the LQ build                           ``train_modes_sgd_lb``
                                                                                  ``train_modes_adagrad_lb``
``c_dim_update_16``                  as in the LQ build                           ``unsupported_ops`` ``qch_flush_deny``
``c_dim_update_32``                  as in the LQ build                           ``cover_dim32_lb``
``c_dim_update_64``                  as in the LQ build                           ``train_modes_sgd_lb``
                                                                                  ``train_modes_adagrad_lb``
``c_dim_update_128``                 as in the LQ build                           ``train_modes_sgd_lb``
                                                                                  ``train_modes_adagrad_lb``
``c_dim_select_8``                   as in the LQ build                           ``select_basic`` ``select_cost``
``c_dim_select_16``                  as in the LQ build                           ``select_equal`` ``unsupported_ops``
``c_dim_select_32``                  as in the LQ build                           ``select_k_above``
``c_dim_select_64``                  as in the LQ build                           ``upq_index_wrap``
``c_dim_select_128``                 as in the LQ build                           ``select_leb_boundary`` ``select_basic``
``c_abort_gather``                   as in the LQ build                           ``abort_gather`` ``stream_cut_abort``
``c_abort_backward``                 as in the LQ build                           ``backward_no_bags_lb``
                                                                                  ``train_exactly_once_lb``
``c_abort_update``                   as in the LQ build                           ``train_random_lb`` ``update_abort_read_error``
``c_abort_select``                   as in the LQ build                           ``select_abort``
``c_abort_fence``                    as in the LQ build                           ``abort_fence`` ``fence_abort``
``c_merge_abort``                    as in the LQ build                           ``merge_abort``
``c_rd_err_cmd``                     as in the LQ build                           ``err_bus_descriptor`` ``fence_bus_error``
``c_rd_err_bag``                     as in the LQ build                           ``err_bus_bag_list`` ``err_read_decerr``
``c_rd_err_row``                     as in the LQ build                           ``err_bus_row`` ``err_read_decerr``
``c_rd_err_grad``                    as in the LQ build                           none
``c_rd_err_orow``                    as in the LQ build                           ``train_state_errors_lb``
                                                                                  ``train_exactly_once_lb``
``c_rd_err_ostate``                  as in the LQ build                           ``train_state_errors_lb``
                                                                                  ``update_state_then_row_error_lb``
``c_rd_err_cur``                     as in the LQ build                           ``spec_select_word14`` ``select_bus_error``
``c_rd_err_snap``                    as in the LQ build                           ``select_bus_error`` ``merge_read_errors``
``c_rd_err_res``                     as in the LQ build                           ``select_bus_error`` ``select_emit_read_error``
``c_rd_err_dnl``                     as in the LQ build                           ``merge_read_errors``
``c_wr_err_status``                  as in the LQ build                           ``err_bus_status`` ``err_status_write``
``c_wr_err_pool``                    as in the LQ build                           none
``c_wr_err_orow``                    as in the LQ build                           ``train_row_write_error_lb``
                                                                                  ``train_eviction_error_lb``
``c_wr_err_ostate``                  as in the LQ build                           ``train_state_errors_lb``
                                                                                  ``werr_update_row_burst``
``c_wr_err_res``                     as in the LQ build                           ``select_bus_error`` ``werr_select_requests``
``c_wr_err_pkt``                     as in the LQ build                           ``select_bus_error`` ``werr_select_requests``
``c_wr_err_upq``                     as in the LQ build                           ``select_bus_error`` ``werr_select_bursts``
``c_wr_err_mtab``                    as in the LQ build                           ``merge_write_errors``
``c_wr_err_msnap``                   as in the LQ build                           ``merge_write_errors`` ``merge_quiesce_idle``
``c_wr_barrier_status``              as in the LQ build                           ``gather_sum`` ``fence_basic``
``c_wr_barrier_status_wait``         as in the LQ build                           none
``c_wr_barrier_publish``             as in the LQ build                           ``select_basic`` ``rounds_short_lb``
``c_wr_barrier_publish_wait``        as in the LQ build                           ``select_k0`` ``select_k_above``
``c_merge_fail_check``               as in the LQ build                           ``merge_bad_packet_check`` ``merge_read_errors``
``c_merge_fail_merge``               as in the LQ build                           ``merge_bad_packet_merge`` ``merge_read_errors``
``c_merge_bp_magic``                 as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_version``               as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_table``                 as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_format``                as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_round``                 as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_region``                as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_seq``                   as in the LQ build                           ``merge_bad_packet_check`` ``merge_seq_wrap``
``c_merge_bp_entries``               as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_length``                as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_scale``                 as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_crc``                   as in the LQ build                           ``merge_bad_packet_check``
``c_merge_bp_delta``                 as in the LQ build                           ``merge_bad_packet_merge``
``c_merge_bp_payload``               as in the LQ build                           ``merge_bad_packet_merge``
``c_merge_bp_order``                 as in the LQ build                           ``merge_bad_packet_merge``
                                                                                  ``merge_quiesce_idle``
``c_merge_bp_range``                 as in the LQ build                           ``merge_bad_packet_merge``
``c_job_fence_nowait``               as in the LQ build                           ``fence_bus_error`` ``fence_basic``
``c_status_ok``                      as in the LQ build                           ``gather_sum`` ``fence_basic``
``c_status_bad_opcode``              as in the LQ build                           ``err_bad_field`` ``cmd_index_wrap``
``c_status_bad_field``               as in the LQ build                           ``err_bad_field`` ``select_bad_fields``
``c_status_bad_table``               as in the LQ build                           ``err_bad_table`` ``select_bad_fields``
``c_status_index_range``             as in the LQ build                           ``err_index_range`` ``select_bad_fields``
``c_status_bag_too_long``            as in the LQ build                           ``err_bag_too_long`` ``err_bag_checks``
``c_status_table_mismatch``          as in the LQ build                           ``train_checks_lb``
``c_status_read_error``              as in the LQ build                           ``err_bus_row`` ``fence_bus_error``
``c_status_write_error``             as in the LQ build                           ``train_row_write_error_lb``
                                                                                  ``train_state_errors_lb``
``c_status_aborted``                 as in the LQ build                           ``abort_gather`` ``abort_fence``
``c_status_fence_timeout``           as in the LQ build                           ``fence_timeout`` ``fence_interval``
``c_status_stream_error``            as in the LQ build                           ``stream_cut_error`` ``cover_flush_junk_lb``
``c_status_unsupported``             as in the LQ build                           none
``c_status_bad_packet``              as in the LQ build                           ``merge_bad_packet_check`` ``merge_seq_wrap``
``c_pkt_int8``                       as in the LQ build                           ``select_basic`` ``pkt:random_int8``
``c_pkt_raw``                        as in the LQ build                           ``select_payload`` ``pkt:random_raw``
``c_pkt_payload_64_full``            as in the LQ build                           ``pkt:payload_64`` ``select_k_above``
``c_pkt_payload_1024_full``          as in the LQ build                           ``select_payload`` ``pkt:payload_1024``
``c_pkt_leb3_boundary``              as in the LQ build                           ``select_leb_boundary``
                                                                                  ``pkt:wide_delta_boundary``
``c_upq_full_wait``                  as in the LQ build                           ``select_ring_full``
                                                                                  ``pkt:ring_full_late_consumer``
``c_upq_full_resume``                as in the LQ build                           ``select_ring_full``
                                                                                  ``pkt:ring_full_late_consumer``
``c_q_accept``                       as in the LQ build                           ``train_q_slots`` ``q_deny_halted``
``c_q_deny_job``                     as in the LQ build                           ``q_deny_fence`` ``q_doorbell_race_resume``
``c_q_deny_doorbell``                as in the LQ build                           ``q_doorbell_race_resume``
``c_q_deny_bursts``                  as in the LQ build                           ``q_deny_fence`` ``stream_cut_error``
``c_q_deny_slots``                   as in the LQ build                           ``train_q_slots`` ``q_flush_resume``
``c_q_deny_halted``                  as in the LQ build                           ``q_deny_halted`` ``q_flush_resume``
``c_q_deny_irq``                     as in the LQ build                           ``q_deny_irq`` ``q_flush_resume``
``c_wr_drop_orow``                   as in the LQ build                           ``werr_update_row_burst``
                                                                                  ``train_row_write_error_lb``
``c_wr_drop_ostate``                 as in the LQ build                           ``werr_update_row_burst``
``c_cmd_row_write_over_read``        as in the LQ build                           ``victim_late_error_index_read``
``c_cmd_row_write_over_stream``      as in the LQ build                           ``victim_late_error_short_packet``
                                                                                  ``victim_late_error_short_packet_late``
``c_cmd_row_write_over_check``       as in the LQ build                           ``victim_late_error_index_range``
                                                                                  ``victim_late_error_bag_too_long``
``c_cmd_row_write_over_abort``       as in the LQ build                           ``victim_late_error_abort``
                                                                                  ``update_abort_write_error``
                                                                                  ``backward_abort_write_error``
``c_opt_held_insert``                as in the LQ build                           ``held_rows_update``
                                                                                  ``held_rows_update_reversed``
                                                                                  ``update_write_error_recovery``
``c_opt_held_report_update``         as in the LQ build                           ``held_rows_update``
                                                                                  ``held_rows_update_reversed``
                                                                                  ``update_write_error_recovery``
``c_opt_held_evict_backward``        as in the LQ build                           ``held_row_backward_evict``
``c_opt_held_withheld``              as in the LQ build                           ``held_row_rerun_fails``
``c_opt_window_full``                as in the LQ build                           ``held_rows_update``
                                                                                  ``victim_late_error_index_read``
                                                                                  ``train_random_lb``
``c_opt_row_start_held``             as in the LQ build                           ``held_rows_update`` ``held_row_rerun_fails``
                                                                                  ``update_write_error_recovery``
==================================== ============================================ ================================================

Reset
~~~~~

``ldm_lb_top_cov`` places ``ldm_reset_cov`` on the ports of ``ldm_lb_top``,
as ``ldm_lq_top_cov`` does on LQ. Software has used the block once an
AXI4-Lite write response or read data beat has been taken. A burst is
outstanding from its AW or AR handshake to its B response or last R beat.

==================================== ============================================ ================================================
LB cover point                       Event                                        Tests
==================================== ============================================ ================================================
``c_reset_idle``                     rst_n falls with QACTIVE low, after software ``qch_flush_deny`` ``q_flush_resume``
                                     has used the block
``c_reset_mid_job``                  rst_n falls with QACTIVE high, after         ``train_reset_lb`` ``merge_reset``
                                     software has used the block
``c_reset_mid_burst``                rst_n falls with an AXI4 burst outstanding   ``merge_reset`` ``reset_traffic``
``c_reset_first_access``             AWVALID, WVALID or ARVALID of AXI4-Lite is   ``merge_reset`` ``train_reset_lb``
                                     high in the first cycle after rst_n rises
``c_reset_access_waits``             an AXI4-Lite access waits with its READY low ``merge_reset`` ``train_reset_lb``
                                     while the logic is still in reset
==================================== ============================================ ================================================

LB excluded points
~~~~~~~~~~~~~~~~~~

A point below is bound in the LB build but cannot occur there. It is
reported with its count and reason and does not fail the run.

==================================== ==============================================================================================
LB excluded point                    Reason
==================================== ==============================================================================================
``c_rd_err_grad``                    Read client 3 reads pooled gradients from memory, which only LQ does. LB takes its gradients
                                     from the AXI4-Stream port, and ``ldm_gacc`` ties the client's request off in that build.
``c_wr_err_pool``                    Write client 1 writes pooled vectors to memory, which only LQ does. LB sends them on the
                                     AXI4-Stream port, and ``ldm_pool`` ties the client's request off in that build.
``c_status_unsupported``             Both builds implement every opcode of the specification, so the code cannot be written on LB
                                     either.
``c_wr_barrier_status_wait``         LB issues its status blocks from the same command processor as LQ, which waits for the write
                                     engine to be idle first (see Excluded cover points). No LB test hit the point, and it shows the
                                     case if that order changes.
==================================== ==============================================================================================

LB SELECT_PACK
--------------

The LB SELECT_PACK tests run on the LB top level (``make test-lb``). Each job
is planned by the reference model first, and the model's selection is
compared with a stable sort of the keys. The run is then compared bit for bit
with the model: packets, residual-out words, the upload ring, the published
producer index and the status block. Every packet read from the ring is
decoded by the model's unpacker.

Every successful job is also written to ``build/tb_lb/select`` with its
region, the residual-out words and the packets. ``dv/tb/select_check.py``
then recomputes acc and the keys with NumPy binary32 and ml_dtypes bfloat16,
the selected set with NumPy's stable argsort, the INT8 scale, values and
residuals and the raw values, and checks every CRC with Python's zlib. It
counts as one more test of ``make test-lb``.

=================================== ==============================================
Feature                             LB tests
=================================== ==============================================
Dims 8 to 128, INT8 and raw values  ``select_basic`` ``select_invariants``
All magnitudes equal                ``select_equal``
k of zero, k above the non-zero     ``select_k0`` ``select_k_above``
count
NaN, infinities, scales 2^-24 and   ``select_lb_special``
2^15
Three-byte delta at a packet        ``select_leb_boundary``
boundary
Payload limits, full ring           ``select_payload`` ``select_ring_full``
Abort in the delta pass and with    ``select_abort``
the ring full
Bus errors, SLVERR and DECERR, on   ``select_bus_error``
read clients 0, 6, 7 and 8 and      ``select_emit_read_error``
write clients 0, 4, 5 and 6
Reset in the delta pass and after   ``select_reset``
the first packet
Clock gates of the selection units  ``select_gating``
Field checks                        ``select_bad_fields``
Selection cost                      ``select_cost``, ``make cost-lb``
Rounds                              ``rounds_short_lb`` ``rounds_select_lb``,
                                    ``make rounds-lb``
=================================== ==============================================

The selection cost counts cycles from the AXI4-Lite write response of
CMD_PROD to the last write beat of the status block. The beats are the 8-byte
data beats that the passes used need on the read and the write channel
together. The delta pass reads 8N bytes and writes 4N, every further
histogram pass reads 4N, and the emit pass (when m is not zero) reads 4N and
writes the slot images and one beat for every 8-byte word that holds a
residual correction. The memory answers reads after 4 cycles and takes every
beat without a gap.

``make cost-lb`` measured every point within the target, with at most four
histogram passes:

========= ====== ====== ========= ========= ===== ==========
N         k      Passes Cycles    Beats     Ratio Read ratio
========= ====== ====== ========= ========= ===== ==========
1         1      1      180       8         0.354 0.358
8         2      4      268       33        0.500 0.509
64        8      2      345       173       0.500 0.538
1,000     16     3      2,948     3,024     0.770 0.907
1,000     1,000  1      2,815     2,726     0.805 1.309
8,192     2,048  3      25,245    26,902    0.839 1.096
65,536    16     4      227,342   229,401   0.899 1.049
65,536    16,384 3      197,270   215,129   0.832 1.092
1,048,576 16     2      2,588,632 2,621,467 0.898 1.122
1,048,576 16,384 4      3,637,492 3,690,770 0.896 1.051
========= ====== ====== ========= ========= ===== ==========

Ratio is the cycles over 1.1 times the beats plus 500, and must be at most
1. Read ratio puts the read channel's beats alone in the same formula. It is
given because the beats of the target add both channels. Counted on the read
channel alone, the point N = 1,000, k = 1,000 and every point from N = 8,192
up would miss, because the engine overlaps few of its writes with its reads.

``make rounds-lb`` runs 200 seeded rounds of GATHER, BACKWARD with its
gradients from the stream, UPDATE and SELECT_PACK. Every round is compared
bit for bit with the model, and every SELECT_PACK also goes through the NumPy
check. The last run passed all 200 rounds, and the NumPy check found no
difference in their 200 SELECT_PACK jobs.

LB quiescence and status
------------------------

These LB tests run on the LB top level (``make test-lb``) and are compared
with the reference model. Each quiescence test switches the domain off and on
after an accept and runs further jobs from the ring.

=================================== ==============================================
Feature                             LB tests
=================================== ==============================================
Quiescence with bursts in flight    ``q_inflight_resume``
Quiescence around a doorbell and a  ``q_doorbell_race_resume``
job's last status write             ``q_status_race_resume``
Quiescence denied while             ``qch_flush_deny`` ``q_flush_resume``
STATUS.FLUSH is set
STATUS opcode, zero while a         ``status_opcode_fetch``
descriptor is fetched
Two read errors in one UPDATE, the  ``update_two_read_errors``
lowest slot reported
Abort with the gradient slice full  ``abort_slice_full_lb``
Malformed packet with both bags     ``stream_tlast_early_full_lb``
taken
BACKWARD with START = B             ``backward_no_bags_lb``
State word and row read of one row  ``update_state_then_row_error_lb``
failing, the row read reported
CTRL.FLUSH_END around the end of a  ``flush_end_race_lb``
failed BACKWARD
Index error with the accelerator    ``index_error_silent_lb``
silent
Gradient port at a job's last beat, ``grad_ready_last_beat_lb``
a beat of the next BACKWARD or junk
offered in the next cycle
Gradient port stopped by a full bag ``grad_ready_stop_full_lb``
buffer with a beat in every cycle
Index error, missing TLAST or abort ``grad_ready_failure_lb``
with beats in every cycle, then
the flush and a clean BACKWARD
=================================== ==============================================

MERGE
-----

The MERGE tests of ``dv/tb/tests_merge.cpp`` and
``dv/tb/tests_merge_errors.cpp`` run on both builds. Packets come from the
testbench's own downlink builder and corrupter (``dv/tb/downlink.cpp``),
which encodes LEB128 and the CRC-32 apart from the model, and every job is
checked against the reference model: status block, ERR registers and the
whole memory image. The runs of ``dv/tb/tests_merge.cpp`` also count the
snapshot read beats against the requests of the merge pass, which for packed
rows are runs of 128 elements from the region's first element and otherwise
row parts. In LB every merged element is also recomputed with NumPy,
ml-dtypes and SoftFloat (``dv/tb/merge_check.py``).

=================================== ==========================================
Feature                             Tests
=================================== ==========================================
A round of GATHER, BACKWARD,        ``merge_round``
UPDATE, SELECT_PACK and MERGE, then
the next SELECT_PACK
P zero, N one, a region that starts ``merge_basic`` ``merge_regions``
and ends in mid-row, entries at the
first and last element, every
element named
A three-byte delta at a packet      ``merge_leb_boundary``
boundary
The values of review row M3, random ``merge_review_values`` ``merge_values``
finite FP16 scales, raw values
Payload limits from 64 to 1,024     ``merge_payloads``
bytes and smaller
Every header and CRC reason, a CRC  ``merge_bad_packet_check``
error in the last packet, nothing
written
Every merge-pass reason, across a   ``merge_bad_packet_merge``
packet boundary too
SEQ across the 2^16 wrap, more than ``merge_seq_wrap`` (packet 256 in the
65,536 one-entry packets            suites, 65,536 under ``make index-wrap``)
Bus errors on packet reads in each  ``merge_read_errors``
pass and on snapshot reads, then a
rerun
Bus errors on table and SNAP_OUT    ``merge_write_errors``
writes, then a rerun
Packed rows (STRIDE of 2 x dim) at  ``merge_packed_regions``
dims 8, 16 and 128: mid-row ends
over many 128-element requests,
exactly one request, N not a
multiple of 128, less than one
request across a row boundary, each
followed by the next SELECT_PACK
Padded rows at dim 8, one request   ``merge_padded_rows``
per row part
A packed dim-8 region of 4,500      ``merge_packed_latency``
elements behind 40 cycles of LB
read latency (LQ on wait states)
Table and SNAP_OUT write bursts and ``merge_packed_errors``
a snapshot read that fail in a
later row of a request spanning
rows, exact ERR_ADDR, ITEM and
ERR_TAG, then a rerun
Abort and reset in each pass, then  ``merge_abort`` ``merge_reset``
a rerun
Q-channel during and after MERGE,   ``merge_quiesce_idle``
idle gates after it
=================================== ==========================================

The decoder's unit bench (``make test-dnl`` and ``make test-dnl-lb``) drives
``ldm_dnl`` alone with random and corrupted packet arrays, random response
latency, gaps and errors, entry backpressure, stops, aborts and resets, and
checks every entry and report against the model's decoder. It also fails
when the check pass takes fewer than one word a cycle or the merge pass
fewer than one entry a cycle in steady state. The packetizer bench checks
the shared CRC-32 unit at every byte count of the last word and the residue
left by the stored CRC.

MERGE cost and rounds
---------------------

``merge_cost`` measures the MERGE target of the interface specification on
both builds, with the window and the memory of the selection cost. Cycles run
from the completed CMD_PROD write to the last data phase (LQ) or W beat (LB)
of the status block. The LQ memory has no wait states, and the LB memory
answers reads after 4 cycles and takes every beat without a gap. The beats
are the bus words that the two passes need:

- each pass reads ``min(PKT_STRIDE, 1,048)`` bytes of every slot,
- the region is read once from the snapshot and written once to the table
  and once to SNAP_OUT in the requests of the merge pass, each request
  counted as the bus words it covers at its own address. Packed rows
  (STRIDE equal to ``2 * dim``) are cut into requests of 128 elements from
  the region's first element, and padded rows give one request per row part.

LQ counts 32-bit data phases on its one bus, and LB adds the 8-byte beats of
the read and the write channel. The region starts at element 0, and the slot
stride is 24 plus the payload limit, rounded up to 8, as in an upload ring.
Every point must end with OK, COUNT equal to the entries sent, the images
equal to the model's, and the region of the table and of SNAP_OUT equal to
the snapshot plus each entry's dequantized value, with every unnamed element
copied bit for bit.

Each point is also measured with the memory of the bandwidth tests, and its
ratio is reported next to the target's. In LB that is 40 cycles of read
latency, and the job is run a second time for it. A ratio above 1 there is
listed but does not fail the run, because the target names the selection
cost's memory. The LQ bandwidth test uses the same zero-wait memory as the
selection cost, so one run gives both LQ columns.

``make merge-cost`` runs 116 points on each build, each in a process of its
own, and fails on a point that is not measured, that fails a check, or whose
target ratio is above 1. The base list has 28 combinations of N from 1 to
2^20, a single entry or 1%, 50% or 100% of the elements named, INT8 or raw
values and payload limits of 64 to 1,024 bytes, and each runs at dims 8, 16,
64 and 128. A table holds at most 65,536 rows, so dim 8 runs 2^19 elements
where the base list has 2^20. Four more points use dim 8 with padded rows
(strides of 18 and 24 bytes) at 1,000 to 100,000 elements. Both builds share
one pool of JOBS processes, the largest N first, and the target prints one
line per point and the worst ratio of each column and build. ``make test-top``
and ``make test-lb`` run nine of the points, up to N = 30,000, with every dim
and one padded table among them.

The last ``make merge-cost`` run simulated 57 million cycles and took
74 minutes with JOBS=6 on 8 cores that other jobs shared. Its worst target
ratios were 0.909 in LQ and 0.906 in LB. At 40 cycles of read latency LB met
1 at every packed point and went above it on three of the four padded
dim-8 points (1.156 to 1.244).

Every round of ``make rounds``, ``make rounds-lb`` and their short versions
queues a MERGE of a server update of the round's region after its
SELECT_PACK. The update names no element, every element, 0.5% or a random
share of 1% to 90% of them, with INT8 or raw values, a payload limit of 64 to
1,024 bytes and now and then a slot stride with room to spare. One update in
eight keeps the values of the packet builder, which span the whole format
with its special values. The others carry values of the size of a local
update, because extreme values left in the table stop training from moving
it and leave SELECT_PACK little to send. The update draws from a generator of
its own, so the rest of each round keeps the stimulus it had before. Each table has two snapshot arrays, and software points SNAP at the
one that the MERGE wrote, at a random 2-byte offset. The MERGE is checked as
in ``merge_cost``, and the inputs of the round's SELECT_PACK are taken from
the model before the MERGE rewrites the region.

AES-128 keystream unit
----------------------

The model's AES-128 (``dv/model/ldm_aes.cpp``) is written from FIPS-197 and
has a self-test of its own (``make test-aes-model``, no simulator). It checks
the round keys of FIPS-197 Appendix A.1, the cipher examples of Appendix B
and Appendix C.1 and the four CTR-AES128 output blocks of NIST SP 800-38A
Appendix F.5.1, all typed in, and 16,000 blocks under 2,000 random keys
against OpenSSL's libcrypto (EVP aes-128-ecb). The same program checks the
noise counter block, the noise block fields, and the sample of each half of
an output block, with u one below, equal to and one above the threshold and
with s set on a zero magnitude.

``tb_aes`` drives ``ldm_aes`` alone from C++ and builds it twice, with
BLOCK_CYCLES 2 on the LQ file list and 1 on the LB list. Test names end in
``_lq`` or ``_lb``, and ``make test-aes`` runs both builds with one
known-issues list (``dv/tb_aes/known_issues.txt``). The table below names
the tests of both builds as the coverage run lists them. Every expected block
comes from the model, and the tags of every test are checked in acceptance
order. In every cycle the bench also checks that:

- in_ready is low while key_ready is low and in every key_load or flush
  cycle, and key_ready falls in the cycle after key_load and only then
- a held output keeps out_valid, out_block and out_tag until out_ready
- busy is high exactly while a key expansion runs or a block is in flight
  or held
- nothing comes out that was not accepted, and nothing comes out in the
  cycle after a flush
- in_ready, out_valid, key_ready and busy are low in every cycle of a reset

The unit's bound checker (``dv/checkers/ldm_aes_chk.sv``) is compiled in when
the file exists, and the testbench top carries the channel assertions.

=============================== ==================================================
Feature                         Tests
=============================== ==================================================
Known answers                   ``aes:fips197_kat_lq``,
                                ``aes:fips197_kat_lb``
                                (Appendix B and C.1, with a key change between)
                                ``aes:sp800_38a_ctr_lq``,
                                ``aes:sp800_38a_ctr_lb``
                                (F.5.1 at full rate, then with random timing)
Counter blocks of random keys   ``aes:random_keys_lq``,
against the model               ``aes:random_keys_lb``
                                (8,000 blocks under eight keys, pair indices up to
                                2^32 - 2)
Full rate                       ``aes:full_rate_lq``,
                                ``aes:full_rate_lb``
                                (2,000 blocks with in_valid and out_ready high:
                                each accepted and delivered BLOCK_CYCLES after the
                                one before, at one latency)
Backpressure and input gaps     ``aes:backpressure_lq``,
                                ``aes:backpressure_lb``
                                (six mixes of in_valid and out_ready, and ten
                                stretches of out_ready low that fill the pipeline)
Key change between streams      ``aes:key_change_lq``,
                                ``aes:key_change_lb``
                                (twelve keys, one loaded twice, from the first
                                cycle after the last output)
Flush in mid-stream             ``aes:flush_mid_stream_lq``,
                                ``aes:flush_mid_stream_lb``
                                (40 flushes with a held output or a running
                                stream, two in a row, one with nothing in flight)
Reset in mid-stream             ``aes:reset_mid_stream_lq``,
                                ``aes:reset_mid_stream_lb``
                                (twelve resets of one to five cycles, then
                                key_load and a block in the first cycle after
                                reset)
Access in the first cycle after ``aes:first_cycle_after_reset_lq``,
reset                           ``aes:first_cycle_after_reset_lb``
                                (the Appendix C.1 block offered with key_load)
Tags in order                   ``aes:tags_in_order_lq``,
                                ``aes:tags_in_order_lb``
                                (every tag value twice, with a flush between)
busy after the last block       ``aes:busy_after_last_lq``,
                                ``aes:busy_after_last_lb``
                                (a block held for 200 cycles, then short bursts)
Block offered with key_load     ``aes:key_load_refuses_block_lq``,
                                ``aes:key_load_refuses_block_lb``
                                (40 blocks offered in key_load cycles, with round
                                keys present zero to three cycles after the last
                                output and during an expansion, each accepted
                                later under the new key)
Block offered with flush        ``aes:flush_refuses_block_lq``,
                                ``aes:flush_refuses_block_lb``
                                (40 flushes in running streams, each with a block
                                offered in its cycle that is accepted after it)
Key taken in the key_load cycle ``aes:key_port_after_load_lq``,
                                ``aes:key_port_after_load_lb``
                                (a random key on the port in every other cycle,
                                with the Appendix C.1 block, 2,400 counter blocks
                                and four restarted expansions)
key_load during an expansion    ``aes:key_load_restart_lq``,
                                ``aes:key_load_restart_lb``
                                (a second key_load 1 to L cycles after the first,
                                twice, with blocks offered throughout: key_ready L
                                cycles after the second load and the second key's
                                stream)
Flush during an expansion       ``aes:flush_during_expansion_lq``,
                                ``aes:flush_during_expansion_lb``
                                (a flush 1 to L - 1 cycles after key_load, once
                                two in a row: key_ready L cycles after the load
                                and the stream right)
Output taken in the flush cycle ``aes:flush_takes_output_lq``,
                                ``aes:flush_takes_output_lb``
                                (40 flushes with out_ready and out_valid high, 20
                                or more with further blocks in flight: that block
                                delivered and nothing else accepted before)
=============================== ==================================================

L is the length of a fresh expansion from the key_load cycle to the first
cycle of key_ready, which each of those tests measures first. The contract
does not fix it, so the bench only requires a restarted or flushed expansion
to take the same time. A restart that gave key_ready early with mixed round
keys would also show in the stream.

Outside the tests above, the bench offers no block and holds out_ready low
in a flush cycle, offers a block with key_load only before the first round
keys, and holds the key on its port until the next key_load. The latency is
not part of the contract, so only its constancy at full rate is checked.

Clipping and noise in the model
-------------------------------

The CLIP and NOISE options of SELECT_PACK are not built in the RTL yet, and
the engine refuses them. The model has them behind a switch that stays off
until then, and ``make test-noise-model`` (no simulator) checks them against
the specification on their own:

- The testbench's alias table builder (``dv/tb/noise_table.cpp``) rounds the
  discrete Gaussian of sigma grid steps over ``|z|`` from 0 to 127 to masses
  of 2^-55 that sum to one exactly, and builds the table with Vose's method
  on integers. For 13 values of sigma from 0.3 to 12.5, and for the table
  that puts all mass on one magnitude (every magnitude from 0 to 127), the
  mass that each entry gives to each magnitude, summed in integers, equals
  the target exactly.
- The sample decoding is recomputed from the specification on 100,000 random
  halves, with u one below and equal to the threshold, and the examples of
  the counter block and the output block are checked.
- The chi-square harness (``chi_square_gaussian``, which takes a vector of
  samples and sigma, so it can take samples drawn by the RTL later) bins z
  singly from -M to M, where M is the largest magnitude with an expected
  count of at least 5 on one side, and puts the tails in the two outer bins.
  It has 2M degrees of freedom and fails below a p-value of 0.001. On
  2^20 samples of the model's keystream (flat indices 0 to 2^20 - 1, fixed
  key and nonce) it runs at sigma 1, 6 and 12 with 8, 52 and 100 degrees of
  freedom. Draws from a host generator pass it, and the same draws tested as
  a sigma 5% larger fail it.
- Clipped rows at dims 8, 96 and 128 in both builds: an unclipped row keeps
  acc bit for bit, and the exact norm of a clipped row (big integers) is at
  most C and above the lower bound of Loudi-EMB arithmetic, section Clipping
  and noise. LB rows with infinities and NaNs are checked against its rules.
- Both examples of that section, through the whole job plan.
- y on the grid and recomputed apart from the model, and the residual
  identity ``a + z * 2^G = deq(sent) + residual-out`` over every element of
  4,096-element regions in both builds and formats (exact in LQ, one
  rounding in LB), at the largest legal G and C of each format, and with CLIP
  alone.
- The option checks at their limits and in their order, the noise block
  read errors (ITEM, ERR_TAG and ERR_ADDR of each request) and the refusal
  of the bits while the switch is off.

Gaps
----

These features of the specification have no test yet:

- The CLIP and NOISE options of SELECT_PACK at the top level, because the
  engine does not build them yet. Only the model's self-test covers them.

- An abort that meets the job's own failure in the same cycle. The ordering
  rule says the failure that came first is reported, and no test places the
  two together.
- Operand isolation of idle pooling and accumulator lanes is checked by
  bound assertions (``ldm_pool_lane_iso_chk`` and ``ldm_gacc_lane_iso_chk``)
  in every top-level test, but has no cover point.
- A state word dropped after the stop in LQ (``c_wr_drop_ostate``). LB
  reaches it in ``werr_update_row_burst``, and LQ drops only rows, in
  ``update_write_error_recovery``. We tried LQ UPDATE jobs of Adagrad rows
  that did not drop a row or a state word: a write error on each of the 64
  transfers and on the state word of a row of 128 elements on zero-wait
  memory, errors on the last transfer of a row's bursts with 40 wait states
  on the last transfer of every write burst, those wait states swept from 0
  to 48, and CTRL.ABORT at each of 160 cycles after a row's first write. We
  have not shown that the point cannot occur. It is excluded in LQ with that
  reason, so the LQ report does not fail on it.
