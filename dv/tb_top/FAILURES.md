# Top-level failures

Each case was first checked against the specification and the model. The
same tests pass with the bound checkers left out (`make test-top-nochk`), so
the cases below are reports of the checkers, not differences against the
model.

## Checker history across a gated clock

- Test: `err_bad_field` (seed 201), and with other signals every test in the known-issues list.
- Stimulus: power-on from the random initial state, reset, then the first GATHER.
- Expected: no assertion fails, because the design matches the model in every byte and register.
- Seen: `ldm_idx_chk.a_bag_req_hold` fails at the first edge of the index fetcher's gated clock after reset.

The checker is bound inside a unit and samples on the unit's gated clock. That
clock does not run during reset, so the first `|=>`, `$past` or `$stable`
after reset compares with a sample taken before reset, which holds the random
power-on state. The same happens to `ldm_idx_chk.a_lk_hold`,
`a_row_req_hold`, `a_bag_rsp_hold`, `ldm_pool_chk.a_dat_hold`,
`ldm_gather_req_chk.ready_when_room` (its `$past(rst_n)` is still high from
before reset) and `ldm_regs_chk.a_ring_config_open`. A waveform of
`err_bad_field` shows an edge of the index fetcher's clock at time 10 with
`bag_req_valid` high and `bag_req_ready` low from the random state, no further
edge through the reset from time 26 to 71, and the failure at its next edge
(time 261, one cycle being 10).

Fixed in the checkers: each bound checker of a gated unit now qualifies its
properties with a flop that is cleared by reset and set by the first gated
edge after it. With that change every test passes with the checkers bound.

## FENCE poll spacing (question, no failure)

- Test: `fence_interval` (seed 304).
- Stimulus: FENCE with INTERVAL 0, 1, 37 and 200, LIMIT 6, random wait states.
- Expected: the next poll INTERVAL cycles after a poll returns.
- Seen: the next poll's address phase INTERVAL + 12 cycles after the previous poll's data phase, for every INTERVAL.

The test accepts any fixed latency on top of INTERVAL, because the
specification does not say from which point the interval is counted.
