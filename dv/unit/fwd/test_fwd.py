"""Directed tests of the commit stage and queues."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from fwd_bench import Bench, dispatch, plain, release, tt
from fwd_fields import P
from fwd_model import Config

CLASS_BE, CLASS_PCF = P["CLASS_BE"], P["CLASS_PCF"]
Q_PCF, Q_RACE, Q_BE = P["QTYPE_PCF"], P["QTYPE_RACE"], P["QTYPE_BE"]
HOSTBIT = 1 << 10


@cocotb.test()
async def test_two_copies_same_cycle(dut):
    """Original and clone of one flow commit in the same cycle and back to
    back: one accept and one duplicate each time."""
    b = Bench(dut, Config(window=16))
    await b.start()
    b.set_cycle(0x100)
    b.commit_batch([tt(0, 10, 5, 10, 0x100, mask=1 << 2, race=1 << 3),
                    tt(8, 11, 5, 10, 0x100, mask=1 << 2, race=1 << 3, kind=1)])
    await b.idle()
    b.event(dispatch(2, 5, 0x100))
    await b.idle()
    b.set_cycle(0x108)
    b.commit_batch([tt(9, 12, 5, 11, 0x108, mask=1 << 2, race=1 << 3, kind=1)])
    await RisingEdge(dut.clk)
    b.commit_batch([tt(1, 13, 5, 11, 0x108, mask=1 << 2, race=1 << 3)])
    await b.idle()
    b.event(dispatch(2, 5, 0x108))
    await b.idle()
    b.check(drained=True)
    accepted = [c for c in b.cev if c[0] == P["CEV_FLOW_ACCEPT"]]
    dups = [c for c in b.cev if c[0] == P["CEV_FLOW_DUP"]]
    assert len(accepted) == 2 and len(dups) == 2


@cocotb.test()
async def test_tt_mask_held(dut):
    """A TT frame is held for every network port of its TT mask and sent
    by each port's dispatch, with no race mask: TT mask {2}, then {2, 3},
    then {2, host}, in periods of one integration cycle."""
    b = Bench(dut, Config(window=16))
    await b.start()
    flow = 6
    for n, (tt_mask, ports) in enumerate([(1 << 2, [2]), ((1 << 2) | (1 << 3), [2, 3]),
                                          ((1 << 2) | HOSTBIT, [2])]):
        cycle = 0x120 + n
        b.set_cycle(cycle)
        b.commit_batch([tt(0, 40 + n, flow, 1 + n, cycle, mask=tt_mask, plog2=0)])
        await b.idle()
        for port in ports:
            b.event(dispatch(port, flow, cycle))
        await b.idle()
    b.check(drained=True)
    launched = [(port, entry["head"]) for port, entry, *_ in b.ttqs]
    assert launched == [(2, 40), (2, 41), (3, 41), (2, 42)], launched
    assert not [c for c in b.cev if c[0] == P["CEV_TT_MISS"]], b.cev
    assert b.refs == [(40, 1), (41, 2), (42, 2)], b.refs


@cocotb.test()
async def test_late_clone_across_wrap(dut):
    """A clone of 65,535 from the previous period arrives after the
    original of 0 in the current period, and is stale."""
    b = Bench(dut, Config(window=4))
    await b.start()
    flow, tt_mask, race = 7, 1 << 2, 1 << 3
    head = 20
    for n, (seq, cyc) in enumerate([(65534, 0x0F0), (65535, 0x0F8), (0, 0x100)]):
        b.set_cycle(cyc)
        b.commit_batch([tt(0, head + n, flow, seq, cyc, mask=tt_mask, race=race)])
        await b.idle()
        b.event(dispatch(2, flow, cyc))
        await b.idle()
    b.commit_batch([tt(8, 30, flow, 65535, 0x0F8, mask=tt_mask, race=race, kind=1)])
    await b.idle()
    b.commit_batch([tt(8, 31, flow, 0, 0x100, mask=tt_mask, race=race, kind=1)])
    await b.idle()
    b.set_cycle(0x108)
    b.commit_batch([tt(0, 32, flow, 1, 0x108, mask=tt_mask, race=race)])
    await b.idle()
    b.event(dispatch(2, flow, 0x108))
    await b.idle()
    b.check(drained=True)
    assert (P["CEV_FLOW_STALE"], flow) in b.cev
    assert (P["CEV_FLOW_DUP"], flow) in b.cev


@cocotb.test()
async def test_stalled_host_and_port(dut):
    """A stalled host and a port whose transmit side is in reset fill only
    their own queues; the other ports keep forwarding, and PCF copies still
    reach the running ports."""
    cfg = Config()
    cfg.qlim[10 * 4 + Q_BE] = 8
    cfg.qlim[10 * 4 + Q_PCF] = 4
    cfg.qlim[4 * 4 + Q_BE] = 6
    b = Bench(dut, cfg)
    await b.start()
    b.stalled = {4, 10}
    head = 100
    for i in range(30):
        b.commit_batch([plain(0, head + i, CLASS_BE, (1 << 1) | (1 << 4) | HOSTBIT)])
    await b.idle()
    for i in range(10):
        b.commit_batch([plain(8, head + 40 + i, CLASS_PCF, (1 << 1) | (1 << 2) | HOSTBIT)])
    await b.idle(40)
    b.check()
    full = [c for c in b.cev if c[0] == P["CEV_QUEUE_FULL"]]
    assert len(full) == 22 + 24 + 6, f"queue full events {len(full)}"
    b.stalled = set()
    await b.idle(200)
    b.check(drained=True)


@cocotb.test()
async def test_pool_reserves(dut):
    """Best-effort copies fill the pool up to the reserves, then PCF and
    race copies still get their reserved entries."""
    cfg = Config(rsv_pcf=20, rsv_race=30)
    b = Bench(dut, cfg)
    await b.start()
    b.stalled = set(range(11))
    allports = (1 << 11) - 1
    for i in range(370):
        b.commit_batch([plain(0, i, CLASS_BE, allports)])
    await b.idle(40)
    assert int(dut.status_pool_free.value) == 50
    for i in range(3):
        b.commit_batch([plain(8, 400 + i, CLASS_PCF, allports)])
    await b.idle()
    b.set_cycle(0x40)
    for i in range(4):
        b.commit_batch([tt(9, 410 + i, 100 + i, 1, 0x40, race=0x3FF & ~(1 << 9))])
    await b.idle(40)
    b.check()
    assert int(dut.status_pool_free.value) == 0
    b.stalled = set()
    for _ in range(4200):
        await RisingEdge(dut.clk)
    await b.idle()
    b.check(drained=True)


@cocotb.test()
async def test_due_from_source_period(dut):
    """A clone delayed into the rest of its source period is due in that
    period and sent by its dispatch; the next frame is due in the next
    period. A copy whose dispatch has been handled is late and leaves the
    window alone."""
    b = Bench(dut, Config(window=16))
    await b.start()
    flow, tt_mask = 9, 1 << 2
    b.set_cycle(0x103)
    b.commit_batch([tt(8, 50, flow, 20, 0x100, mask=tt_mask, kind=1)])
    await b.idle()
    b.event(dispatch(2, flow, 0x100))
    await b.idle()
    b.set_cycle(0x108)
    b.commit_batch([tt(0, 51, flow, 21, 0x108, mask=tt_mask)])
    await b.idle()
    b.event(dispatch(2, flow, 0x108))
    await b.idle()
    b.set_cycle(0x10A)
    b.commit_batch([tt(0, 52, flow, 22, 0x108, mask=tt_mask)])
    await b.idle()
    b.commit_batch([tt(8, 53, flow, 22, 0x0F8, mask=tt_mask, kind=1)])
    await b.idle()
    b.set_cycle(0x110)
    b.commit_batch([tt(8, 54, flow, 22, 0x110, mask=tt_mask, kind=1)])
    await b.idle()
    b.event(dispatch(2, flow, 0x110))
    await b.idle()
    b.check(drained=True)
    assert [c for c in b.cev if c[0] == P["CEV_TT_MISS"]] == []
    assert b.cev.count((P["CEV_FLOW_LATE"], flow)) == 2
    assert b.cev.count((P["CEV_FLOW_ACCEPT"], flow)) == 3


@cocotb.test()
async def test_end_system_order(dut):
    """An end-system port without hold whose race queue was full keeps the
    older frame for its dispatch, and no newer frame is raced past it while
    the older one is pending or its launch may still lie ahead."""
    es = 4
    cfg = Config(window=16, es=1 << es, hold=0)
    cfg.qlim[es * 4 + Q_RACE] = 0
    b = Bench(dut, cfg)
    await b.start()
    flow, tt_mask = 11, (1 << es) | (1 << 2)
    args = dict(mask=tt_mask, race=1 << 2, lag=1, kind=1)
    b.set_cycle(0x100)
    b.commit_batch([tt(8, 60, flow, 1, 0x100, **args)])
    await b.idle()
    b.set_qlim(es * 4 + Q_RACE, 100)
    b.set_cycle(0x108)
    b.commit_batch([tt(8, 61, flow, 2, 0x108, **args)])
    await b.idle()
    for port in (2, es):
        b.event(dispatch(port, flow, 0x108))
    await b.idle()
    b.set_cycle(0x110)
    for port in (2, es):
        b.event(dispatch(port, flow, 0x110))
    await b.idle()
    # the launch of 61 on the end-system port may still lie ahead
    b.commit_batch([tt(8, 62, flow, 3, 0x110, **args)])
    await b.idle()
    b.set_cycle(0x118)
    for port in (2, es):
        b.event(dispatch(port, flow, 0x118))
    await b.idle(300)
    # past the launch of 62, the next frame races again
    b.commit_batch([tt(8, 63, flow, 4, 0x118, **args)])
    await b.idle()
    b.set_cycle(0x120)
    for port in (2, es):
        b.event(dispatch(port, flow, 0x120))
    await b.idle()
    b.check(drained=True)
    launched = [(t[0], t[1]["head"]) for t in b.ttqs]
    assert launched == [(2, 60), (es, 60), (2, 61), (es, 61), (2, 62), (es, 62), (2, 63)], launched


@cocotb.test()
async def test_end_system_backlog(dut):
    """The race queue of an end-system port without hold stays backed up
    for more than a period: frame 1 waits in it while frame 2's race copy
    is refused. Frame 2 must not leave that port ahead of frame 1, so its
    dispatch there sends nothing and returns its reference; once the queue
    has drained, frame 3 is held and sent by its dispatch."""
    es = 4
    race_queue = es * 4 + Q_RACE
    cfg = Config(window=16, es=1 << es, hold=0)
    cfg.qlim[race_queue] = 1
    b = Bench(dut, cfg)
    await b.start()
    b.stalled = {es}
    flow = 19
    args = dict(mask=(1 << es) | (1 << 2), plog2=3)
    for n, cycle in enumerate((0x100, 0x108)):
        b.set_cycle(cycle)
        b.commit_batch([tt(0, 120 + n, flow, n + 1, cycle, **args)])
        await b.idle()
        for port in (2, es):
            b.event(dispatch(port, flow, cycle))
        await b.idle()
    b.stalled = set()
    await b.idle()
    b.set_qlim(race_queue, 0)
    b.set_cycle(0x110)
    b.commit_batch([tt(0, 122, flow, 3, 0x110, **args)])
    await b.idle()
    for port in (2, es):
        b.event(dispatch(port, flow, 0x110))
    await b.idle()
    b.check(drained=True)
    left = [(t, h) for t, q, h in b.pops if q == race_queue]
    left += [(t, e["head"]) for t, (port, e, _, _) in zip(b.launch_request_times, b.ttqs) if port == es]
    left.sort()
    heads = [h for _, h in left if h in (120, 121, 122)]
    assert heads == sorted(heads) and len(set(heads)) == len(heads), left
    assert heads == [120, 122], left
    assert b.rels == [(121, 1)], b.rels


@cocotb.test()
async def test_release_then_dispatch(dut):
    """A release serves an end-system port with hold, so the dispatch of the
    same period counts no miss; with no frame the release counts nothing
    and the dispatch a miss."""
    es = 5
    b = Bench(dut, Config(window=16, es=1 << es, hold=1 << es))
    await b.start()
    flow = 12
    b.set_cycle(0x200)
    b.commit_batch([tt(0, 70, flow, 1, 0x200, mask=1 << es, plog2=2)])
    await b.idle()
    b.event(release(es, flow, 0x200))
    await RisingEdge(dut.clk)
    b.event(dispatch(es, flow, 0x200))
    await b.idle()
    b.set_cycle(0x204)
    b.event(release(es, flow, 0x204))
    b.event(dispatch(es, flow, 0x204))
    await b.idle()
    b.check(drained=True)
    assert [c for c in b.cev if c[0] == P["CEV_TT_MISS"]] == [(P["CEV_TT_MISS"], es)]
    assert b.ttqs[0][3] == 1


@cocotb.test()
async def test_held_source_port(dut):
    """Held frames keep the port they came in on: launch requests from
    both slots of a flow, from a release and from a dispatch, carry the
    frame's source port, also after a table write of the flow."""
    es = 5
    b = Bench(dut, Config(window=16, es=1 << es, hold=1 << es))
    await b.start()
    flow = 17
    tt_mask = (1 << 2) | (1 << es)
    b.set_cycle(0x300)
    b.commit_batch([tt(9, 110, flow, 1, 0x300, mask=tt_mask, plog2=2, kind=1),
                    tt(10, 111, 18, 1, 0x300, mask=1 << 3, plog2=2)])
    await b.idle()
    b.set_cycle(0x302)
    b.commit_batch([tt(6, 112, flow, 2, 0x300, mask=tt_mask, plog2=2, lag=1)])
    await b.idle()
    status, _ = await b.table(P["TBL_OP_WRITE"], flow,
                              2 | 1 << P["FS_SYNC_BIT"] | 2 << P["FS_PLOG2_LSB"])
    assert status == P["TBL_OK"]
    b.event(release(es, flow, 0x300))
    b.event(dispatch(2, flow, 0x300))
    b.event(dispatch(3, 18, 0x300))
    await b.idle()
    b.set_cycle(0x304)
    for port in (es, 2):
        b.event(dispatch(port, flow, 0x304))
    await b.idle()
    b.check(drained=True)
    got = [(t[0], t[1]["head"], t[1]["src"]) for t in b.ttqs]
    assert got == [(es, 110, 9), (2, 110, 9), (3, 111, 10), (es, 112, 6), (2, 112, 6)], got


@cocotb.test()
async def test_lag_one_period(dut):
    """With a lag of one period the frame is due in the next period: the
    dispatch of its own period misses and the next one sends it."""
    b = Bench(dut, Config(window=16))
    await b.start()
    flow = 13
    b.set_cycle(0x201)
    b.commit_batch([tt(0, 80, flow, 5, 0x200, mask=1 << 2, plog2=2, lag=1)])
    await b.idle()
    b.event(dispatch(2, flow, 0x200))
    await b.idle()
    b.set_cycle(0x204)
    b.event(dispatch(2, flow, 0x204))
    await b.idle()
    b.check(drained=True)
    assert len(b.ttqs) == 1


@cocotb.test()
async def test_overdue_and_resync(dut):
    """A frame whose due period passes with ports pending is freed by the
    sweep and counted; idle cycles resynchronize the window."""
    b = Bench(dut, Config(window=4, resync=2))
    await b.start()
    flow = 14
    b.set_cycle(0x300)
    b.commit_batch([tt(0, 90, flow, 100, 0x300, mask=(1 << 2) | (1 << 3), plog2=2)])
    await b.idle()
    b.event(dispatch(2, flow, 0x300))
    await b.idle()
    await b.sweep(0x304)
    await b.sweep(0x305)
    b.set_cycle(0x308)
    b.commit_batch([tt(0, 91, flow, 7, 0x308, mask=1 << 2, plog2=2)])
    await b.idle()
    b.event(dispatch(2, flow, 0x308))
    await b.idle()
    b.check(drained=True)
    assert b.rels == [(90, 1)]
    status, word = await b.table(P["TBL_OP_READ"], flow)
    assert status == P["TBL_OK"]
    assert word & 0xFFFF == 7 and (word >> P["FS_SYNC_BIT"]) & 1 == 1


@cocotb.test()
async def test_overdue_at_commit(dut):
    """A commit that needs the slot of a frame whose due period has passed
    frees it and returns the references of its pending ports."""
    b = Bench(dut, Config(window=4))
    await b.start()
    flow = 16
    b.set_cycle(0x300)
    b.commit_batch([tt(0, 92, flow, 1, 0x300, mask=(1 << 2) | (1 << 3), plog2=2)])
    await b.idle()
    b.event(dispatch(2, flow, 0x300))
    await b.idle()
    b.set_cycle(0x304)
    b.commit_batch([tt(0, 93, flow, 2, 0x304, mask=(1 << 2) | (1 << 3), plog2=2)])
    await b.idle()
    b.event(dispatch(2, flow, 0x304))
    b.event(dispatch(3, flow, 0x304))
    await b.idle()
    b.check(drained=True)
    assert b.rels == [(92, 1)]
    assert (P["CEV_FLOW_OVERDUE"], flow) in b.cev


async def _cycles_until(dut, start, done):
    """Cycles from the first cycle in which start() holds to the first
    later cycle in which done() holds, both sampled in the read-only phase."""
    t0 = None
    n = 0
    for _ in range(1000):
        await FallingEdge(dut.clk)
        await ReadOnly()
        n += 1
        if t0 is None and start():
            t0 = n
        elif t0 is not None and done():
            return n - t0
    raise AssertionError("latency not measured")


@cocotb.test()
async def test_latency(dut):
    """A race copy reaches an empty queue's head seven cycles after its
    commit request is taken, and a launch request leaves four cycles after
    its event is taken."""
    b = Bench(dut, Config(window=16))
    await b.start()
    b.stalled = {3}
    b.set_cycle(0x40)
    await b.idle()
    race_queue = 3 * 4 + Q_RACE
    watch = cocotb.start_soon(_cycles_until(
        dut, lambda: dut.commit_request_ready.value == 1, lambda: int(dut.queue_nonempty.value) >> race_queue & 1))
    b.commit_batch([tt(0, 5, 20, 1, 0x40, mask=1 << 2, race=1 << 3)])
    race_latency = await watch
    await b.idle()
    watch = cocotb.start_soon(_cycles_until(
        dut, lambda: dut.schedule_event_ready.value == 1, lambda: dut.launch_request_valid.value == 1))
    b.event(dispatch(2, 20, 0x40))
    launch_latency = await watch
    await b.idle()
    b.stalled = set()
    await b.idle()
    b.check(drained=True)
    assert race_latency == 7, race_latency
    assert launch_latency == 4, launch_latency


@cocotb.test()
async def test_queue_stress(dut):
    """Best-effort and PCF copies to three ports while egress pops at
    random, so appends meet head refills of the same queue; queue order and
    contents are checked at every pop."""
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    b = Bench(dut, Config())
    await b.start()
    fixes = [0]
    stop = [False]

    async def egress():
        while not stop[0]:
            await RisingEdge(dut.clk)
            b.stalled = {p for p in range(11) if rng.random() < 0.6}
            if dut.u_fwd.u_qm.refill_use_fixed.value == 1:
                fixes[0] += 1
        b.stalled = set()

    cocotb.start_soon(egress())
    head = 1
    for _ in range(400):
        if fixes[0] >= 3:
            break
        batch = []
        for port in rng.sample((0, 8, 9), rng.randint(1, 3)):
            cls = rng.choice((CLASS_BE, CLASS_PCF))
            batch.append(plain(port, head, cls, rng.choice((0x2, 0x6, 0xE, 0x8)),
                               length=rng.choice((60, 130))))
            head += 1
        b.commit_batch(batch)
        for _ in range(rng.randint(0, 4)):
            await RisingEdge(dut.clk)
    stop[0] = True
    await b.idle(50)
    b.check(drained=True)
    dut._log.info("appends that met a refill of the same one-entry list: %d", fixes[0])
    assert fixes[0] > 0


@cocotb.test()
async def test_command_backlog(dut):
    """Multicast commits to every port while egress pops nothing, so the
    appends fall behind and the command FIFOs fill; commits then wait for
    room, and every copy is still queued once and in order."""
    b = Bench(dut, Config())
    await b.start()
    b.stalled = set(range(11))
    for i in range(40):
        b.commit_batch([plain(i % 3, 300 + i, CLASS_BE, (1 << 11) - 1)])
    await b.idle(100)
    b.check()
    b.stalled = set()
    await b.idle(200)
    b.check(drained=True)


@cocotb.test()
async def test_table_write_resync(dut):
    """A table write clears the window's synchronization, so the next copy
    is accepted whatever its number."""
    b = Bench(dut, Config(window=4))
    await b.start()
    flow = 15
    b.set_cycle(0x10)
    b.commit_batch([tt(0, 95, flow, 1000, 0x10, race=1 << 3)])
    await b.idle()
    status, word = await b.table(P["TBL_OP_WRITE"], flow, 0)
    assert status == P["TBL_OK"]
    b.model.flow(flow).sync = False
    b.model.flow(flow).seq = 0
    b.commit_batch([tt(0, 96, flow, 5, 0x10, race=1 << 3)])
    await b.idle()
    status, _ = await b.table(P["TBL_OP_DELETE"], flow)
    assert status == P["TBL_ERROR"]
    b.check(drained=True)


async def _toggle_ready(b, rng, cycles_stop):
    while not cycles_stop[0]:
        await RisingEdge(b.dut.clk)
        b.reference_ready = int(rng.random() < 0.75)
        b.rel_ready = int(rng.random() < 0.75)
        b.launch_request_ready = int(rng.random() < 0.75)
    b.reference_ready = b.rel_ready = b.launch_request_ready = 1


@cocotb.test()
async def test_random_traffic(dut):
    """Mixed TT, PCF, RC and BE traffic over several periods with duplicate,
    stale and late copies, stalled ports, reserves and random backpressure
    on references, releases and launch requests."""
    rng = random.Random(cocotb.RANDOM_SEED)
    cfg = Config(window=8, es=(1 << 4) | (1 << 5), hold=1 << 5, rsv_pcf=16, rsv_race=16)
    cfg.qlim[6 * 4 + Q_BE] = 10
    cfg.qlim[10 * 4 + Q_BE] = 6
    cfg.qlim[3 * 4 + Q_RACE] = 4
    cfg.qlim[4 * 4 + Q_RACE] = 2
    b = Bench(dut, cfg)
    await b.start()
    b.stalled = {6, 10}
    stop = [False]
    cocotb.start_soon(_toggle_ready(b, rng, stop))

    flows = {}
    for f in range(200, 212):
        tt_mask = 0
        for p in (2, 3, 4, 5):
            if rng.random() < 0.5:
                tt_mask |= 1 << p
        race = sum(1 << p for p in (2, 3) if rng.random() < 0.6)
        host = HOSTBIT if rng.random() < 0.2 else 0
        flows[f] = dict(tt_mask=tt_mask | host, race=race, lag=rng.randint(0, 1),
                        seq=rng.randint(0, 65535))
    head = [1]

    def new_head():
        head[0] += 1
        return head[0]

    base = 0x400
    periods = 12
    for i in range(periods):
        cycle = base + 4 * i
        b.set_cycle(cycle)
        commits = []
        for f, fl in flows.items():
            fl["seq"] = (fl["seq"] + 1) % 65536
            tag = cycle if rng.random() < 0.9 else cycle - 4
            args = dict(mask=fl["tt_mask"], race=fl["race"], plog2=2, lag=fl["lag"])
            if rng.random() < 0.9:
                commits.append(tt(rng.choice((0, 1)), new_head(), f, fl["seq"], tag, **args))
            if rng.random() < 0.8:
                commits.append(tt(rng.choice((8, 9)), new_head(), f, fl["seq"], tag, kind=1, **args))
            if rng.random() < 0.1:
                commits.append(tt(rng.choice((8, 9)), new_head(), f, (fl["seq"] - 1) % 65536,
                                  cycle - 4, kind=1, **args))
        for _ in range(15):
            cls = rng.choice((P["CLASS_BE"], P["CLASS_RC"], P["CLASS_PCF"]))
            mask = rng.randint(1, (1 << 11) - 1)
            commits.append(plain(rng.randint(0, 10), new_head(), cls, mask,
                                 length=rng.choice((60, 64, 200, 1000, 1532))))
        rng.shuffle(commits)
        events = []
        for f, fl in flows.items():
            for p in (2, 3, 4, 5):
                if fl["tt_mask"] >> p & 1:
                    if p == 5:
                        events.append(release(p, f, cycle))
                    events.append(dispatch(p, f, cycle))
        early = [e for e in events if rng.random() < 0.2]
        for e in early:
            b.event(e)
        while commits:
            n = rng.randint(1, 4)
            b.commit_batch(commits[:n])
            commits = commits[n:]
            for _ in range(rng.randint(0, 3)):
                await RisingEdge(dut.clk)
        await b.idle()
        for e in events:
            if e not in early:
                b.event(e)
        await b.idle()
        if i % 4 == 3:
            await b.sweep(cycle + 1)
    stop[0] = True
    b.stalled = set()
    # each visit frees at most one slot of a flow, so two passes
    await b.sweep(base + 4 * (periods + 2))
    await b.sweep(base + 4 * (periods + 3))
    await b.idle(100)
    b.check(drained=True)
    seen = Counter(code for code, _ in b.cev)
    dut._log.info("counter events by code %s, launches %d, releases %d", dict(seen), len(b.ttqs),
                  len(b.rels))
    for code in ("CEV_FLOW_ACCEPT", "CEV_FLOW_DUP", "CEV_QUEUE_FULL", "CEV_TT_MISS"):
        assert seen[P[code]] > 0, f"no {code} seen"



async def _be_load(b, ports, mask, cycles, first_head):
    """One best-effort commit per port in every cycle, for the given number
    of cycles."""
    head = first_head
    for _ in range(cycles):
        b.commit_batch([plain(p, head + n, CLASS_BE, mask) for n, p in enumerate(ports)])
        head += len(ports)
        await RisingEdge(b.dut.clk)


@cocotb.test()
async def test_sweep_before_event(dut):
    """Dispatches issued in the last lead time of a period behind full
    commit load start before the pulse that ends the period. The sweep
    steps after the pulse then find their slots served, so every frame is
    sent once and nothing is counted missed or overdue. The second period
    ends while the previous pass is still running."""
    lead = 128
    b = Bench(dut, Config(window=16))
    await b.start()
    sweep_pointer = dut.u_fwd.u_rfilt.u_issue.sweep_pointer
    tt_mask = (1 << 2) | (1 << 3)
    flows = (0, 1, 2, 1000, 1023)
    cycle = 0x500
    head = 200
    load_head = 1000
    b.set_cycle(cycle, pulse=True)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    b.model.sweep(cycle)
    for rnd in range(2):
        b.commit_batch([tt(n % 2, head + n, f, rnd + 1, cycle, mask=tt_mask, plog2=0)
                        for n, f in enumerate(flows)])
        head += len(flows)
        await b.idle()
        # first period: the pass has ended; second: it is near its end
        if rnd == 0:
            for _ in range(1100):
                await RisingEdge(dut.clk)
        else:
            while int(sweep_pointer.value) < 700:
                await RisingEdge(dut.clk)
        load = cocotb.start_soon(_be_load(b, (0, 8), 1 << 6, lead + 40, load_head))
        load_head += 2 * (lead + 40)
        for f in flows:
            for port in (2, 3):
                b.event(dispatch(port, f, cycle))
        for _ in range(lead):
            await RisingEdge(dut.clk)
        assert not b.sev, f"{len(b.sev)} events of period {cycle:#x} not taken before its end"
        pointer_at_pulse = int(sweep_pointer.value)
        cycle += 1
        b.set_cycle(cycle, pulse=True)
        while any(s[1] == "event" for s in b.scheduled):
            await RisingEdge(dut.clk)
        b.model.sweep(cycle)
        await load
        await b.idle()
        dut._log.info("period %#x ended with the sweep at flow %d", cycle - 1, pointer_at_pulse)
        if rnd == 1:
            assert pointer_at_pulse < 1000, "the running pass had passed the held flows"
    for _ in range(2200):
        await RisingEdge(dut.clk)
    await b.idle()
    b.check(drained=True)
    assert len(b.ttqs) == 2 * 2 * len(flows), len(b.ttqs)
    assert [c for c in b.cev if c[0] in (P["CEV_TT_MISS"], P["CEV_FLOW_OVERDUE"])] == []
    assert b.rels == []


@cocotb.test()
async def test_race_before_next_dispatch(dut):
    """Frames of a flow with a lag of one period on an end-system port
    without hold, in periods of the shortest integration cycle, with race
    copies of other flows and best-effort frames loading the port and a race
    queue that refuses some copies. Every race entry of the flow is at its
    queue head before the flow's next dispatch on the port, and the frames
    leave the port once each and in sequence order."""
    es = 4
    race_queue = es * 4 + Q_RACE
    # 4,096 ns at 360 MHz, and the schedule lead
    period = 1474
    lead = 128
    cfg = Config(window=16, es=1 << es, hold=0)
    cfg.qlim[race_queue] = 3
    b = Bench(dut, cfg)
    await b.start()
    b.watch = {race_queue}
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    flow, others = 40, (41, 42, 43)
    args = dict(mask=(1 << es) | (1 << 2), plog2=0, lag=1, kind=1)
    late = [False, True, False, True, True, False, True, False, False]
    busy = [0, 3, 0, 2, 3, 1, 0, 3, 2]
    lengths = {}
    commits = {}                 # head of the flow's frame -> (cycle taken, seq)
    dispatches = []              # cycles the flow's dispatches on the port were issued
    due = {}                     # period -> flows with a frame due
    head = [100]

    def new_head(length):
        head[0] += 1
        lengths[head[0]] = length
        return head[0]

    async def egress():
        # a 1G port is busy for the frame's wire time after each pop
        seen = 0
        while not stop[0]:
            await RisingEdge(dut.clk)
            for t, q, h in b.pops[seen:]:
                if q // 4 == es:
                    b.stalled.add(es)
                    free_at = t + (lengths[h] + 20) * 8 * 36 // 100
                    cocotb.start_soon(unstall(free_at))
            seen = len(b.pops)

    async def unstall(at):
        while b.now < at and not stop[0]:
            await RisingEdge(dut.clk)
        b.stalled.discard(es)

    async def best_effort():
        # about 70% of the port's line rate
        while not stop[1]:
            length = rng.choice((60, 120, 300))
            b.commit_batch([plain(1, new_head(length), CLASS_BE, (1 << es) | (1 << 6),
                                  length=length)])
            for _ in range(rng.randint(300, 700)):
                await RisingEdge(dut.clk)

    stop = [False, False]
    cocotb.start_soon(egress())
    cocotb.start_soon(best_effort())
    base = 0x600
    for i, (is_late, n_busy) in enumerate(zip(late, busy)):
        cycle = base + i
        b.set_cycle(cycle)
        start = b.now
        for offset in range(period):
            if offset == 10:
                for f in others[:n_busy]:
                    b.commit_batch([tt(9, new_head(60), f, i + 1, cycle, **args)])
                    due.setdefault(cycle + 1, []).append(f)
            if offset == (1420 if is_late else 20):
                h = new_head(60)
                b.commit_batch([tt(8, h, flow, i + 1, cycle, **args)])
                commits[h] = (b.now, i + 1)
                due.setdefault(cycle + 1, []).append(flow)
            if offset == period - lead - 200:
                for f in due.get(cycle, []):
                    for port in (2, es):
                        b.event(dispatch(port, f, cycle, launch=0x1000 + i))
                        if f == flow and port == es:
                            dispatches.append(b.now)
            await RisingEdge(dut.clk)
        assert b.now - start >= period
    stop[1] = True
    cycle = base + len(late)
    b.set_cycle(cycle)
    for f in due.get(cycle, []):
        for port in (2, es):
            b.event(dispatch(port, f, cycle, launch=0x1000 + len(late)))
    await b.idle(1000)
    stop[0] = True
    await b.idle(50)
    b.check(drained=True)

    # the flow's frames on the end-system port: race pops and launch requests
    left = []
    for t, q, h in b.pops:
        if q == race_queue and h in commits:
            left.append((t, commits[h][1], "race"))
    for t, (port, entry, _, _) in zip(b.launch_request_times, b.ttqs):
        if port == es and entry["head"] in commits:
            left.append((t, commits[entry["head"]][1], "dispatch"))
    left.sort()
    dut._log.info("frames on the end-system port: %s", left)
    assert [s for _, s, _ in left] == list(range(1, len(late) + 1)), left
    raced = [s for _, s, how in left if how == "race"]
    assert raced and len(raced) < len(late), "the race queue never refused or never admitted"
    for h, (taken, seq) in commits.items():
        if seq not in raced:
            continue
        at_head = b.head_seen[(race_queue, h)]
        later = [t for t in dispatches if t > taken]
        assert not later or at_head < later[0], (
            f"race entry of {seq} reached the head at {at_head}, next dispatch at {later[0]}")


@cocotb.test()
async def test_sync_capture_and_host_room(dut):
    """While the synchronization unit is enabled, a PCF from a network port
    is captured with its fields and keeps only its host copy; a host PCF copy
    is refused as a full queue while the host port has no room for its
    receive time, and each admitted one pushes that time."""
    cfg = Config(sync_en=True)
    b = Bench(dut, cfg)
    await b.start()
    reason_pcf = P["HOST_REASON_PCF"]
    allnet = (1 << 10) - 1

    def pcf(port, head, mask, n, length=60, vlan=False):
        r = plain(port, head, CLASS_PCF, mask, length=length)
        r.reason = reason_pcf if mask & HOSTBIT else 0
        r.vlan = vlan
        r.ts = 0x1234_5678_9ABC_0000 + n * 0x1_0001
        r.pcf_type, r.pcf_sender, r.pcf_icycle = 3, n % 16, 0x8000_0000 + n
        r.pcf_membership, r.pcf_priority, r.pcf_domain = 1 << (n % 16), 5, 7
        r.pcf_tc = (0x7FF << 16) + n
        return r

    # captured: network ports, with and without a host copy
    b.commit_batch([pcf(0, 10, allnet | HOSTBIT, 1), pcf(3, 11, allnet, 2),
                    pcf(9, 12, 0x3 | HOSTBIT, 3, vlan=True), pcf(8, 13, HOSTBIT, 4, length=64)])
    await b.idle()
    b.check()
    assert len(b.caps) == 4 and len(b.pushes) == 3

    # a dropped commit and a host PCF are not captured; other classes pass
    r = pcf(1, 14, allnet | HOSTBIT, 5)
    r.drop = True
    b.commit_batch([r, pcf(10, 15, 0x3, 6), plain(2, 16, CLASS_BE, 0x30)])
    await b.idle()
    b.check()

    # no room in the host port: the host copy is refused and counted
    cfg.host_pcf_room = False
    b._drive_cfg()
    await b.idle(4)
    b.commit_batch([pcf(4, 17, allnet | HOSTBIT, 7)])
    await b.idle()
    b.check()
    assert (P["CEV_QUEUE_FULL"], 10 * 4 + Q_PCF) in b.cev

    # disabled: the PCF goes to its whole mask and nothing is captured
    cfg.sync_en = False
    cfg.host_pcf_room = True
    b._drive_cfg()
    await b.idle(4)
    b.commit_batch([pcf(5, 18, 0x0F | HOSTBIT, 8)])
    await b.idle()
    b.check()
    assert len(b.caps) == 5 and len(b.pushes) == 4
    for _ in range(200):
        await RisingEdge(dut.clk)
    await b.idle()
    b.check(drained=True)


@cocotb.test()
async def test_flow_length_and_flowless_tt(dut):
    """A frame of a flow longer than its non-zero maximum is dropped with a
    reference count of zero and counted FLOW_MAXLEN, whatever its class. A
    TT frame without a flow gets only its race and host copies and leaves no
    flow state."""
    b = Bench(dut, Config(window=4))
    await b.start()
    b.set_cycle(0x200)
    rc_flow, tt_flow = 40, 41
    too_long = plain(1, 200, P["CLASS_RC"], 0x0F0, length=300, flow=rc_flow)
    too_long.max_len = 299
    at_limit = plain(1, 201, P["CLASS_RC"], 0x0F0, length=299, flow=rc_flow)
    at_limit.max_len = 299
    no_limit = plain(2, 202, CLASS_BE, 0x003, length=1500, flow=rc_flow)
    b.commit_batch([too_long, at_limit, no_limit])
    await b.idle()
    long_tt = tt(0, 203, tt_flow, 10, 0x200, mask=1 << 2, race=1 << 3, length=200)
    long_tt.max_len = 100
    b.commit_batch([long_tt])
    await b.idle()
    flowless = tt(8, 204, tt_flow, 11, 0x200, mask=(1 << 2) | HOSTBIT,
                  race=(1 << 3) | (1 << 5))
    flowless.flow_valid = False
    b.commit_batch([flowless])
    await b.idle()
    status, word = await b.table(P["TBL_OP_READ"], tt_flow)
    assert status == P["TBL_OK"] and word == 0, f"flow state {word:#x}"
    b.event(dispatch(2, tt_flow, 0x200))
    await b.idle()
    b.check(drained=True)
    assert b.cev.count((P["CEV_FLOW_MAXLEN"], rc_flow)) == 1
    assert b.cev.count((P["CEV_FLOW_MAXLEN"], tt_flow)) == 1
    assert (200, 0) in b.refs and (203, 0) in b.refs
    assert (204, 3) in b.refs
    assert (P["CEV_TT_MISS"], 2) in b.cev


@cocotb.test()
async def test_free_list_reuse(dut):
    """Two backlogs of 2,500 and 1,800 copies pass through the pool while
    egress is stalled, so once the first 4,096 entries have been handed out
    the rest come back from the free list."""
    b = Bench(dut, Config())
    await b.start()
    allnet = (1 << 10) - 1
    head = 1000
    for commits in (250, 180):
        b.stalled = set(range(11))
        for i in range(commits):
            b.commit_batch([plain(i % 10, head, CLASS_BE, allnet)])
            head += 1
        await b.idle(40)
        b.check()
        b.stalled = set()
        await b.idle(40)
        b.check(drained=True)
    assert len(b.pops) == 4300


@cocotb.test()
async def test_idle_count_saturates(dut):
    """FS_IDLE counts sweep passes up to 255 and stays there; with
    cfg_seq_resync at zero the window keeps its synchronization, so the same
    number is still a duplicate."""
    b = Bench(dut, Config(window=4, resync=0))
    await b.start()
    flow = 42
    b.set_cycle(0x20)
    b.commit_batch([tt(0, 210, flow, 500, 0x20, race=1 << 3)])
    await b.idle()
    status, word = await b.table(P["TBL_OP_READ"], flow)
    assert status == P["TBL_OK"]
    assert (word >> P["FS_IDLE_LSB"]) & 0xFF == 0
    word = (word & ~(0xFF << P["FS_IDLE_LSB"])) | (254 << P["FS_IDLE_LSB"])
    status, _ = await b.table(P["TBL_OP_WRITE"], flow, word & ((1 << P["FS_SEQ_PART_W"]) - 1))
    assert status == P["TBL_OK"]
    b.model.flow(flow).idle = 254
    for n, cycle in enumerate((0x21, 0x22)):
        await b.sweep(cycle)
        status, word = await b.table(P["TBL_OP_READ"], flow)
        assert status == P["TBL_OK"]
        idle = (word >> P["FS_IDLE_LSB"]) & 0xFF
        assert idle == 255, f"FS_IDLE {idle} after {n + 1} passes from 254"
        assert (word >> P["FS_SYNC_BIT"]) & 1 == 1 and word & 0xFFFF == 500
    b.commit_batch([tt(0, 211, flow, 500, 0x20, race=1 << 3)])
    await b.idle()
    b.check(drained=True)
    assert b.cev.count((P["CEV_FLOW_DUP"], flow)) == 1


@cocotb.test()
async def test_untagged_tt_leaves_window(dut):
    """A TT frame of a flow without a redundancy tag is accepted without
    touching the sequence window, is due in the current period and is held
    for its dispatch."""
    b = Bench(dut, Config(window=4))
    await b.start()
    flow = 43
    b.set_cycle(0x40)
    b.commit_batch([tt(0, 220, flow, 900, 0x40, mask=1 << 2, race=1 << 3)])
    await b.idle()
    b.event(dispatch(2, flow, 0x40))
    await b.idle()
    b.set_cycle(0x48)
    b.commit_batch([tt(1, 221, flow, 0, 0, mask=1 << 2, race=1 << 3, rtag=False)])
    await b.idle()
    b.event(dispatch(2, flow, 0x48))
    await b.idle()
    b.check(drained=True)
    assert b.cev.count((P["CEV_FLOW_ACCEPT"], flow)) == 2
    status, word = await b.table(P["TBL_OP_READ"], flow)
    assert status == P["TBL_OK"] and word & 0xFFFF == 900


@cocotb.test()
async def test_event_waits_for_room(dut):
    """While egress takes no launch request, the event queue fills with
    dispatches and the next event waits for room far past its four cycles
    of priority. Once egress takes requests again every event is handled
    in order, and nothing is lost or sent twice."""
    b = Bench(dut, Config(window=4))
    await b.start()
    b.set_cycle(0x60)
    flows = range(50, 60)
    for n, flow in enumerate(flows):
        b.commit_batch([tt(n % 3, 250 + n, flow, 1, 0x60, mask=1 << 2)])
    await b.idle()
    b.launch_request_ready = 0
    for flow in flows:
        b.event(dispatch(2, flow, 0x60, launch=0x1000 + flow))
    for _ in range(80):
        await RisingEdge(dut.clk)
    assert b.sev, "every event was taken while no launch request could leave"
    b.launch_request_ready = 1
    await b.idle()
    b.check(drained=True)
    assert [launch for _, _, launch, _ in b.ttqs] == [0x1000 + flow for flow in flows]


@cocotb.test()
async def test_queue_full_burst(dut):
    """The worst storm of refusals: minimum-size frames to all eleven ports
    from every port into full queues. First every network port commits at
    its minimum frame time (one frame every 24 cycles on a 10G port, every
    242 on a 1G port, 1.27 refusals a cycle), then all eleven ports commit
    back to back (11 refusals a cycle). Every refused copy must be counted
    in QUEUE_FULL of its own queue, and nothing may go to counter_event_lost."""
    cfg = Config()
    for queue in range(11 * 4):
        if queue % 4 != P["QTYPE_RACE"]:
            cfg.qlim[queue] = 0
    b = Bench(dut, cfg)
    await b.start()
    lost = 0

    async def count_lost():
        nonlocal lost
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            lost += int(dut.counter_event_lost.value)

    cocotb.start_soon(count_lost())
    classes = (CLASS_BE, P["CLASS_RC"], CLASS_PCF)
    everyone = (1 << 11) - 1
    frames = 0

    def frame(port):
        nonlocal frames
        frames += 1
        return plain(port, 100 + frames % 1500, classes[frames % 3], everyone)

    # line rate, one frame per port and minimum frame time
    cycles = 3000
    for cycle in range(cycles):
        for port in range(10):
            gap = 24 if port >= 8 else 242
            if cycle % gap == (port * 7) % gap:
                b.commit_batch([frame(port)])
        await RisingEdge(dut.clk)
    storm_frames = frames
    await b.idle(200)

    # every port at once, faster than any port can send
    for _ in range(40):
        b.commit_batch([frame(port) for port in range(11)])
    await b.idle(600)

    full = P["CEV_QUEUE_FULL"]
    seen = Counter(index for code, index in b.cev if code == full)
    wanted = Counter(index for code, index in b.model.cev if code == full)
    dut._log.info("%d frames at line rate in %d cycles, %.2f refusals a cycle; %d refusals in "
                  "all, %d QUEUE_FULL events, %d reported lost", storm_frames, cycles,
                  storm_frames * 11 / cycles, sum(wanted.values()), b.queue_full_events, lost)
    assert sum(wanted.values()) == frames * 11
    assert lost == 0, f"{lost} refusals reported on counter_event_lost"
    assert seen == wanted, (f"QUEUE_FULL by queue differs: extra {seen - wanted}, "
                            f"missing {wanted - seen}")
    b.check(drained=True)
