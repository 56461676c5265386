# Top-level test failures of the design

Each entry gives the stimulus, the value expected from the specification and
the model, and what the design did. Runs: `make test-top-<name>` (seed 1).

No test fails at present.

Earlier entries and how they ended:

- **Frames lost after a backward step**
  (test_top_timebase::frames_across_backward_and_forward_steps). ICYCLE_LEN
  4,096 ns, TT disabled, cluster time stepped forward by 1,100 cycles and
  then back and forth by 4, 17 and 40 cycles a few hundred ns off the grid,
  with 40 frames of 60 bytes from port 8 to port 9 across each correction
  point. Expected: all 280 frames forwarded, RX_OK[8] and TX_OK[9] 280,
  RX_DROP[8] and CNT_LOST 0. Seen: two, one and one frames of the bursts
  across the three backward steps, started from 37 ns before to 59 ns
  after the correction point, are neither forwarded nor counted RX_OK
  (276), RX_DROP[8] is 0 and CNT_LOST is 4. The lookup engine took the new
  offset with the old cycle grid; it now takes the offset and length that
  go with the grid in force. The test passes.
- **An old frame's drop is counted as a lost event**
  (test_top_timebase::frames_older_than_three_cycles_are_dropped). TB_RATE
  255 ns per core cycle and ICYCLE_LEN 4,096 ns, so a 1G frame's key ends
  over five cycles after its start; eight frames on port 1. Expected: all
  eight dropped, RX_DROP[1] 8, CNT_LOST 0. Seen: all eight dropped, but
  RX_DROP[1] is 0 and CNT_LOST is 8. The register block's receive lanes
  refused the ingress RX_DROP event; they now count it. The test passes.
- **Port 9's ingress stops for good in the long random seed 303**
  (test_top_random::random_traffic_seed_303 with ALS_RANDOM_LONG=1). From
  1,224.3 us the receive FIFO of port 9 stayed full and every later frame
  of port 9 was lost. A 73-byte frame opened its second cell with its ninth
  beat while the class charge after its lookup held the accounting port,
  so the cell step waited; the last beat came, and then the charge was
  refused. The stop that drops the waiting word runs only while the frame
  is still being received, and a halted frame never asks for the step, so
  the receive stage waited for the step forever. A halted frame now drops
  the word that waits for a step. `test_charge_refused_after_end` (`make
  test-ingress`) makes the case on ports 2, 8 and 9, and the long seed
  passes.
- **TX_LATE on port 7 at the end of the long random seed 202**
  (test_top_random::random_traffic_seed_202 with ALS_RANDOM_LONG=1).
  Flow 104's launch at 2,128,000 ns on port 7 waited at the gate with its
  gap over and the FIFO full. At the edge whose preamble edge the port's
  copy of cluster time put 4.018 ns before the launch time, the gate held
  it; a copy correction of +39 ps put the next one 4.018 ns after, so it
  left there, 4.2 ns late by the testbench, and counted TX_LATE. The
  copy was 0.2 ns behind, within the quarter period it is held to, so a
  launch near half a period late may count either way, as the port test
  of the gate allows. The counter check wanted exactly the model's 0; it
  now allows one TX_LATE for each launch seen more than a quarter period
  late and needs one for each seen more than three quarters late. The
  test passes.
- **A late launch and a cut flood copy in random seed 101**
  (test_top_random::random_traffic_seed_101, once the traffic had
  multicast on every port and short host frames). Flow 103's launch on
  port 5 started 71 ns late because the egress guard charged a short host
  frame its stored length, not the 60 bytes the MAC sends; fixed in the
  guard. Port 9 cut a 1,518-byte flood copy after 157 bytes because the
  buffer arbiter let other ports' last writes and first reads take the
  10G port's own read slots; fixed in the arbiter. The test passes.

- **The model falls behind at the end of the every-port launch test**
  (test_top_targets::tt_launch_error_every_port, test seed 34). Every
  launch was within its limit, but at the end the model still held frames
  that the design had sent on ports 8 and 9. The model's egress did not
  follow the specified guard: it used its own estimate of when the wire
  was free instead of the projected wire-free time, let a queued frame go
  ahead of a waiting launch request, picked at a fixed time before the
  wire was free and left out the 10G gap rounding and padding. Fixed in
  the model; the test passes.
- **A best-effort frame stays queued after port resets under traffic**
  (test_top_reset_random::port_resets_under_random_traffic, test seed
  404). One frame of 7 cells stayed in the buffer and TX_OK[1] read one
  low. The test passed in the later runs; which change ended it was
  not traced.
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
