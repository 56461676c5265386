# Top-level test failures of the design

Each entry gives the stimulus, the value expected from the specification and
the model, and what the design did. Runs: `make test-top-<name>` (seed 1) on
the RTL as it stood when the run was made.

- **Dispatch misses on port 8 around a bank switch.** Test:
  test_top_corner::bank_switch_with_dispatches_pending. Stimulus: cluster
  cycle of two 10 us integration cycles. Bank 1 (switched in with TT off,
  then TT enabled) dispatches flow 81 to port 0 at index 0 and 1 offset
  9,950 ns and to port 8 at index 1 offset 100 ns, and flow 82 to port 8 at
  index 1 offset 9,900 ns; bank 0 is then rewritten (flow 81 port 0 at
  8,500 ns in both indexes, flow 82 port 8 at index 0 9,000 ns) with
  windows 2,000 to 7,500 ns instead of 0 to 4,500 ns. The host sends one
  frame of each flow 2.5 us into each of four integration cycles and a
  switch is requested 9.85 us into the second. Expected (model):
  TT_MISS[8] = 4. Seen: 2; every frame on every port matches the model.
  Not yet judged whether the model's bank-switch timing
  (`SwitchModel.request_bank_switch`, which applies the rule of the timing
  page "Bank switch") or the design is wrong.
- **Seen on the RTL of an earlier run, not on the latest: s_axis_tready
  low for an integration cycle.** Same test and stimulus. Seen: tready low
  from 42.69 us to 52.59 us with the second host frame waiting, then low
  for good (3 frames still queued at 128 us). Expected (host port page):
  tready is low only in reset, before sys_ready, in a header beat cycle and
  while the host ingress is full. The latest run took every host frame.
