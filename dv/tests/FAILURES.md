# Top-level test failures of the design

Each entry gives the stimulus, the value expected from the specification and
the model, and what the design did. Runs: `make test-top-<name>` (seed 1).

No top-level test fails on the design as it stands. Earlier entries and
how they ended:

- **Dispatch misses on port 8 around a bank switch**
  (test_top_corner::bank_switch_with_dispatches_pending; TT_MISS[8] read 2
  where the model expects 4). Cause: after ICYCLE_LEN and CLUSTER_K were
  written with TT off, a parked schedule list stood two cluster cycles
  ahead and skipped its first cluster cycle of dispatches after the
  switch. Fixed in the schedule engine; the test passes.
- **s_axis_tready stuck low after short host frames.** Cause: a lookup
  result arriving in the cycle a frame was handed to the commit side
  charged its cells twice, the host's pre-class count went below zero and
  spare cells were refused from then on. Fixed in the ingress; the test
  passes.
- **No frame enters the core** (every top-level test). Seen on an early
  build only; it did not reproduce once every unit was complete.
