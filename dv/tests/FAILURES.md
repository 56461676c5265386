# Top-level test failures of the design

Each entry gives the stimulus, the value expected from the specification and
the model, and what the design did. Runs: `make test-top-<name>` (seed 1).

Two tests fail on the working tree of 16:36 UTC (after commit d6592dd).
Their make targets pass them to `tools/simrun.py` with `--known-fail`, so
they run and are reported without failing `make test`.

- **A best-effort frame stays queued after port resets under traffic**
  (test_top_reset_random::port_resets_under_random_traffic, test seed
  404). The receive and transmit resets of ports 2 and 9, each alone, under
  the random traffic. At the end one frame of 7 cells is still in the
  buffer (FREE_CELLS 2030 of 2037, POOL_FREE 4095, CLASS_CELLS(BE) 7), and
  TX_OK[1] reads 49 where the model has sent 50 frames to port 1, every
  one of which the scoreboard matched on the wire. On commit f459c11 the
  same test ended with an empty buffer. Not yet understood.
- **The model falls behind at the end of the every-port launch test**
  (test_top_targets::tt_launch_error_every_port, test seed 34). Every
  launch is within its limit (worst 4.71 ns at 1G, 3.16 ns at 10G, 30 on
  each port), but best effort runs over 100% on every port under the TT
  launches, and at the end the model still holds frames that the design
  has sent (unexpected frames on ports 8 and 9, TX_OK one apart on some
  1G ports). This is the model's estimate of best-effort start times,
  not a design failure as far as we can tell.

Earlier entries and how they ended:

- **Frames cut by a transmit or a core reset not marked or not counted**
  (test_top_port_reset, test_top_reset_random). On f459c11 a frame cut by
  a transmit reset went idle without an error code and neither cut was
  counted in TX_ABORT. With the new behaviour the port reset tests and
  core_reset_under_random_traffic pass.

- **Short host frames dropped as runts**
  (test_top_basic::short_host_frames_are_padded). Host frames of 24 to 59
  bytes were counted RX_RUNT at the ingress instead of leaving every port
  padded to 60. Fixed in the ingress; the test passes.
- **A frame between a bank switch decision and the switch took the new
  flow bank** (test_top_corner::bank_switch_with_dispatches_pending, seen
  once the test compared every counter: FLOW_OVERDUE[81] read 1 where the
  model expects 2). Fixed by publishing the switch cycle only when the
  switch takes effect; the test passes.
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
