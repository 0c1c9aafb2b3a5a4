# Packetizer and upload queue test failures

## Slot grant withdrawn at the end of a job

Test: `grant_hold`, seed 1 (and every seed tried).

Stimulus. Six random SELECT_PACK jobs with ring sizes of 1 to 8 slots and a
consumer that follows the producer index. The testbench top counts cycles in
which `upq_grant_valid` was high with `pkt_grant_ready` low and then falls, or
changes its address, before a transfer.

Expected. The microarchitecture, section Internal channels, says that a
sender never lowers valid or changes the payload while valid is high and ready
is low.

Seen. In the first job (seed 1) `ldm_upq` offers the grant of the next slot
(address 0x40000418) ahead of need. When the packetizer commits its last packet
with `pkt_commit_end`, `upq_grant_valid` falls in the next cycle without the
grant having been taken. Packets, residual corrections, UPQ_PROD and the
published producer word are all right, and the other tests pass.

Resolution of `grant_hold`. The slot offer from the upload queue is a
permission, not a transfer, and the microarchitecture now says so: it is
held until taken, except that it is withdrawn once the job's last packet has
committed or the job stops. The monitor counts a withdrawal only outside
those two cases, and the test passes.
