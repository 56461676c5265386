"""Buffer manager tests: references, quotas, reserves, arbiter, random traffic."""

import random

import cocotb
from cocotb.triggers import Lock, ReadOnly, RisingEdge

from bm_model import CELLS, CLASS_BE, CLASS_PCF, CLASS_RC, CLASS_TT, PRE, OK, DENY, WAIT
from bm_tb import BmTb, IngressAgent, TIER_NONE, TIER_LAST, TIER_URGENT, ACC_STEP


async def spares(tb, ports=range(11)):
    agents = [IngressAgent(tb, p) for p in ports]
    for a in agents:
        await a.refill()
    return agents


async def fill_class(agent, cls, frames):
    """Frames of up to 24 cells in cls until a step is refused; the first
    frame is already started and charged."""
    while True:
        got = OK
        while len(agent.chain) < 24:
            got = await agent.step()
            if got != OK:
                break
        frames.append((agent.port, agent.aclass, list(agent.chain)))
        agent.chain = []
        if got != OK:
            return got
        await agent.start()
        got = await agent.charge(cls)
        if got != OK:
            await agent.free()
            return got


async def commit_frame(agent, cls, cells):
    """Takes `cells` cells, charged to cls after the first one."""
    await agent.start()
    assert await agent.charge(cls) == OK
    while len(agent.chain) < cells:
        assert await agent.step() == OK
    return list(agent.chain)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_refcount_multicast_clone(dut):
    tb = BmTb(dut)
    await tb.start()
    agents = await spares(tb)
    await tb.settle()
    tb.check_status()
    start_free = tb.model.free

    # a three-cell TT frame with four copies: three released one by one
    # from egress, the last by the commit stage
    a = agents[8]
    chain = await commit_frame(a, CLASS_TT, 3)
    data = await a.write_chain(payload_seed=1)
    await tb.ref(chain[0], chain[-1], 3, CLASS_TT, 4)
    for i, cell in enumerate(chain):
        for half in (0, 1):
            got_half, word, link = await tb.read(2, cell, half, first=(i == 0 and half == 0))
            assert got_half == half
            assert word == data[(cell, half)], f"cell {cell} half {half}"
            if half == 1 and i + 1 < len(chain):
                assert link == chain[i + 1], "link"
    a.chain = []
    await tb.settle()
    tb.check_status()
    for k in range(3):
        await tb.release(chain[0], 1, egress=True)
        await tb.settle()
        tb.check_status()
        assert tb.model.used[CLASS_TT] == 3, "frame must live while referenced"
    await tb.release(chain[0], 1, egress=False)
    tb.model.release(CLASS_TT, 3)
    await tb.settle()
    tb.check_status()

    # a clone and its original released together by one release of two
    b = agents[0]
    chain = await commit_frame(b, CLASS_RC, 2)
    await b.write_chain(payload_seed=2)
    await tb.ref(chain[0], chain[-1], 2, CLASS_RC, 2)
    b.chain = []
    await tb.release(chain[0], 2)
    tb.model.release(CLASS_RC, 2)

    # a frame with no admitted copy is freed at once
    c = agents[10]
    chain = await commit_frame(c, CLASS_BE, 5)
    await c.write_chain(payload_seed=3)
    await tb.ref(chain[0], chain[-1], 5, CLASS_BE, 0)
    c.chain = []
    tb.model.release(CLASS_BE, 5)

    # releases from both sources meeting on one frame
    d = agents[9]
    chain = await commit_frame(d, CLASS_PCF, 1)
    await d.write_chain(payload_seed=4)
    await tb.ref(chain[0], chain[-1], 1, CLASS_PCF, 6)
    d.chain = []
    other = cocotb.start_soon(tb.release(chain[0], 3, egress=True))
    await tb.release(chain[0], 3, egress=False)
    await other
    tb.model.release(CLASS_PCF, 1)

    await tb.settle(40)
    tb.check_status()
    assert tb.model.free == start_free
    free, used = tb.status()
    assert free == start_free and used == [0, 0, 0, 0]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_quota_exhaustion(dut):
    quota = (40, 30, 2048, 2048)
    tb = BmTb(dut, quota=quota)
    await tb.start()
    agents = await spares(tb)
    start_free = tb.model.free

    # best effort on two ports until its quota stops it
    frames = []
    denied = 0
    for round_index in range(30):
        a = agents[round_index % 2]
        await a.start()
        got = await a.charge(CLASS_BE)
        if got == DENY:
            denied += 1
            await a.free()
            continue
        for _ in range(3):
            got = await a.step()
            if got != OK:
                break
        frames.append((a.port, a.aclass, list(a.chain)))
        a.chain = []
        if got == DENY:
            denied += 1
    assert denied > 0
    assert tb.model.used[CLASS_BE] == 40
    tb.check_status()

    # rate-constrained is stopped by its own quota, not by best effort
    rc = agents[8]
    await rc.start()
    assert await rc.charge(CLASS_RC) == OK
    steps = 0
    while await rc.step() == OK:
        steps += 1
    assert tb.model.used[CLASS_RC] == 30
    frames.append((rc.port, rc.aclass, list(rc.chain)))
    rc.chain = []

    # a charge that would pass the quota is refused whole
    b = agents[9]
    await b.start()
    while len(b.chain) < 3:
        assert await b.step() == OK
    assert await b.charge(CLASS_RC) == DENY
    await b.free()
    tb.check_status()

    for port, aclass, chain in frames:
        agent = agents[port]
        agent.aclass = aclass
        agent.chain = chain
        await agent.free()
    await tb.settle()
    tb.check_status()
    assert tb.model.free == start_free


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_full_of_best_effort_with_reserves(dut):
    rsv_tt, rsv_pcf = 96, 24
    tb = BmTb(dut, rsv_tt=rsv_tt, rsv_pcf=rsv_pcf)
    await tb.start()
    agents = await spares(tb)
    start_free = tb.model.free

    # fill with best effort from every port, 24 cells a frame
    frames = []
    full = False
    while not full:
        for a in agents:
            await a.start()
            if await a.charge(CLASS_BE) == DENY:
                full = True
                await a.free()
                break
            got = OK
            while len(a.chain) < 24:
                got = await a.step()
                if got != OK:
                    break
            frames.append((a.port, a.aclass, list(a.chain)))
            a.chain = []
            if got == DENY:
                full = True
                break
    assert tb.model.shared() == 0
    tb.check_status()
    # no best effort or rate-constrained cell is left
    probe = agents[3]
    await probe.start()
    assert await probe.charge(CLASS_RC) == DENY
    await probe.free()

    # a TT frame on a 10G port starts in its pre-class reserve, waits for
    # its class beyond it, and then uses the TT reserve
    tt = agents[8]
    await tt.start()
    while len(tt.chain) < 3:
        assert await tt.step() == OK
    assert await tt.step(max_tries=20) == WAIT
    assert await tt.charge(CLASS_TT) == OK
    got = await fill_class(tt, CLASS_TT, frames)
    assert got == DENY
    assert tb.model.used[CLASS_TT] == rsv_tt

    # a 1G port has two pre-class cells
    pcf = agents[4]
    await pcf.start()
    assert await pcf.step(max_tries=20) == WAIT
    assert await pcf.charge(CLASS_PCF) == OK
    got = await fill_class(pcf, CLASS_PCF, frames)
    assert got == DENY
    assert tb.model.used[CLASS_PCF] == rsv_pcf
    tb.check_status()

    for port, aclass, chain in frames:
        agent = agents[port]
        agent.aclass = aclass
        agent.chain = chain
        await agent.free()
    await tb.settle()
    tb.check_status()
    assert tb.model.free == start_free


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_arbiter_calendar(dut):
    tb = BmTb(dut)
    await tb.start()
    agents = await spares(tb)
    cells = [a.spare for a in agents]

    # every write and read requester asks all the time
    counts = [0] * 22
    for p in range(11):
        tb.wr[p] = ((cells[p] << 1), p, TIER_NONE, None, 0)
        tb.rd[p] = (cells[p], 0, 0, 0)
    tb.drive()
    cycles = 400
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        wr = int(dut.wr_gnt.value)
        rd = int(dut.rd_gnt.value)
        for p in range(11):
            counts[p] += (wr >> p) & 1
            counts[11 + p] += (rd >> p) & 1
    for p in range(11):
        share = 5 if p in (8, 9) else 2 if p == 10 else 1
        for kind in (0, 11):
            assert counts[kind + p] >= cycles * share // 40, f"requester {kind + p}"

    # a TT last write takes the next 1G or host slot, ahead of its owner
    await RisingEdge(dut.clk)
    tb.wr[3] = ((cells[3] << 1), 3, TIER_URGENT, None, 0)
    tb.drive()
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if (int(dut.wr_gnt.value) >> 3) & 1:
            break
        waited += 1
    assert waited <= 1, f"TT last write waited {waited} cycles"
    # requests are held until granted, then dropped
    await RisingEdge(dut.clk)
    while any(tb.wr) or any(tb.rd):
        await ReadOnly()
        wr = int(dut.wr_gnt.value)
        rd = int(dut.rd_gnt.value)
        await RisingEdge(dut.clk)
        for p in range(11):
            if (wr >> p) & 1:
                tb.wr[p] = None
            if (rd >> p) & 1:
                tb.rd[p] = None
        tb.drive()
    await tb.settle()


SHARE = {8: 5, 9: 5, 10: 2}
NONE, LOWER, TOP = 0, 1, 2


async def ask_every_cycle(tb, cells, cycles, tier_of):
    """Every requester asks in every cycle, with the tier tier_of(cycle,
    requester) gives (requesters 0 to 10 write, 11 to 21 read). Returns the
    grant count and the longest wait between grants of each requester, and
    the longest wait after the first round of each requester that was never
    in a tier."""
    dut = tb.dut
    counts = [0] * 22
    last = [0] * 22
    gap = [0] * 22
    plain_gap = [0] * 22
    ever_tier = [False] * 22
    wr_tier = (TIER_NONE, TIER_LAST, TIER_URGENT)
    for cycle in range(1, cycles + 1):
        await RisingEdge(dut.clk)
        tiers = [tier_of(cycle, r) for r in range(22)]
        for p in range(11):
            tb.wr[p] = ((cells[p] << 1), p, wr_tier[tiers[p]], None, 0)
            tb.rd[p] = (cells[p], 0, int(tiers[11 + p] != NONE), int(tiers[11 + p] == TOP))
        for r in range(22):
            ever_tier[r] = ever_tier[r] or tiers[r] != NONE
        tb.drive()
        await ReadOnly()
        grants = int(dut.wr_gnt.value) | (int(dut.rd_gnt.value) << 11)
        for r in range(22):
            if (grants >> r) & 1:
                counts[r] += 1
                gap[r] = max(gap[r], cycle - last[r])
                # a debt from the phase before is repaid in the first round
                if not ever_tier[r] and last[r] >= 40:
                    plain_gap[r] = max(plain_gap[r], cycle - last[r])
                last[r] = cycle
    for r in range(22):
        gap[r] = max(gap[r], cycles + 1 - last[r])
    return counts, gap, [g if not t else None for g, t in zip(plain_gap, ever_tier)]


def check_shares(name, cycles, counts, gap, plain_gap):
    for r in range(22):
        port = r % 11
        share = SHARE.get(port, 1)
        owed = cycles * share // 40
        assert counts[r] >= owed - 1, \
            f"{name}: requester {r} got {counts[r]} grants in {cycles} cycles, owed {owed}"
        # own slot, a lost one repaid within 39 cycles, and a slot of its own
        # that repays its own debt
        bound = 23 if port in (8, 9) else 119
        assert gap[r] <= bound, f"{name}: requester {r} waited {gap[r]} cycles for a grant"
        if plain_gap[r] is not None and port in (8, 9):
            assert plain_gap[r] <= 8, \
                f"{name}: 10G requester {r} outside the tier waited {plain_gap[r]} cycles"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_arbiter_shares_under_top_tier(dut):
    """Every requester asks in every cycle while the top of the latency
    tier asks wherever it can, and every port still gets its calendar
    share; the 10G ports outside the tier get every slot of their own."""
    tb = BmTb(dut)
    await tb.start()
    agents = await spares(tb)
    cells = [a.spare for a in agents]
    for p in range(11):
        await tb.write(p, cells[p], 0, p)
    cycles = 2000
    fast = (8, 9, 19, 20)
    rng = random.Random(11)
    phases = (
        ("1G and host at the top", lambda c, r: NONE if r in fast else TOP),
        ("10G at the top", lambda c, r: TOP if r in fast else NONE),
        ("1G and host in the lower tier", lambda c, r: NONE if r in fast else LOWER),
        ("every requester at the top", lambda c, r: TOP),
        ("random tiers", lambda c, r: rng.choice((NONE, NONE, LOWER, TOP))),
    )
    for name, tier_of in phases:
        counts, gap, plain_gap = await ask_every_cycle(tb, cells, cycles, tier_of)
        dut._log.info("%s: grants %s, longest waits %s", name, counts, gap)
        check_shares(name, cycles, counts, gap, plain_gap)
    # requests are held until granted, then dropped
    await RisingEdge(dut.clk)
    while any(tb.wr) or any(tb.rd):
        await ReadOnly()
        wr = int(dut.wr_gnt.value)
        rd = int(dut.rd_gnt.value)
        await RisingEdge(dut.clk)
        for p in range(11):
            if (wr >> p) & 1:
                tb.wr[p] = None
            if (rd >> p) & 1:
                tb.rd[p] = None
        tb.drive()
    await tb.settle()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_random_traffic_drains(dut):
    rng = random.Random(7)
    tb = BmTb(dut, quota=(600, 400, 2048, 300), rsv_tt=128, rsv_pcf=32)
    await tb.start()
    agents = await spares(tb)
    start_free = tb.model.free
    committed = []

    async def port_traffic(agent, frames):
        for _ in range(frames):
            await agent.start()
            cells = rng.randint(1, 24)
            cls = rng.choice([CLASS_BE, CLASS_BE, CLASS_RC, CLASS_TT, CLASS_PCF])
            early = rng.randint(1, 3)
            ok = True
            while len(agent.chain) < early and ok:
                got = await agent.step(max_tries=4)
                ok = got == OK
            got = await agent.charge(cls)
            if got == OK:
                while len(agent.chain) < cells:
                    if await agent.step() != OK:
                        break
                if rng.random() < 0.2:
                    await agent.free()
                    continue
                copies = rng.randint(0, 4)
                chain = list(agent.chain)
                agent.chain = []
                await tb.ref(chain[0], chain[-1], len(chain), cls, copies)
                committed.append((chain[0], cls, len(chain), copies))
            else:
                await agent.free()

    async def egress():
        while True:
            if committed:
                head, cls, n, copies = committed.pop(rng.randrange(len(committed)))
                left = copies
                while left:
                    k = rng.randint(1, left)
                    await tb.release(head, k, egress=rng.random() < 0.7)
                    left -= k
            for _ in range(rng.randint(0, 3)):
                await RisingEdge(dut.clk)

    # the accounting model is checked per operation only while no frame
    # is being released, so here it checks the totals at the end
    tb.check_decision = lambda port, op, got: None
    cocotb.start_soon(egress())
    ports = [cocotb.start_soon(port_traffic(a, 6)) for a in agents]
    for task in ports:
        await task
    while committed:
        await RisingEdge(dut.clk)
    await tb.settle(60)
    free, used = tb.status()
    assert free == start_free, f"free {free}, start {start_free}"
    assert used == [0, 0, 0, 0]



@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_decisions_exact_under_releases(dut):
    """Checks every decision against the model while frames are released,
    with the buffer held near full by best effort, so the shared bounds,
    the reserves and the quotas all decide."""
    rng = random.Random(11)
    tb = BmTb(dut, quota=(2048, 90, 2048, 40), rsv_tt=48, rsv_pcf=12, track_releases=True)
    await tb.start()
    agents = await spares(tb)
    start_free = tb.model.free

    # hold best effort until shared is spent
    held = []
    full = False
    while not full:
        for a in agents:
            await a.start()
            if await a.charge(CLASS_BE) == DENY:
                full = True
                await a.free()
                break
            got = OK
            while len(a.chain) < 24:
                got = await a.step()
                if got != OK:
                    break
            held.append((a.port, list(a.chain)))
            a.chain = []
            if got == DENY:
                full = True
                break
    assert tb.model.shared() == 0
    committed = []
    denied = []

    async def port_traffic(agent, frames):
        for _ in range(frames):
            await agent.start()
            cells = rng.randint(1, 24)
            cls = rng.choice([CLASS_BE, CLASS_RC, CLASS_TT, CLASS_TT, CLASS_PCF, CLASS_PCF])
            early = rng.randint(1, 3)
            ok = True
            while len(agent.chain) < early and ok:
                ok = await agent.step(max_tries=4) == OK
            got = await agent.charge(cls)
            if got == OK:
                while len(agent.chain) < cells:
                    got = await agent.step(max_tries=8)
                    if got != OK:
                        break
                if got == DENY:
                    denied.append(cls)
                if rng.random() < 0.2:
                    await agent.free()
                    continue
                copies = rng.randint(0, 3)
                chain = list(agent.chain)
                agent.chain = []
                await tb.ref(chain[0], chain[-1], len(chain), cls, copies)
                committed.append((chain[0], copies))
            else:
                denied.append(cls)
                await agent.free()

    async def egress():
        while True:
            if committed:
                head, copies = committed.pop(rng.randrange(len(committed)))
                left = copies
                while left:
                    k = rng.randint(1, left)
                    await tb.release(head, k, egress=rng.random() < 0.7)
                    left -= k
            for _ in range(rng.randint(0, 3)):
                await RisingEdge(dut.clk)

    async def unhold():
        # best effort leaves now and then, which makes shared room
        while held and not traffic_over:
            for _ in range(rng.randint(40, 200)):
                await RisingEdge(dut.clk)
            port, chain = held.pop(rng.randrange(len(held)))
            owner = IngressAgent(tb, port)
            owner.aclass = CLASS_BE
            owner.chain = chain
            async with free_lock[port]:
                await owner.free()

    free_lock = [Lock() for _ in agents]
    traffic_over = False

    async def port_loop(agent):
        for _ in range(8):
            async with free_lock[agent.port]:
                await port_traffic(agent, 1)

    cocotb.start_soon(egress())
    leaving = cocotb.start_soon(unhold())
    ports = [cocotb.start_soon(port_loop(a)) for a in agents]
    for task in ports:
        await task
    traffic_over = True
    await leaving
    while committed:
        await RisingEdge(dut.clk)
    for port, chain in held:
        owner = IngressAgent(tb, port)
        owner.aclass = CLASS_BE
        owner.chain = chain
        await owner.free()
    held.clear()
    await tb.settle(60)
    tb.check_status()
    assert tb.model.free == start_free
    assert tb.mismatches == []
    dut._log.info(f"decisions checked {tb.decisions}, frames freed by the frame table {tb.releases_seen}")
    # the run must have met refusals, or it proves little
    assert denied, "no operation was refused"
