"""Synchronization control side: integration, compression, correction,
clique checks and the client role, against values worked out here from
the specification."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from sync_ctrl_tb import (CEV_SYNC_CLIQUE, CEV_SYNC_STATE, CEV_SYNC_WINDOW, EEV_SYNC_WINDOW, FRAC,
                          RATE_NS, STATES, TYPE_CA, TYPE_CS, TYPE_IN, Config, Masters, SyncCtrlTb)


def cycles_for(tb, icycles):
    return int(icycles * tb.cfg.icycle_len / RATE_NS)


def expected_median(values):
    v = sorted(values)
    k = len(v)
    f = 0 if k <= 2 else 1 if k <= 4 else 2
    return (v[f] + v[k - 1 - f]) / 2


def median8(values):
    """The specification's median of deviations in 2^-8 ns, halved by an
    arithmetic shift."""
    v = sorted(values)
    k = len(v)
    f = 0 if k <= 2 else 1 if k <= 4 else 2
    return (v[f] + v[k - 1 - f]) >> 1


def state_names(tb):
    return [STATES[s] for _, s in tb.states]


@cocotb.test()
async def integrate_and_compress(dut):
    """A compression master in listening integrates on four masters, becomes
    stable, sends one compressed frame a cycle at its dispatch point and
    steps its offset by minus the median."""
    cfg = Config()
    tb = SyncCtrlTb(dut, cfg)
    errors = [-30.0, 10.0, 25.5, 60.25]
    masters = Masters(tb, origin=1234567, errors=errors)
    n0 = masters.cycle_at(3000)
    for n in range(n0, n0 + 14):
        masters.send(n)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 12))
    tb.report()
    names = state_names(tb)
    assert names[:2] == ["listening", "stable"], f"states {names}"
    assert tb.state() == 6, f"state {STATES[tb.state()]} at the end"

    # the integration load lands the median of the first cycle on D
    L, D = cfg.icycle_len, cfg.max_delay
    med = expected_median(errors)
    assert len(tb.loads) == 1, f"loads {tb.loads}"
    first = tb.loads[0]
    own_in = [o for o in tb.own if o["type"] == TYPE_IN]
    assert own_in, "no compressed frame"
    # after the step, the cluster time of master cycle n is n*L + median
    for o in own_in[1:]:
        n = o["icycle"]
        exp = n * L + D + cfg.accept / 2 + cfg.comp_delay
        assert abs(o["ref_cluster"] - exp) < 0.01, f"dispatch point {o} expected {exp} (step {first})"
        assert o["membership"] == 0xF, f"membership {o['membership']:#x}"
    # the frame of the integration cycle leaves AW/2 + CD after the median
    n = own_in[0]["icycle"]
    exp_local = n * L - masters.origin + D + med + cfg.accept / 2 + cfg.comp_delay
    assert abs(own_in[0]["ref_local"] - exp_local) < 0.01, f"first dispatch {own_in[0]} vs {exp_local}"
    # and the step puts the median on n*L + D
    point_cluster_before = n * L - masters.origin + D + med
    assert abs(point_cluster_before + first[1] - (n * L + D)) < 0.01, f"load {first}"
    assert first[2] == n, f"load cycle {first[2]}, integration cycle {n}"
    icycles = [o["icycle"] for o in own_in]
    assert icycles == list(range(icycles[0], icycles[0] + len(icycles))), f"cycles {icycles}"
    # regular steps are minus the median of the cycle, small once integrated
    regular = tb.corrections
    assert regular, "no regular correction"
    for cyc, step, pos, num in regular:
        assert pos < L // 4, f"correction at {pos} ns into the cycle"
        assert abs(step) < 2.0, f"step {step}"
    per_cycle = {}
    for cyc, step, pos, num in tb.corrections:
        per_cycle[num] = per_cycle.get(num, 0) + 1
    assert max(per_cycle.values()) == 1, f"corrections per cycle {per_cycle}"
    last = int(dut.last_correction.value)
    last = last - (1 << 32) if last >> 31 else last
    assert last == round(regular[-1][1] * 256), f"SYNC_LAST_CORR {last} for {regular[-1]}"
    dut._log.info("median %s, first step %s, own frames %d", med, first, len(own_in))
    # the dispatch window covers the compressed frame
    assert tb.windows, "no dispatch window"
    for start, end in tb.windows[1:]:
        assert end - start == 2 * D + cfg.accept + cfg.comp_delay + cfg.accept // 2, (start, end)
        assert (start + cfg.accept // 2) % L == 0, (start, end)


@cocotb.test()
async def out_of_schedule_and_clique(dut):
    """A master outside the acceptance window is counted in SYNC_WINDOW and
    logged, never moves the median and shows in SYNC_SEEN; when three of
    four leave the window the switch finds an asynchronous clique and
    returns to listening."""
    cfg = Config()
    tb = SyncCtrlTb(dut, cfg)
    errors = [0.0, 5.0, -5.0, 10.0]
    masters = Masters(tb, origin=777000, errors=errors)
    n0 = masters.cycle_at(3000)
    for n in range(n0, n0 + 6):
        masters.send(n)
    for n in range(n0 + 6, n0 + 9):
        masters.send(n, masters=[0, 1, 2])
        masters.send(n, masters=[3], extra={3: 900.0})
    for n in range(n0 + 9, n0 + 12):
        masters.send(n, masters=[0])
        # early, so they count in the check of this cycle
        masters.send(n, masters=[1, 2, 3], extra={1: -1500.0, 2: -1600.0, 3: -1700.0})
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 8.5))
    assert tb.state() == 6, f"state {STATES[tb.state()]}"
    assert int(dut.seen_in.value) == 0x7 and int(dut.seen_out.value) == 0x8, \
        f"seen {int(dut.seen_in.value):#x} {int(dut.seen_out.value):#x}"
    window = [e for e in tb.cev if e[1] == CEV_SYNC_WINDOW]
    assert window and {e[2] for e in window} == {3}, f"window events {window}"
    # the median of the three in schedule, with master 3 left out
    regular = [c for c in tb.corrections if c[3] >= n0 + 6]
    assert regular and all(abs(c[1]) < 3.0 for c in regular), f"steps {regular}"
    await ClockCycles(dut.clk, cycles_for(tb, 3.5))
    tb.report()
    window = [e for e in tb.cev if e[1] == CEV_SYNC_WINDOW]
    logs = [e for e in tb.eev if e[1] == EEV_SYNC_WINDOW]
    assert [(e[0], e[2]) for e in window] == [(e[0], e[3]) for e in logs], f"{window} vs {logs}"
    cliques = [e for e in tb.cev if e[1] == CEV_SYNC_CLIQUE]
    assert cliques and cliques[0][2] == 1, f"clique events {cliques}"
    names = state_names(tb)
    assert names[:3] == ["listening", "stable", "listening"], f"states {names}"
    states = [e[2] for e in tb.cev if e[1] == CEV_SYNC_STATE]
    assert states == [s for _, s in tb.states if s != 0], f"{states} vs {tb.states}"


@cocotb.test()
async def client_follows_compressed(dut):
    """A switch that is not the compression master integrates on a
    compressed frame with enough members and steps by minus its deviation
    in every cycle."""
    # a following switch needs 2D + 3AW/2 + CD below L/4
    cfg = Config(cm=0, int_min=3, sync_min=3, max_delay=600)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=5555000, errors=[0.0])
    n0 = masters.cycle_at(3000)
    devs = [0.0, 3.0, -2.0, 4.5, 0.0, -1.0, 2.0, 0.0, 1.0, 0.0]
    for i, n in enumerate(range(n0, n0 + 12)):
        masters.compressed(n, 0x7, shift=devs[i % len(devs)])
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 10))
    tb.report()
    names = state_names(tb)
    assert names[:2] == ["listening", "stable"], f"states {names}"
    assert tb.state() == 6, f"state {STATES[tb.state()]}"
    regular = tb.corrections
    assert len(tb.loads) == 1, f"loads {tb.loads}"
    assert len(regular) >= 5, f"corrections {tb.corrections}"
    for cyc, step, pos, num in regular:
        assert abs(step) < 10, f"step {step}"
        assert pos < cfg.icycle_len // 4, f"client correction at {pos} ns"
    assert not tb.own, f"a client sent {tb.own}"
    assert int(dut.status_members.value) == 0x7


@cocotb.test()
async def coldstart_and_acknowledge(dut):
    """With CS_EN a listening switch sends a coldstart after the listen
    time, takes an acknowledge on its own time line and becomes tentative;
    a coldstart of another sender makes a listening switch acknowledged,
    and it sends an acknowledge at the next cycle start."""
    cfg = Config(cs_en=1, own_id=3)
    tb = SyncCtrlTb(dut, cfg)
    await tb.start()
    cs = []
    for _ in range(cycles_for(tb, 4) // 100):
        await ClockCycles(dut.clk, 100)
        cs = [o for o in tb.own if o["type"] == TYPE_CS]
        if cs:
            break
    assert cs, f"no coldstart, states {state_names(tb)}"
    assert cs[0]["icycle"] == 0 and cs[0]["membership"] == 1 << 3, cs[0]
    # acknowledges of cycle 1 on the coldstart's time line
    L, D = cfg.icycle_len, cfg.max_delay
    cs_point = cs[0]["ref_local"]
    for m in (0, 1):
        tb.add_frame(cs_point + L + D + 3 * m, m, TYPE_CA, 1, 1 << m)
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    names = state_names(tb)
    assert names[:4] == ["listening", "coldstart sent", "waiting for acknowledge", "tentative"], \
        f"states {names}"
    # the coldstart loaded its cycle start as cluster time 0 of cycle 0,
    # and the frame left after the load
    assert len(tb.loads) == 1 and tb.loads[0][2] == 0, f"loads {tb.loads}"
    assert abs(cs[0]["ref_cluster"]) < 0.01, f"coldstart point {cs[0]}"
    assert cs[0]["cycle"] > tb.loads[0][0], f"coldstart {cs[0]} before its load {tb.loads[0]}"


@cocotb.test()
async def coldstart_from_another_sender(dut):
    """A coldstart of another master makes a listening switch with CS_EN
    acknowledged on the coldstart's time line; it sends its acknowledge of
    cycle 1 at that line's next cycle start and becomes tentative."""
    cfg = Config(cs_en=1, own_id=5, listen=8)
    tb = SyncCtrlTb(dut, cfg)
    L, D = cfg.icycle_len, cfg.max_delay
    cs_point = 4321.5
    tb.add_frame(cs_point, 1, TYPE_CS, 0, 1 << 1)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    names = state_names(tb)
    assert names[:3] == ["listening", "acknowledged", "tentative"], f"states {names}"
    acks = [o for o in tb.own if o["type"] == TYPE_CA]
    assert len(acks) == 1, f"own frames {tb.own}"
    ack = acks[0]
    assert ack["icycle"] == 1 and ack["membership"] == 1 << 5, ack
    # the coldstart left at the start of its cycle 0, D before its point
    expected = cs_point - D + L
    assert abs(ack["ref_local"] - expected) < 0.01, f"acknowledge point {ack['ref_local']} vs {expected}"
    # and cluster time was stepped so that this point is cycle 1's start
    assert abs(ack["ref_cluster"] - L) < 0.01, f"acknowledge at cluster {ack['ref_cluster']}"


@cocotb.test()
async def rate_follows_the_steps(dut):
    """With RATE_EN every regular step moves the rate adjustment by
    (-m * 2^24) >>> SHIFT, clipped to TB_RATE >> 12; a restart clears it."""
    cfg = Config(rate_en=1, rate_shift=12)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=4000000, errors=[0.0, 2.0, 4.0, 6.0])
    n0 = masters.cycle_at(3000)
    # the masters drift by 3 ns a cycle against the switch
    for i, n in enumerate(range(n0, n0 + 10)):
        masters.send(n, extra={m: 3.0 * i for m in range(4)})
    await tb.start()
    rate_limit = int(RATE_NS * (1 << 32)) >> 12
    adj = 0
    seen = 0
    for _ in range(int(cycles_for(tb, 10)) // 100):
        await ClockCycles(dut.clk, 100)
        for cyc, step, pos, num in tb.corrections[seen:]:
            seen += 1
            m = -int(round(step * 256))
            adj += (-m << 24) >> cfg.rate_shift
            adj = max(-rate_limit, min(rate_limit, adj))
        await ClockCycles(dut.clk, 8)
        got = int(dut.sync_rate_adj.value)
        got = got - (1 << 40) if got >> 39 else got
        assert got == adj, f"rate adjustment {got}, expected {adj} after {seen} steps"
    assert seen >= 6, f"{seen} regular steps"
    assert adj != 0
    dut.cfg_restart_pulse.value = 1
    await ClockCycles(dut.clk, 1)
    dut.cfg_restart_pulse.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.sync_rate_adj.value) == 0, "restart left the rate adjustment"
    assert tb.state() == 1, f"state {STATES[tb.state()]} after a restart"


@cocotb.test()
async def refused_load_and_step(dut):
    """A refused load returns the unit to listening; a refused step moves
    no rate."""
    cfg = Config(rate_en=1, rate_shift=12)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=3000000, errors=[0.0, 2.0, 4.0, 6.0])
    n0 = masters.cycle_at(3000)
    for i, n in enumerate(range(n0, n0 + 8)):
        masters.send(n, extra={m: 5.0 * i for m in range(4)})
    tb.refuse_loads = True
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 1.5))
    names = state_names(tb)
    assert names[:3] == ["listening", "stable", "listening"], f"states {names}"
    tb.refuse_loads = False
    tb.refuse_steps = True
    await ClockCycles(dut.clk, cycles_for(tb, 5))
    tb.report()
    assert tb.state() == 6, f"state {STATES[tb.state()]}"
    assert tb.corrections, "no regular step"
    assert int(dut.sync_rate_adj.value) == 0, "a refused step moved the rate"
    assert int(dut.last_correction.value) == 0, "a refused step shows in SYNC_LAST_CORR"


@cocotb.test()
async def acknowledge_then_stable(dut):
    """Acknowledges of cycle c make a listening switch tentative on their
    time line; integration frames from cycle c+1 on give good cycles, and
    SYNC_TIMERS.STABLE of them in a row make it stable. The dispatch
    window of each cycle n is n*L - AW/2 to n*L + 2D + AW + CD."""
    cfg = Config(stable=3)
    tb = SyncCtrlTb(dut, cfg)
    L, D, AW, CD = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
    masters = Masters(tb, origin=0, errors=[1.0, -1.0, 2.0, 0.0])
    c = masters.cycle_at(3000)
    masters.send(c, ftype=TYPE_CA)
    for n in range(c + 1, c + 9):
        masters.send(n)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 8))
    tb.report()
    names = state_names(tb)
    assert names[:3] == ["listening", "tentative", "stable"], f"states {names}"
    # stable after the third good cycle: the closes of c+1, c+2, c+3
    stable_at = [cyc for cyc, st in tb.states if st == 6][0]
    own_in = [o for o in tb.own if o["type"] == TYPE_IN]
    assert own_in and own_in[0]["icycle"] == c + 1, f"own {own_in[:2]}"
    assert [o["icycle"] for o in own_in if o["cycle"] < stable_at][-1] == c + 2, own_in
    assert len(tb.loads) == 1 and tb.loads[0][2] == c, f"loads {tb.loads}"
    assert int(dut.status_good.value) == 0
    for start, end in tb.windows:
        n = (start + AW // 2) // L
        assert start == n * L - AW // 2 and end == n * L + 2 * D + AW + CD, (start, end)


@cocotb.test()
async def client_out_of_schedule(dut):
    """A compressed frame outside the window of a following switch is
    counted in SYNC_WINDOW in slot 16; with none in schedule it is an
    asynchronous clique (out = 1 > in = 0)."""
    cfg = Config(cm=0, int_min=3, sync_min=2, max_delay=600)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=900000, errors=[0.0])
    n0 = masters.cycle_at(3000)
    for n in range(n0, n0 + 4):
        masters.compressed(n, 0x7)
    masters.compressed(n0 + 4, 0x7, shift=-400.0)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 5.5))
    tb.report()
    window = [e for e in tb.cev if e[1] == CEV_SYNC_WINDOW]
    assert [e[2] for e in window] == [16], f"window events {window}"
    cliques = [e for e in tb.cev if e[1] == CEV_SYNC_CLIQUE]
    assert [e[2] for e in cliques] == [1], f"cliques {cliques}"
    assert state_names(tb)[-1] == "listening", state_names(tb)


@cocotb.test()
async def tentative_follows_other_time_line(dut):
    """A tentative switch moves to the time line of an acknowledge that is
    off its own line, by cycle number or by deviation, and goes on from
    there."""
    cfg = Config(stable=3, tentative=5)
    tb = SyncCtrlTb(dut, cfg)
    L = cfg.icycle_len
    line_a = Masters(tb, origin=0, errors=[0.0, 1.0, 2.0, 3.0])
    c = line_a.cycle_at(3000)
    line_a.send(c, ftype=TYPE_CA)
    # another time line 3,000 ns later and numbered 5 cycles on
    line_b = Masters(tb, origin=5 * L - 3000, errors=[0.0, 1.0, 2.0, 3.0])
    cb = line_b.cycle_at((c + 2) * L + 500)
    line_b.send(cb, ftype=TYPE_CA, masters=[2])
    # a third acknowledge, of the cycle number of line b but 2,000 ns off
    line_c = Masters(tb, origin=5 * L - 5000, errors=[0.0, 1.0, 2.0, 3.0])
    line_c.send(cb + 2, ftype=TYPE_CA, masters=[0])
    for n in range(cb + 3, cb + 8):
        line_c.send(n)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 9.8))
    tb.report()
    names = state_names(tb)
    assert names[:2] == ["listening", "tentative"], f"states {names}"
    assert [ld[2] for ld in tb.loads] == [c, cb, cb + 2], f"loads {tb.loads}"
    # the first acknowledge of each decides: master 2 (+2 ns), then master 0
    assert abs(tb.loads[1][1] - (5 * L - 3000 - 2.0)) < 0.01, f"second load {tb.loads[1]}"
    assert abs(tb.loads[2][1] - (-2000.0 + 2.0)) < 0.01, f"third load {tb.loads[2]}"
    # stable on the last line after three good cycles; the masters stop later
    assert names[:3] == ["listening", "tentative", "stable"], f"states {names}"


@cocotb.test()
async def integrate_while_coldstart_waits(dut):
    """A switch that has sent its own coldstart still integrates on
    integration frames of one time line, as in listening."""
    cfg = Config(cs_en=1, own_id=4, listen=1)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=7777000, errors=[0.0, 1.0, 2.0, 3.0])
    await tb.start()
    cs = []
    for _ in range(cycles_for(tb, 3) // 50):
        await ClockCycles(dut.clk, 50)
        cs = [o for o in tb.own if o["type"] == TYPE_CS]
        if cs:
            break
    assert cs, f"no coldstart, states {state_names(tb)}"
    n0 = masters.cycle_at(cs[0]["ref_local"] + 2000)
    for n in range(n0, n0 + 4):
        masters.send(n)
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    names = state_names(tb)
    assert names[:3] == ["listening", "coldstart sent", "waiting for acknowledge"] or \
        names[:2] == ["listening", "coldstart sent"], f"states {names}"
    assert "stable" in names, f"states {names}"
    assert tb.loads and tb.loads[-1][2] in range(n0, n0 + 2), f"loads {tb.loads}"


@cocotb.test()
async def restart_drops_pending_frame(dut):
    """A restart between a window's close and its dispatch point sends no
    compressed frame; clearing EN disables the unit, which is not counted."""
    cfg = Config(comp_delay=1400, max_delay=400)
    tb = SyncCtrlTb(dut, cfg)
    L, D, AW, CD = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
    masters = Masters(tb, origin=0, errors=[0.0, 1.0, 2.0, 3.0])
    n0 = masters.cycle_at(3000)
    for n in range(n0, n0 + 6):
        masters.send(n)
    await tb.start()
    # wait for stable and one compressed frame after it
    for _ in range(cycles_for(tb, 4) // 20):
        await ClockCycles(dut.clk, 20)
        if tb.state() == 6 and len(tb.own) >= 2:
            break
    assert tb.state() == 6, f"states {state_names(tb)}"
    sent = len(tb.own)
    # restart just after the next close, well before its dispatch point
    n = tb.own[-1]["icycle"] + 1
    close = n * L + D + AW // 2 + 200
    while signed_cluster(tb) < close:
        await ClockCycles(dut.clk, 4)
    dut.cfg_restart_pulse.value = 1
    await ClockCycles(dut.clk, 1)
    dut.cfg_restart_pulse.value = 0
    await ClockCycles(dut.clk, int((CD + 500) / RATE_NS))
    assert len(tb.own) == sent, f"frame sent after the restart: {tb.own[sent:]}"
    assert tb.state() == 1, f"state {STATES[tb.state()]}"
    dut.cfg_en.value = 0
    await ClockCycles(dut.clk, 4)
    assert tb.state() == 0
    assert tb.states[-1][1] == 0, f"state changes {tb.states}"
    counted = [e[2] for e in tb.cev if e[1] == CEV_SYNC_STATE]
    assert 0 not in counted, f"disabled counted: {counted}"


def signed_cluster(tb):
    from sync_ctrl_tb import FRAC, signed64
    return signed64(tb.cluster()) / FRAC


@cocotb.test()
async def random_windows_against_reference(dut):
    """Random deviations, window edges, early and late frames and wrong
    cycle numbers over many cycles, with CORR_EN clear so that the line
    stays where integration put it. In and out sets, SYNC_WINDOW events
    and the dispatch point (median) of every compressed frame are compared
    with the specification's rules worked out here at 2^-16 ns."""
    from sync_ctrl_tb import FRAC
    rng = random.Random(77)
    cfg = Config(corr_en=0, members=0xFF)
    tb = SyncCtrlTb(dut, cfg)
    L, D, AW, CD = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
    half = (AW >> 1) * FRAC
    origin = 3_333_000 * FRAC
    masters = range(8)
    cycles = 16
    n0 = (3000 * FRAC + origin) // (L * FRAC) + 1

    def point(n, e16):
        return n * L * FRAC - origin + D * FRAC + e16

    # integration cycle: every master close to the others
    first = {m: rng.randint(-100 * FRAC, 100 * FRAC) for m in masters}
    plan = {n0: {m: (first[m], n0) for m in masters}}
    for n in range(n0 + 1, n0 + cycles):
        faults = rng.sample(list(masters), 2)
        cyc = {}
        for m in masters:
            e = rng.randint(-150 * FRAC, 150 * FRAC)
            if m == faults[0]:
                kind = rng.choice(["early", "edge_out_low", "edge_out_high", "cycle", "missing"])
                if kind == "early":
                    e = rng.randint(-600 * FRAC, -260 * FRAC)
                elif kind == "edge_out_low":
                    e = None
                elif kind == "edge_out_high":
                    e = None
                elif kind == "missing":
                    continue
                cyc[m] = (e, n + 1 if kind == "cycle" else n, kind)
            elif m == faults[1]:
                cyc[m] = (None, n, rng.choice(["edge_in_low", "edge_in_high"]))
            else:
                cyc[m] = (e, n, "in")
        plan[n] = cyc

    # integration: candidate from the first frame, median of all members
    pts = {m: point(n0, first[m]) for m in masters}
    p_first = min(pts.values())
    centre = p_first + half
    devs8 = [(p - centre) >> 8 for p in pts.values()]
    line0 = centre + (median8(devs8) << 8)

    def line(n):
        return line0 + (n - n0) * L * FRAC

    # fill in edge cases relative to the line, and send everything
    for m, (e, c) in plan[n0].items():
        tb.add_frame(point(n0, e) / FRAC, m, TYPE_IN, c, 1 << m)
    expect = {}
    for n in range(n0 + 1, n0 + cycles):
        ins, outs, devs = 0, 0, []
        for m, (e, c, kind) in plan[n].items():
            sched = n * L * FRAC - origin + D * FRAC
            offset = line(n) - sched
            if kind == "edge_in_low":
                e = offset - half
            elif kind == "edge_in_high":
                e = offset + half
            elif kind == "edge_out_low":
                e = offset - half - 1
            elif kind == "edge_out_high":
                e = offset + half + 1
            p = point(n, e)
            tb.add_frame(p / FRAC, m, TYPE_IN, c, 1 << m)
            dev = p - line(n)
            if abs(dev) <= half and c == n:
                ins |= 1 << m
                devs.append(dev >> 8)
            else:
                outs |= 1 << m
        expect[n] = (ins, outs, median8(devs))
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, cycles + 0.6))
    tb.report()
    names = state_names(tb)
    assert names[:2] == ["listening", "stable"] and tb.state() == 6, f"states {names}"
    own = {o["icycle"]: o for o in tb.own if o["type"] == TYPE_IN}
    first_own = own.get(n0)
    assert first_own is not None and first_own["membership"] == 0xFF, f"integration frame {first_own}"
    assert first_own["ref_raw"] == line0 + (AW >> 1) * FRAC + CD * FRAC, \
        f"integration dispatch {first_own['ref_raw']}, line {line0}"
    checked = 0
    for n in range(n0 + 1, n0 + cycles - 1):
        ins, outs, m8 = expect[n]
        o = own.get(n)
        assert o is not None, f"no compressed frame of cycle {n}"
        assert o["seen_in"] == ins and o["seen_out"] == outs, \
            f"cycle {n}: seen {o['seen_in']:#x}/{o['seen_out']:#x}, expected {ins:#x}/{outs:#x}"
        assert o["membership"] == ins, f"cycle {n}: membership {o['membership']:#x}"
        want = line(n) + (AW >> 1) * FRAC + CD * FRAC + (m8 << 8)
        assert o["ref_raw"] == want, \
            f"cycle {n}: dispatch point {o['ref_raw'] / FRAC} ns, expected {want / FRAC} (median {m8 / 256})"
        checked += 1
    windows = [e for e in tb.cev if e[1] == CEV_SYNC_WINDOW]
    want_windows = sum(bin(expect[n][1]).count("1") for n in range(n0 + 1, n0 + cycles))
    assert len(windows) == want_windows, f"{len(windows)} SYNC_WINDOW events, expected {want_windows}"
    dut._log.info("%d cycles compared", checked)


@cocotb.test()
async def client_takes_acknowledge(dut):
    """A listening switch that follows takes a master's acknowledge, which
    is expected D after that master's cycle start, and loads onto its time
    line. The compressed frames of the next cycles are then in schedule
    and make it stable."""
    cfg = Config(cm=0, int_min=3, sync_min=2, max_delay=600)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=2468000, errors=[0.0])
    c = masters.cycle_at(3000)
    masters.send(c, ftype=TYPE_CA, masters=[0])
    for n in range(c + 1, c + 7):
        masters.compressed(n, 0x7)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 6.5))
    tb.report()
    names = state_names(tb)
    assert names[:3] == ["listening", "tentative", "stable"], f"states {names}"
    assert [ld[2] for ld in tb.loads] == [c], f"loads {tb.loads}"
    assert abs(tb.loads[0][1] - masters.origin) < 0.01, f"load {tb.loads[0]}"
    window = [e for e in tb.cev if e[1] == CEV_SYNC_WINDOW]
    assert not window, f"window events {window}"


@cocotb.test()
async def rate_clips_at_both_limits(dut):
    """Steps of one sign add up in the rate adjustment until it is clipped
    at +TB_RATE >> 12, and steps of the other sign bring it down through
    zero to the negative limit. Each value is checked after its step."""
    cfg = Config(rate_en=1, rate_shift=14)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=5000000, errors=[0.0, 2.0, 4.0, 6.0])
    n0 = masters.cycle_at(3000)
    # early by 6 ns a cycle for three cycles, then late by 12 ns a cycle
    drift = 0.0
    for i, n in enumerate(range(n0, n0 + 7)):
        masters.send(n, extra={m: drift for m in range(4)})
        drift += -6.0 if i < 3 else 12.0
    await tb.start()
    rate_limit = int(RATE_NS * (1 << 32)) >> 12
    adj = 0
    values = []
    for _ in range(cycles_for(tb, 7) // 20):
        await ClockCycles(dut.clk, 20)
        if len(tb.corrections) == len(values):
            continue
        assert len(tb.corrections) == len(values) + 1, "two steps within 20 cycles"
        step = tb.corrections[-1][1]
        m = -int(round(step * 256))
        adj += (-m << 24) >> cfg.rate_shift
        adj = max(-rate_limit, min(rate_limit, adj))
        values.append(adj)
        await ClockCycles(dut.clk, 10)
        got = int(dut.sync_rate_adj.value)
        got = got - (1 << 40) if got >> 39 else got
        assert got == adj, f"rate adjustment {got}, expected {adj} after step {step} ns"
    dut._log.info("rate adjustments %s", values)
    assert rate_limit in values and -rate_limit in values, f"no clip at both limits: {values}"
    assert any(0 < abs(v) < rate_limit for v in values[1:]), f"no unclipped sum: {values}"


async def tentative_cycles(dut, cfg, members, icycles):
    """Acknowledges of cycle c from four masters make the switch tentative,
    then cycle c+1 has integration frames of the given masters only. Returns
    the testbench and the local time in ns at which cycle c starts."""
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=0, errors=[1.0, -1.0, 2.0, 0.0])
    c = masters.cycle_at(3000)
    masters.send(c, ftype=TYPE_CA)
    masters.send(c + 1, masters=members)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, icycles))
    tb.report()
    return tb, c * cfg.icycle_len - masters.origin


@cocotb.test()
async def tentative_timer_of_zero(dut):
    """SYNC_TIMERS.TENTATIVE of 0 acts as 1. A tentative switch counts its
    cycles from the one after the acknowledges, and without integration
    frames that cycle is bad, so the switch listens again at the close of
    cycle c+1."""
    cfg = Config(tentative=0, stable=3, sync_min=3)
    tb, start = await tentative_cycles(dut, cfg, members=[], icycles=2.5)
    names = state_names(tb)
    assert names == ["listening", "tentative", "listening"], f"states {names}"
    back = tb.states[2][0] * RATE_NS
    begin, end = start + cfg.icycle_len, start + 2 * cfg.icycle_len
    assert begin <= back < end, f"listening at {back} ns, outside cycle c+1 ({begin} to {end} ns)"
    cliques = [e for e in tb.cev if e[1] == CEV_SYNC_CLIQUE]
    assert not cliques, f"a bad tentative cycle counted as a clique: {cliques}"


@cocotb.test()
async def stable_timer_of_zero(dut):
    """SYNC_TIMERS.STABLE of 0 acts as 1: the first good cycle of a
    tentative switch (the cycle after the acknowledges) makes it stable."""
    cfg = Config(tentative=3, stable=0, sync_min=3)
    tb, start = await tentative_cycles(dut, cfg, members=[0, 1, 2, 3], icycles=1.5)
    names = state_names(tb)
    assert names[:3] == ["listening", "tentative", "stable"], f"states {names}"
    stable = tb.states[2][0] * RATE_NS
    end = start + 2 * cfg.icycle_len
    assert stable < end, f"stable at {stable} ns, after cycle c+2 began at {end} ns"


@cocotb.test()
async def listen_timer_of_zero(dut):
    """SYNC_TIMERS.LISTEN of 0 acts as 1: with CS_EN a listening switch
    sends its coldstart at the first cycle start."""
    cfg = Config(cs_en=1, own_id=3, listen=0)
    tb = SyncCtrlTb(dut, cfg)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 1.5))
    tb.report()
    names = state_names(tb)
    assert names[:2] == ["listening", "coldstart sent"], f"states {names}"
    sent = tb.states[1][0] * RATE_NS
    assert cfg.icycle_len <= sent < 1.1 * cfg.icycle_len, f"coldstart sent at {sent} ns"


@cocotb.test()
async def candidate_below_int_min(dut):
    """A candidate that closes with fewer than INT_MIN members is dropped
    without a load, and the frames of the next cycle open a new candidate
    that integrates."""
    cfg = Config(int_min=3)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=0, errors=[0.0, 1.0, 2.0, 3.0])
    c = masters.cycle_at(3000)
    masters.send(c, masters=[0, 1])
    masters.send(c + 1)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 1.5))
    tb.report()
    names = state_names(tb)
    assert names == ["listening", "stable"], f"states {names}"
    assert [load[2] for load in tb.loads] == [c + 1], f"loads {tb.loads}"


@cocotb.test()
async def restart_during_rate_update(dut):
    """A restart in the cycles after a regular step, while the step's rate
    update is still on its way, clears the rate adjustment, and the update
    that was under way never lands."""
    cfg = Config(rate_en=1, rate_shift=14)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=7000000, errors=[0.0, 2.0, 4.0, 6.0])
    n0 = masters.cycle_at(3000)
    for i, n in enumerate(range(n0, n0 + 5)):
        masters.send(n, extra={m: -6.0 * i for m in range(4)})
    await tb.start()
    adj = 0
    for delay in (None, 2):
        seen = len(tb.corrections)
        for _ in range(cycles_for(tb, 2)):
            await ClockCycles(dut.clk, 1)
            if len(tb.corrections) > seen:
                break
        assert len(tb.corrections) > seen, f"no regular step, states {state_names(tb)}"
        if delay is None:
            # the first step lands as usual
            step = tb.corrections[-1][1]
            limit = int(RATE_NS * (1 << 32)) >> 12
            adj = max(-limit, min(limit, (int(round(step * 256)) << 24) >> cfg.rate_shift))
            await ClockCycles(dut.clk, 12)
            got = int(dut.sync_rate_adj.value)
            got = got - (1 << 40) if got >> 39 else got
            assert got == adj, f"rate adjustment {got} after the first step, expected {adj}"
            continue
        await ClockCycles(dut.clk, delay)
        dut.cfg_restart_pulse.value = 1
        await ClockCycles(dut.clk, 1)
        dut.cfg_restart_pulse.value = 0
        for _ in range(12):
            await ClockCycles(dut.clk, 1)
            assert int(dut.sync_rate_adj.value) == 0, "rate adjustment after the restart"
    assert tb.state() == 1, f"state {STATES[tb.state()]} after the restart"


@cocotb.test()
async def restart_right_after_stable(dut):
    """A restart in the cycle after the switch becomes stable: both changes
    are counted in SYNC_STATE, in order, although the second comes while
    the first still waits to leave."""
    cfg = Config()
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=2345000, errors=[0.0, 4.0, 8.0, 12.0])
    n0 = masters.cycle_at(3000)
    for n in range(n0, n0 + 3):
        masters.send(n)
    await tb.start()
    for _ in range(cycles_for(tb, 4)):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.state_pulse.value) and int(dut.state.value) == 6:
            break
    assert int(dut.state.value) == 6, f"never stable, states {state_names(tb)}"
    await FallingEdge(dut.clk)
    dut.cfg_restart_pulse.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_restart_pulse.value = 0
    await ClockCycles(dut.clk, 20)
    tb.report()
    names = state_names(tb)
    assert names[:3] == ["listening", "stable", "listening"], f"states {names}"
    stable_at, listen_at = tb.states[1][0], tb.states[2][0]
    assert listen_at == stable_at + 1, f"state changes {tb.states}"
    counted = [e[2] for e in tb.cev if e[1] == CEV_SYNC_STATE]
    assert counted[:3] == [1, 6, 1], f"SYNC_STATE events {counted}"


@cocotb.test()
async def candidate_dropped_while_waiting(dut):
    """Two masters of another time line open a candidate while the switch
    waits for the acknowledge of its own coldstart. With INT_MIN 3 the
    candidate is dropped at its close, and the acknowledges of cycle 1 on
    the coldstart's line then still make the switch tentative, without a
    load."""
    cfg = Config(cs_en=1, own_id=3, int_min=3)
    tb = SyncCtrlTb(dut, cfg)
    await tb.start()
    cs = []
    for _ in range(cycles_for(tb, 4) // 50):
        await ClockCycles(dut.clk, 50)
        cs = [o for o in tb.own if o["type"] == TYPE_CS]
        if cs:
            break
    assert cs, f"no coldstart, states {state_names(tb)}"
    L, D = cfg.icycle_len, cfg.max_delay
    cs_point = cs[0]["ref_local"]
    for m in (0, 1):
        tb.add_frame(cs_point + L + 100 + 10 * m, m, TYPE_IN, 7, 1 << m)
    for m in (0, 1):
        tb.add_frame(cs_point + L + D + 3 * m, m, TYPE_CA, 1, 1 << m)
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    names = state_names(tb)
    assert names[:4] == ["listening", "coldstart sent", "waiting for acknowledge", "tentative"], \
        f"states {names}"
    assert len(tb.loads) == 1 and tb.loads[0][2] == 0, f"loads {tb.loads}"


@cocotb.test()
async def dispatch_point_among_frames(dut):
    """Out-of-schedule frames of another master fall due one a cycle from
    just before the dispatch point of the compressed frame, after the
    window's close, so the point is worked out while they pass. The
    compressed frame still carries the exact dispatch point of its cycle,
    and no cycle's frame is lost."""
    cfg = Config()
    tb = SyncCtrlTb(dut, cfg)
    L, D, AW, CD = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
    masters = Masters(tb, origin=3456000, errors=[-3.0, 1.0, 2.5, 7.0])
    n0 = masters.cycle_at(3000)
    for n in range(n0, n0 + 10):
        masters.send(n)
    await tb.start()
    for _ in range(cycles_for(tb, 4) // 20):
        await ClockCycles(dut.clk, 20)
        if tb.state() == 6 and any(o["type"] == TYPE_IN for o in tb.own):
            break
    busy = []
    for lead in (12.0, 6.0, 1.0):
        last = [o for o in tb.own if o["type"] == TYPE_IN][-1]["icycle"]
        n = last + 1
        point_local = n * L + D + AW // 2 + CD - tb.offset / FRAC
        for _ in range(40):
            tb.add_frame(point_local - lead, 5, TYPE_IN, n, 1 << 5)
        busy.append(n)
        for _ in range(cycles_for(tb, 2) // 20):
            await ClockCycles(dut.clk, 20)
            if [o for o in tb.own if o["type"] == TYPE_IN][-1]["icycle"] >= n:
                break
    tb.report()
    own_in = {o["icycle"]: o for o in tb.own if o["type"] == TYPE_IN}
    for n in busy:
        assert n in own_in, f"no compressed frame of cycle {n}"
        exp = n * L + D + AW / 2 + CD
        assert abs(own_in[n]["ref_cluster"] - exp) < 0.01, f"dispatch point {own_in[n]}, expected {exp}"
    assert tb.state() == 6, f"states {state_names(tb)}"


@cocotb.test()
async def early_acknowledge_moves_line(dut):
    """A tentative switch gets an acknowledge of its line's own cycle number
    that falls due 1,999 ns before the scheduled point, beyond AW/2. The
    switch loads the acknowledge's time line and stays tentative."""
    cfg = Config(stable=3, tentative=5)
    tb = SyncCtrlTb(dut, cfg)
    L = cfg.icycle_len
    line_a = Masters(tb, origin=0, errors=[0.0, 1.0, 2.0, 3.0])
    c = line_a.cycle_at(3000)
    line_a.send(c, ftype=TYPE_CA, masters=[0])
    line_b = Masters(tb, origin=2000, errors=[0.0, 1.0, 2.0, 3.0])
    line_b.send(c + 2, ftype=TYPE_CA, masters=[1])
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 3.5))
    tb.report()
    names = state_names(tb)
    assert names == ["listening", "tentative"], f"states {names}"
    assert [load[2] for load in tb.loads] == [c, c + 2], f"loads {tb.loads}"
    assert abs(tb.loads[1][1] - 1999.0) < 0.01, f"second load {tb.loads[1]}"


@cocotb.test()
async def load_returns_frames_behind(dut):
    """Acknowledges of four masters become permanent on consecutive cycles;
    the first takes the time line and starts a load. The three behind it,
    which the time base of this testbench keeps handing over during the
    load, are each handed back once on return_slots (so the frame side holds
    them again for after the load), and the frame that took the line is
    not."""
    cfg = Config()
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=0, errors=[1.0, -1.0, 2.0, 0.0])
    c = masters.cycle_at(3000)
    masters.send(c, ftype=TYPE_CA)
    returned = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            bits = int(dut.return_slots.value)
            returned.extend(s for s in range(17) if bits >> s & 1)

    cocotb.start_soon(watch())
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    assert len(tb.loads) == 1, f"loads {tb.loads}"
    assert sorted(returned) == [0, 2, 3], f"returned slots {returned}"


@cocotb.test()
async def integration_cycle_membership(dut):
    """The frames a compression master integrates on are the in-schedule set
    of their cycle, and only they: the compressed frame of the integration
    cycle carries exactly their bits. A fifth master whose point lies more
    than AW after the first one's (450 ns, past the candidate's end at 400
    ns, though within AW/2 of the median of 305 ns) is not among them."""
    cfg = Config(members=0x1F, int_min=2)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=777, errors=[0.0, 300.0, 310.0, 320.0, 450.0])
    n0 = masters.cycle_at(3000)
    masters.send(n0)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    assert state_names(tb)[:2] == ["listening", "stable"], state_names(tb)
    own_in = [o for o in tb.own if o["type"] == TYPE_IN]
    assert own_in and own_in[0]["icycle"] == n0, f"own {own_in[:2]}"
    assert own_in[0]["membership"] == 0xF, f"membership {own_in[0]['membership']:#x}"
    assert own_in[0]["seen_in"] == 0xF, f"SYNC_SEEN in {own_in[0]['seen_in']:#x}"


async def wait_for_state(tb, state, limit_cycles):
    """Run until the control side is in state, at most limit_cycles."""
    for _ in range(limit_cycles // 20):
        if tb.state() == state:
            return True
        await ClockCycles(tb.dut.clk, 20)
    return tb.state() == state


async def own_coldstart(tb):
    """Run until the switch has sent its own coldstart; return the frame."""
    for _ in range(cycles_for(tb, 4) // 100):
        await ClockCycles(tb.dut.clk, 100)
        cs = [o for o in tb.own if o["type"] == TYPE_CS]
        if cs:
            return cs[0]
    return None


def local_ns(tb):
    return tb.local / FRAC


@cocotb.test()
async def coldstart_sent_then_other_coldstart(dut):
    """A coldstart of another master that becomes permanent while the switch
    is in coldstart sent makes it acknowledged, and it goes on to tentative
    with its own acknowledge at the next cycle start."""
    cfg = Config(cs_en=1, own_id=3)
    tb = SyncCtrlTb(dut, cfg)
    await tb.start()
    cs = await own_coldstart(tb)
    assert cs, f"no coldstart, states {state_names(tb)}"
    assert tb.state() == 2, f"state {STATES[tb.state()]} after the own coldstart"
    tb.add_frame(local_ns(tb) + 300, 1, TYPE_CS, 0, 1 << 1)
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    names = state_names(tb)
    assert names[:4] == ["listening", "coldstart sent", "acknowledged", "tentative"], names
    assert [o for o in tb.own if o["type"] == TYPE_CA], f"no acknowledge in {tb.own}"


@cocotb.test()
async def waiting_then_other_coldstart(dut):
    """A coldstart of another master that becomes permanent while the switch
    waits for acknowledges makes it acknowledged, then tentative."""
    cfg = Config(cs_en=1, own_id=3)
    tb = SyncCtrlTb(dut, cfg)
    await tb.start()
    cs = await own_coldstart(tb)
    assert cs, f"no coldstart, states {state_names(tb)}"
    assert await wait_for_state(tb, 3, cycles_for(tb, 2)), state_names(tb)
    tb.add_frame(local_ns(tb) + 300, 1, TYPE_CS, 0, 1 << 1)
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    names = state_names(tb)
    assert names[:5] == ["listening", "coldstart sent", "waiting for acknowledge", "acknowledged",
                         "tentative"], names


@cocotb.test()
async def waiting_without_acknowledge(dut):
    """A switch whose coldstart finds no acknowledge returns to listening at
    the end of the cycle it waited in, and sends a new coldstart once the
    listen time has passed again."""
    cfg = Config(cs_en=1, own_id=3, listen=2)
    tb = SyncCtrlTb(dut, cfg)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 8))
    tb.report()
    names = state_names(tb)
    assert names[:5] == ["listening", "coldstart sent", "waiting for acknowledge", "listening",
                         "coldstart sent"], names
    assert len([o for o in tb.own if o["type"] == TYPE_CS]) >= 2, tb.own


@cocotb.test()
async def tentative_then_newer_coldstart(dut):
    """A tentative switch with CS_EN takes a newer coldstart: it becomes
    acknowledged on the coldstart's time line and then tentative again."""
    cfg = Config(cs_en=1, own_id=5, listen=8)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=0, errors=[1.0, -1.0, 2.0, 0.0])
    c = masters.cycle_at(3000)
    masters.send(c, ftype=TYPE_CA)
    await tb.start()
    assert await wait_for_state(tb, 5, cycles_for(tb, 2)), state_names(tb)
    tb.add_frame(local_ns(tb) + 2000, 2, TYPE_CS, 0, 1 << 2)
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    names = state_names(tb)
    assert names[:4] == ["listening", "tentative", "acknowledged", "tentative"], names


@cocotb.test()
async def restart_while_acknowledged(dut):
    """A write of RESTART while the switch is acknowledged returns it to
    listening, and no acknowledge is sent."""
    cfg = Config(cs_en=1, own_id=5, listen=8)
    tb = SyncCtrlTb(dut, cfg)
    tb.add_frame(4321.5, 1, TYPE_CS, 0, 1 << 1)
    await tb.start()
    assert await wait_for_state(tb, 4, cycles_for(tb, 1)), state_names(tb)
    await FallingEdge(dut.clk)
    dut.cfg_restart_pulse.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_restart_pulse.value = 0
    await ClockCycles(dut.clk, cycles_for(tb, 2))
    tb.report()
    names = state_names(tb)
    assert names[:3] == ["listening", "acknowledged", "listening"], names
    assert not [o for o in tb.own if o["type"] == TYPE_CA], f"acknowledge sent: {tb.own}"


def watch_states(tb):
    """Record (local time in ns, state name) at every change of state."""
    changes = []

    async def watch():
        while True:
            await RisingEdge(tb.dut.clk)
            # the outputs are unknown until the first reset
            if str(tb.dut.state_pulse.value) == "1":
                changes.append((local_ns(tb), STATES[int(tb.dut.state.value)]))

    cocotb.start_soon(watch())
    return changes


def after_tentative(changes):
    """The first entry into tentative and the change after it."""
    names = [name for _, name in changes]
    assert "tentative" in names, f"never tentative: {changes}"
    first = names.index("tentative")
    return changes[first:first + 2]


async def acknowledged_coldstart(dut, tentative, senders, corr_en=1):
    """A compression master with CS_EN sends its coldstart in cycle 0, three
    masters acknowledge it in cycle 1 on its time line, and from cycle 2 on
    the given masters send integration frames. Returns the testbench and the
    changes of state with their cluster cycles, run to the end of cycle
    tentative + 2."""
    cfg = Config(cs_en=1, corr_en=corr_en, own_id=5, members=0x7, max_delay=2000, accept=400,
                 icycle_len=12000, int_min=2, sync_min=2, listen=2, tentative=tentative,
                 stable=2)
    tb = SyncCtrlTb(dut, cfg)
    changes = watch_states(tb)
    await tb.start()
    cs = await own_coldstart(tb)
    assert cs, f"no coldstart, states {state_names(tb)}"
    assert cs["icycle"] == 0, f"coldstart {cs}"
    L, D = cfg.icycle_len, cfg.max_delay
    zero = cs["ref_local"]
    errors = [1.0, -1.0, 2.0]
    for m, err in enumerate(errors):
        tb.add_frame(zero + L + D + err, m, TYPE_CA, 1, 1 << m)
    last = tentative + 2
    for n in range(2, last + 1):
        for m in senders:
            tb.add_frame(zero + n * L + D + errors[m], m, TYPE_IN, n, 1 << m)
    await ClockCycles(dut.clk, cycles_for(tb, last + 1.1))
    tb.report()
    # cycles of the coldstart's time line, whose cycle 0 starts at zero
    by_cycle = [(int((t - zero) // L), name) for t, name in changes if t >= zero]
    dut._log.info("states by cycle %s", by_cycle)
    return tb, by_cycle


@cocotb.test()
async def own_acknowledges_tentative_timer(dut):
    """SYNC_TIMERS.TENTATIVE counts bad cycles from the cycle after the
    acknowledges. TENTATIVE = 3 and one master from cycle 2: the closes of
    cycles 2, 3 and 4 are bad, so the switch listens again in cycle 4, and
    no clique is counted."""
    tb, changes = await acknowledged_coldstart(dut, tentative=3, senders=[0])
    assert after_tentative(changes) == [(1, "tentative"), (4, "listening")], f"states {changes}"
    cliques = [e for e in tb.cev if e[1] == CEV_SYNC_CLIQUE]
    assert not cliques, f"bad tentative cycles counted as a clique: {cliques}"


@cocotb.test()
async def own_acknowledges_tentative_timer_without_correction(dut):
    """The same count with CORR_EN clear, on the coldstart's time line in
    the switch's own terms."""
    tb, changes = await acknowledged_coldstart(dut, tentative=3, senders=[0], corr_en=0)
    assert after_tentative(changes) == [(1, "tentative"), (4, "listening")], f"states {changes}"
    cliques = [e for e in tb.cev if e[1] == CEV_SYNC_CLIQUE]
    assert not cliques, f"bad tentative cycles counted as a clique: {cliques}"


@cocotb.test()
async def own_acknowledges_one_bad_cycle(dut):
    """With TENTATIVE = 1 and one master from cycle 2, the switch stays
    tentative through cycle 1 and listens again at the close of cycle 2."""
    tb, changes = await acknowledged_coldstart(dut, tentative=1, senders=[0])
    assert after_tentative(changes) == [(1, "tentative"), (2, "listening")], f"states {changes}"


@cocotb.test()
async def own_acknowledges_then_stable(dut):
    """With TENTATIVE = 1 and three masters from cycle 2, the closes of
    cycles 2 and 3 are good, so the switch is stable after exactly STABLE =
    2 good cycles, in cycle 3, without listening in between."""
    tb, changes = await acknowledged_coldstart(dut, tentative=1, senders=[0, 1, 2])
    assert after_tentative(changes) == [(1, "tentative"), (3, "stable")], f"states {changes}"
    assert not tb.loads[1:], f"a load after the coldstart's: {tb.loads}"


@cocotb.test()
async def acknowledged_counts_from_next_cycle(dut):
    """A coldstart of another master makes the switch acknowledged in cycle
    0. It sends its acknowledge and turns tentative at the start of cycle 1,
    and counts from cycle 2: with TENTATIVE = 1 and one master from cycle 2
    it listens again at the close of cycle 2."""
    cfg = Config(cs_en=1, own_id=5, listen=8, tentative=1, stable=2, members=0x7)
    tb = SyncCtrlTb(dut, cfg)
    changes = watch_states(tb)
    L, D = cfg.icycle_len, cfg.max_delay
    cs_point = 4321.5
    zero = cs_point - D
    tb.add_frame(cs_point, 1, TYPE_CS, 0, 1 << 1)
    for n in (2, 3, 4):
        tb.add_frame(zero + n * L + D + 1.0, 0, TYPE_IN, n, 1 << 0)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 4.5))
    tb.report()
    by_cycle = [(int((t - zero) // L), name) for t, name in changes if t >= zero]
    dut._log.info("states by cycle %s", by_cycle)
    assert by_cycle[:3] == [(0, "acknowledged"), (1, "tentative"), (2, "listening")], by_cycle


@cocotb.test()
async def other_time_line_counts_from_next_cycle(dut):
    """A tentative switch that moves to the line of an acknowledge off its
    own counts from the cycle after that acknowledge: with TENTATIVE = 1 and
    no integration frames on the new line it listens again at the close of
    the next cycle there."""
    cfg = Config(stable=3, tentative=1)
    tb = SyncCtrlTb(dut, cfg)
    changes = watch_states(tb)
    L = cfg.icycle_len
    line_a = Masters(tb, origin=0, errors=[0.0, 1.0, 2.0, 3.0])
    c = line_a.cycle_at(3000)
    line_a.send(c, ftype=TYPE_CA)
    line_a.send(c + 1)
    line_b = Masters(tb, origin=5 * L - 3000, errors=[0.0, 1.0, 2.0, 3.0])
    cb = line_b.cycle_at((c + 2) * L + 500)
    line_b.send(cb, ftype=TYPE_CA, masters=[2])
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, c + 4.5))
    tb.report()
    dut._log.info("states %s", changes)
    assert [name for _, name in changes] == ["listening", "tentative", "listening"], changes
    assert [ld[2] for ld in tb.loads] == [c, cb], f"loads {tb.loads}"
    back = changes[2][0]
    begin, end = (cb + 1) * L - line_b.origin, (cb + 2) * L - line_b.origin
    assert begin <= back < end, f"listening at {back} ns, outside cycle {cb + 1} ({begin} to {end} ns)"


@cocotb.test()
async def client_integration_counts_from_next_cycle(dut):
    """A following switch with INT_MIN 2 below SYNC_MIN 3 integrates on a
    compressed frame with two members. It runs its first checks in the next
    cycle, whose compressed frame has three, so it stays stable and no
    clique is counted."""
    cfg = Config(cm=0, int_min=2, sync_min=3, max_delay=600)
    tb = SyncCtrlTb(dut, cfg)
    masters = Masters(tb, origin=5555000, errors=[0.0])
    n0 = masters.cycle_at(13000)
    masters.compressed(n0, 0x3)
    for n in range(n0 + 1, n0 + 4):
        masters.compressed(n, 0x7)
    await tb.start()
    await ClockCycles(dut.clk, cycles_for(tb, 3.5))
    tb.report()
    names = state_names(tb)
    assert names == ["listening", "stable"], f"states {names}"
    assert [ld[2] for ld in tb.loads] == [n0], f"loads {tb.loads}"
    cliques = [e for e in tb.cev if e[1] == CEV_SYNC_CLIQUE]
    assert not cliques, f"cliques {cliques}"


async def acknowledge_behind_close(dut, delay):
    """A tentative switch on line a gets an acknowledge of cycle 40, off its
    line, that becomes permanent delay + 1 cycles after a close has started.
    It must load the acknowledge's line: cycle 40, with the acknowledge's
    point at 40*L + D."""
    cfg = Config(stable=8, tentative=8)
    tb = SyncCtrlTb(dut, cfg)
    tb.hand_back = True
    L, D = cfg.icycle_len, cfg.max_delay
    line_a = Masters(tb, origin=0, errors=[0.0, 1.0, 2.0, 3.0])
    c = line_a.cycle_at(3000)
    line_a.send(c, ftype=TYPE_CA)
    for n in range(c + 1, c + 4):
        line_a.send(n)
    await tb.start()
    closes = 0
    while closes < 2:
        await RisingEdge(dut.clk)
        if int(dut.close_start.value) and tb.state() == 5:
            closes += 1
    for _ in range(delay):
        await RisingEdge(dut.clk)
    point = local_ns(tb)
    cluster_at_point = point + tb.offset / FRAC
    loads_before = len(tb.loads)
    tb.add_frame(point, 2, TYPE_CA, 40, 1 << 2)
    await ClockCycles(dut.clk, 3000)
    tb.report()
    assert len(tb.loads) == loads_before + 1, f"loads {tb.loads}"
    _, delta, cycle = tb.loads[-1]
    assert cycle == 40, f"load to cycle {cycle}, expected 40"
    expected = 40 * L + D - cluster_at_point
    assert abs(delta - expected) < 0.01, f"load moves cluster time by {delta}, expected {expected}"
    assert tb.state() == 5, f"state {STATES[tb.state()]}"


@cocotb.test()
async def acknowledge_one_cycle_behind_close(dut):
    """An acknowledge off the line that becomes permanent one cycle after a
    close starts moves the switch to its line."""
    await acknowledge_behind_close(dut, 0)


@cocotb.test()
async def acknowledge_two_cycles_behind_close(dut):
    """The same two cycles after the close starts."""
    await acknowledge_behind_close(dut, 1)


@cocotb.test()
async def acknowledge_three_cycles_behind_close(dut):
    """The same three cycles after the close starts."""
    await acknowledge_behind_close(dut, 2)
