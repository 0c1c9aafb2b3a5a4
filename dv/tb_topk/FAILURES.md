# Delta and top-k test failures

## Residual-out read again when nothing is selected

Test: `k_zero`, seed 1 (and every seed tried).

Stimulus. SELECT_PACK jobs with K = 0 on random regions of up to 300
elements, random cur, snap and residual-in. The bench counts the requests on
read client 8 per residual-out word.

Expected. The interface specification, section Selection, says that with m
zero only the delta pass runs and the emit pass is skipped. Section Passes
gives the reads: the delta pass reads cur, snap and residual-in and writes
residual-out, and only later histogram passes and the emit pass read
residual-out. So with m zero every residual-out word is written once and read
zero times, `topk_passes` is 1 and the selected stream carries only `se_end`.

Seen. The selected stream, `topk_passes`, the residual-out contents and the
reports are right, but every residual-out word is read once more on read
client 8 after the delta pass. The same happens whenever no key is non-zero
(seen in `k_above_nonzero` and `single_element`, where the bench checks read
counts only for m above zero). The extra pass costs N read beats, which counts
against the selection-cost target of the requirements on small and large
regions alike.

If the design means this read as the next pass's early issue (microarchitecture,
section Delta, selection and packets), the interface specification should say
that a pass may be read before the boundary search decides it is not needed.

Resolution of `k_zero`. With k zero the selector now marks the delta pass as
the last one at the start of the job, so no residual-out word is read. For a
region whose keys are all zero, m is known only after the delta pass, and the
early read of the next pass stays: the specification now allows such reads
and their dropping, because they hide the boundary search (design review,
R12). The test passes.
