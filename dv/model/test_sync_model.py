"""Self-tests of the synchronization model: the median table, permanence,
the filter and the state machine on the protocol model's cases."""

import itertools
import random
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import sync_model as sm  # noqa: E402
from vh import P  # noqa: E402

L, D, AW, CD = 10_000, 1_500, 400, 200


def median_by_trimming(values):
    """The median table done another way: remove the largest and smallest
    value f times, then take the floor of the mean of what is left at the
    ends, with f read from the specification's table."""
    table = {1: 0, 2: 0, 3: 1, 4: 1}
    f = table.get(len(values), 2)
    left = list(values)
    for _ in range(f):
        left.remove(max(left))
        left.remove(min(left))
    mean = Fraction(max(left) + min(left), 2)
    return mean.numerator // mean.denominator


def test_median_table_every_count():
    rng = random.Random(7)
    for k in range(1, 17):
        for _ in range(300):
            values = [rng.randrange(-2**20, 2**20) for _ in range(k)]
            assert sm.ft_median(values) == median_by_trimming(values), values
    assert sm.ft_median([]) is None


def test_median_rounds_towards_minus_infinity():
    assert sm.ft_median([-1, 0]) == -1
    assert sm.ft_median([1, 2]) == 1
    assert sm.ft_median([-3, -2]) == -3
    # one faulty value at each end is dropped from four
    assert sm.ft_median([-10_000, 5, 7, 90_000]) == 6
    # two at each end from five and more
    assert sm.ft_median([-9, -8, 3, 8, 9]) == 3
    assert sm.ft_median(list(range(16))) == (2 + 13) >> 1


def test_median_bounded_by_correct_values():
    """With at most f faulty values the median stays between the correct
    ones, which is why the table drops f at each end."""
    rng = random.Random(3)
    for k in range(3, 17):
        f = sm.dropped_per_end(k)
        for _ in range(100):
            good = [rng.randrange(-500, 500) for _ in range(k - f)]
            bad = [rng.choice([-1, 1]) * 10**6 for _ in range(f)]
            m = sm.ft_median(good + bad)
            assert min(good) <= m <= max(good)


def config(**kw):
    cfg = sm.SyncConfig()
    cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay = L, D, AW, CD
    cfg.en = cfg.cm = cfg.corr_en = True
    cfg.ports = 0xFF
    cfg.members = 0xFFFF
    for k, v in kw.items():
        setattr(cfg, k, v)
    return cfg


def pcf(**kw):
    return sm.Pcf(**kw).data()


def test_filter_reasons_in_order():
    cfg = config(members=0x00FF)
    cfg.sender_ports[3] = 1 << 2
    ok = dict(ptype=3, icycle=5, membership=1 << 3, sender=3)
    f = lambda data, port=2, state=sm.LISTEN, cycle=5, held=(): \
        sm.filter_reason(cfg, state, cycle, set(held), data, port)  # noqa: E731
    assert f(pcf(**ok)) is None
    assert f(pcf(**ok)[:59]) == "LENGTH"
    tagged = bytearray(pcf(**ok))
    tagged[12:14] = b"\x81\x00"
    assert f(bytes(tagged)) == "LENGTH"
    assert f(pcf(**dict(ok, ptype=4))) == "TYPE"
    assert f(pcf(**dict(ok, ptype=0, domain=1))) == "TYPE"
    assert f(pcf(**dict(ok, domain=1))) == "DOMAIN"
    assert f(pcf(**dict(ok, priority=2))) == "PRIORITY"
    assert f(pcf(**dict(ok, sender=9, membership=1 << 9))) == "SENDER"
    assert f(pcf(**dict(ok, sender=0x10, membership=0xF))) == "SENDER"
    assert f(pcf(**ok), port=1) == "PORT"
    assert f(pcf(**dict(ok, membership=0x9))) == "MEMBERSHIP"
    assert f(pcf(**dict(ok, tc=(D + 1) << 16))) == "AGE"
    assert f(pcf(**dict(ok, tc=D << 16))) is None
    assert f(pcf(**dict(ok, tc=-1))) == "AGE"
    assert f(pcf(**dict(ok, icycle=4)), state=sm.STABLE) == "CYCLE"
    assert f(pcf(**dict(ok, icycle=4)), state=sm.LISTEN) is None
    assert f(pcf(**dict(ok, icycle=6)), state=sm.STABLE) is None
    assert f(pcf(**dict(ok, icycle=5 - 2**31)), state=sm.STABLE) == "CYCLE"
    assert f(pcf(**dict(ok, icycle=5 + 2**31 - 1)), state=sm.STABLE) is None
    assert f(pcf(**dict(ok, ptype=1, icycle=0)), state=sm.STABLE) is None
    assert f(pcf(**ok), held=[3]) == "DUPLICATE"


def test_filter_compression_master_frames():
    cfg = config(cm=False, members=0x0F, cm_id=0x10, cm_ports=1 << 8)
    cm = dict(ptype=3, icycle=5, sender=0x10, membership=0x0F)
    f = lambda data, port=8: sm.filter_reason(cfg, sm.STABLE, 5, set(), data, port)  # noqa: E731
    assert f(pcf(**cm)) is None
    assert sm.sender_slot(cfg, sm.Pcf(**cm)) == sm.SLOT_CM
    assert f(pcf(**cm), port=0) == "PORT"
    assert f(pcf(**dict(cm, membership=0))) == "MEMBERSHIP"
    assert f(pcf(**dict(cm, membership=0x1F))) == "MEMBERSHIP"
    # the compression master's sender number means slot 16 for every type,
    # and only its integration frames have their membership checked
    assert f(pcf(**dict(cm, ptype=1, membership=0))) is None
    assert sm.sender_slot(cfg, sm.Pcf(**dict(cm, ptype=2))) == sm.SLOT_CM
    assert f(pcf(**dict(cm, sender=0x12))) == "SENDER"
    cfg.cm = True
    assert f(pcf(**cm)) == "SENDER"
    assert f(pcf(**dict(cm, sender=0x12))) == "SENDER"


def test_permanence_point_and_order():
    cfg = config(max_delay=1_000)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    # two senders, the later receive with the larger transparent clock is
    # permanent first
    sw.receive(100.0, 0, pcf(ptype=3, icycle=0, sender=0, membership=1))
    sw.receive(150.0, 1, pcf(ptype=3, icycle=0, sender=1, membership=2, tc=150 << 16))
    sw.advance(950.0)
    assert sorted(h.perm_t for h in sw.slots.values()) == [1000.0, 1100.0]
    sw.advance(1050.0)
    assert list(sw.slots) == [0]
    # a second frame of sender 0 before its permanence point is a duplicate
    sw.receive(250.0, 0, pcf(ptype=3, icycle=0, sender=0, membership=1))
    sw.advance(1500.0)
    assert sw.counters[("SYNC_REJECT", sm.REJ["DUPLICATE"])] == 1
    assert not sw.slots
    # the slot is free again after its permanence point
    sw.receive(1500.0, 0, pcf(ptype=3, icycle=0, sender=0, membership=1))
    sw.advance(2_400.0)
    assert sw.counters[("SYNC_ACCEPT", 0)] == 2


def test_relay_rules():
    cfg = config(cm=True, ports=0b1011)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    sw.receive(0.0, 1, pcf(ptype=1, icycle=0, sender=1, membership=2))
    sw.receive(0.0, 0, pcf(ptype=3, icycle=0, sender=0, membership=1))
    # permanent 100 ns after its receive, so its relay is past the deadline
    sw.receive(10.0, 3, pcf(ptype=2, icycle=0, sender=3, membership=8, tc=(D - 100) << 16))
    sw.advance(2_000.0)
    relays = [s for s in sw.sent if s.kind == "relay"]
    assert len(relays) == 1 and relays[0].ports == 0b1001 and relays[0].pcf.ptype == 1
    assert sw.counters[("SYNC_REJECT", sm.REJ["RELAY_LATE"])] == 1
    assert sw.counters[("SYNC_ACCEPT", 3)] == 1
    cfg2 = config(cm=False, ports=0b1011)
    sw2 = sm.SyncSwitch(cfg2)
    sw2.enable(0.0)
    sw2.receive(0.0, 0, pcf(ptype=3, icycle=0, sender=0, membership=1))
    sw2.advance(2_000.0)
    assert [s.ports for s in sw2.sent if s.kind == "relay"] == [0b1010]



def test_host_frame_cut_for_a_relay():
    """A relay that waits 224 core cycles for a host frame in progress cuts
    it, and goes in after the cut beat; the next relay waits for nothing."""
    cfg = config(cm=True, ports=0xFF, max_delay=30_000, icycle_len=200_000)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    sw.host_frame(100.0, 20_000.0)
    sw.receive(200.0, 7, pcf(ptype=1, icycle=1, sender=15, membership=1 << 15))
    sw.receive(1_000.0, 0, pcf(ptype=1, icycle=2, sender=0, membership=1))
    sw.advance(5_000.0)
    relays = [s for s in sw.sent if s.kind == "relay"]
    assert [s.pcf.sender for s in relays] == [15, 0]
    cut = relays[0].t_ready + sm.HOST_WAIT_CYCLES * sm.CORE_NS
    assert sw.host_cuts == {(100.0, 20_000.0): cut}
    assert relays[0].t_in == cut + 2 * sm.CORE_NS
    assert relays[1].t_in == relays[1].t_ready < 20_000.0


def test_relay_queue_fills_behind_host_frames():
    """Back-to-back host frames of 216 core cycles are never cut, and each
    holds the builder for one relay. Twelve long-lived relays wait their turn
    at the head, short-lived ones die behind them and keep their places, and
    the relays that find 32 places taken are lost as RELAY_FULL."""
    cfg = config(cm=True, ports=0xFF, max_delay=30_000, icycle_len=200_000)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    span = 216 * sm.CORE_NS
    for k in range(40):
        first = 100.0 + k * (span + 2 * sm.CORE_NS)
        sw.host_frame(first, first + span)
    for j in range(12):
        sw.receive(200.0 + 90.0 * j, j % 8, pcf(ptype=1, icycle=j, sender=j, membership=1 << j))
    short = 50
    for k in range(short):
        sender = 12 + k % 4
        sw.receive(1_300.0 + 150.0 * k, k % 8, pcf(ptype=1, icycle=100 + k, sender=sender,
                                                   membership=1 << sender,
                                                   tc=(30_000 - 550) << 16))
    sw.advance(30_000.0)
    full = sw.counters[("SYNC_REJECT", sm.REJ["RELAY_FULL"])]
    late = sw.counters[("SYNC_REJECT", sm.REJ["RELAY_LATE"])]
    relays = [s for s in sw.sent if s.kind == "relay"]
    assert not sw.host_cuts
    assert full > 0 and len(relays) + late + full == 12 + short
    assert [s.pcf.sender for s in relays[:12]] == list(range(12))
    assert all(b.t_in - a.t_in >= span for a, b in zip(relays[:12], relays[1:12]))


# Networks of masters

def network(n_masters=4, ppm=None, cm_cfg=None, int_min=2, sync_min=2, stagger=False,
            **kw):
    cfg = cm_cfg or config(ports=(1 << max(n_masters, 8)) - 1, **kw)
    sw = sm.SyncSwitch(cfg)
    net = sm.Network({"a": sw})
    mc = sm.MasterConfig(L, D, AW, CD, int_min=int_min, sync_min=sync_min)
    ppm = ppm or [0.0] * n_masters
    masters = []
    for i in range(n_masters):
        port = i % 8
        delay = 700.0 * (i // 8) if stagger else 0.0
        m = sm.Master(i, mc, ppm=ppm[i], clock0=977.0 * i, send_delay=delay)
        net.add_master(m, "a", port)
        masters.append(m)
    return cfg, sw, net, masters


def run_cycles(net, n):
    net.run_until(net.now + n * L)


def test_coldstart_four_masters_to_stable():
    cfg, sw, net, masters = network(4, ppm=[40, -60, 100, -100])
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    run_cycles(net, 9)
    assert sw.state == sm.STABLE
    assert all(m.state == sm.STABLE for m in masters)
    assert [s for _, s in sw.states] == [sm.LISTEN, sm.TENTATIVE, sm.STABLE]
    # master 0 coldstarts, the others acknowledge
    assert [s for _, s in masters[0].states][:4] == [sm.LISTEN, sm.CS_SENT, sm.CS_WAIT,
                                                    sm.TENTATIVE]
    assert [s for _, s in masters[1].states][:3] == [sm.LISTEN, sm.ACKED, sm.TENTATIVE]
    worst = 0.0
    for c in range(20):
        run_cycles(net, 1)
        worst = max(worst, net.spread(net.now))
    assert worst < 2 * 100e-6 * L * 2 + 1
    assert not any(k[0] == "SYNC_CLIQUE" for k in sw.counters)


def test_sixteen_masters_drift_precision():
    ppm = [(-100 + 200 * i / 15) for i in range(16)]
    cfg, sw, net, masters = network(16, ppm=ppm, stagger=True, int_min=3, sync_min=3)
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    run_cycles(net, 12)
    assert sw.state == sm.STABLE and all(m.state == sm.STABLE for m in masters)
    spreads = []
    for c in range(30):
        run_cycles(net, 1)
        spreads.append(net.spread(net.now))
    assert max(spreads) < 2 * 100e-6 * L + 1.0, spreads


def test_master_outside_window_does_not_move_median():
    cfg, sw, net, masters = network(5)
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    run_cycles(net, 10)
    assert sw.state == sm.STABLE
    masters[4].go_rogue(net.now, -(AW / 2 + 150))
    t_set = net.now
    before = dict(sw.counters)
    corr_before = len(sw.corrections)
    run_cycles(net, 3)
    late = [w for w in net.wire if w[3] == "in" and w[4].sender == 4 and t_set < w[0] <= net.now - D]
    assert sw.counters[("SYNC_WINDOW", 4)] - before.get(("SYNC_WINDOW", 4), 0) == len(late)
    assert sw.state == sm.STABLE
    # the median of the other four is about zero, the late one never moves it
    assert all(abs(c) < 2 * sm.Q8 for _, c in sw.corrections[corr_before:])
    assert (sw.seen_reg >> 16) == 1 << 4 and sw.seen_reg & 0xFFFF == 0xF
    # and early
    masters[4].corr += 2 * (AW / 2 + 150)
    count = sw.counters[("SYNC_WINDOW", 4)]
    run_cycles(net, 2)
    assert sw.counters[("SYNC_WINDOW", 4)] == count + 2 and sw.state == sm.STABLE


def test_synchronous_clique_then_reintegration():
    cfg, sw, net, masters = network(4, int_min=3, sync_min=3)
    cfg.sync_min = 3
    cfg.int_min = 3
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    run_cycles(net, 10)
    assert sw.state == sm.STABLE
    for m in masters[:2]:
        m.silent = True
    run_cycles(net, 2)
    assert sw.counters[("SYNC_CLIQUE", 0)] >= 1
    for m in masters[:2]:
        m.silent = False
    run_cycles(net, 14)
    assert sw.state == sm.STABLE and all(m.state == sm.STABLE for m in masters)


def test_asynchronous_clique():
    cfg, sw, net, masters = network(5)
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    run_cycles(net, 10)
    assert sw.state == sm.STABLE
    # three masters move to another time line, two stay on the switch's
    for m in masters[2:]:
        m.go_rogue(net.now, 700)
    run_cycles(net, 2)
    assert sw.counters[("SYNC_CLIQUE", 1)] == 1
    assert sw.seen_reg == 0x3 | (0x1C << 16)
    assert [s for _, s in sw.states][-1] == sm.LISTEN
    # it reintegrates on the larger time line
    run_cycles(net, 1)
    assert sw.state == sm.STABLE


def test_ack_while_listening_is_dropped_by_masters():
    """sync_ack_while_listening: an acknowledge reaching a listening master
    or one that has just sent its coldstart changes nothing."""
    mc = sm.MasterConfig(L, D, AW, CD)
    m = sm.Master(1, mc)
    m.power_up(0.0)
    m.deliver(3_000.0, sm.Pcf(ptype=2, icycle=1, sender=2, membership=4).data())
    m.advance(5_000.0)
    assert m.state == sm.LISTEN
    m.advance(m.real(2 * L) + 1)
    while m.state != sm.CS_SENT:
        m.advance(m.next_time())
    t = m.states[-1][0]
    m.deliver(t + 100, sm.Pcf(ptype=2, icycle=7, sender=2, membership=4).data())
    m.advance(t + 2_000)
    assert m.state == sm.CS_SENT


def test_coldstart_after_ack_keeps_the_first():
    """sync_coldstart_after_ack"""
    mc = sm.MasterConfig(L, D, AW, CD)
    m = sm.Master(1, mc)
    m.power_up(0.0)
    m.deliver(3_000.0, sm.Pcf(ptype=1, icycle=0, sender=2, membership=4).data())
    m.advance(4_600.0)
    assert m.state == sm.ACKED
    clock = m.cluster(5_000.0)
    m.deliver(5_000.0, sm.Pcf(ptype=1, icycle=0, sender=3, membership=8).data())
    m.advance(6_600.0)
    assert m.state == sm.ACKED and abs(m.cluster(5_000.0) - clock) < 1e-6


def test_coldstart_while_synchronized():
    """sync_coldstart_while_synchronized: stable nodes and the switch drop
    coldstart and acknowledge frames; a tentative master follows the newer
    coldstart."""
    cfg, sw, net, masters = network(4)
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    run_cycles(net, 10)
    assert sw.state == sm.STABLE
    t = net.now + 3_000
    for frame in (sm.Pcf(ptype=1, icycle=0, sender=3, membership=8),
                  sm.Pcf(ptype=2, icycle=4, sender=3, membership=8)):
        sw.receive(t, 3, frame.data())
        t += 800
    run_cycles(net, 2)
    assert sw.state == sm.STABLE
    mc = sm.MasterConfig(L, D, AW, CD)
    m = sm.Master(1, mc)
    m.power_up(0.0)
    m.goto(0.0, sm.TENTATIVE)
    m.deliver(3_000.0, sm.Pcf(ptype=1, icycle=0, sender=2, membership=4).data())
    m.advance(4_600.0)
    assert m.state == sm.ACKED


def test_staggered_restart_reaches_stable():
    """sync_staggered_restart: two masters restart a cycle after the other
    two; a tentative node follows the newer coldstart and all end stable."""
    cfg, sw, net, masters = network(4)
    sw.enable(0.0)
    for i, m in enumerate(masters):
        m.power_up(0.0 if i < 2 else 1.5 * L)
    for m in masters[2:]:
        m.listen_cycles = 1
    run_cycles(net, 25)
    assert sw.state == sm.STABLE and all(m.state == sm.STABLE for m in masters)


def test_clique_resolved_within_three_cycles():
    """sync_clique_bound: two masters tentative on a second time line next
    to the switch and the other two leave it by the tentative timeout within
    three integration cycles."""
    cfg, sw, net, masters = network(4, int_min=2, sync_min=2)
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    run_cycles(net, 10)
    assert sw.state == sm.STABLE
    for m in masters[2:]:
        m.goto(net.now, sm.TENTATIVE)
        m.set_cluster(net.now, m.cluster(net.now) + 3 * L / 4)
        m._realign(net.now)
    start = net.now
    run_cycles(net, 3)
    back = [t for t, s in masters[2].states if s == sm.LISTEN and t > start]
    assert back and back[0] - start <= 3 * L


def test_switch_never_relays_after_permanence():
    """sync_switch_timing_fault: a PCF whose permanence point has passed
    when its relay could start is not forwarded."""
    cfg = config(cm=False, ports=0b11, cm_id=0x10)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    sw.receive(0.0, 0, pcf(ptype=3, icycle=0, sender=0, membership=1, tc=(D - 50) << 16))
    sw.receive(0.0, 1, pcf(ptype=3, icycle=0, sender=1, membership=2))
    sw.advance(3_000.0)
    relays = [s for s in sw.sent if s.kind == "relay"]
    assert [s.pcf.sender for s in relays] == [1]
    assert sw.counters[("SYNC_REJECT", sm.REJ["RELAY_LATE"])] == 1


def test_register_table():
    rows = sm.register_table()
    assert len(rows) == 17 + 16
    addrs = [r[0] for r in rows]
    assert addrs[0] == 0x800 and addrs[-1] == 0x88C
    assert len(sm.unlisted_addresses()) == 64 - len(rows)
    assert all(0x800 <= a < 0x900 for a in sm.unlisted_addresses())


def test_parameter_limits_of_the_tests():
    for ln, d, aw, cd, cm in ((L, 1_500, AW, CD, True), (16_000, 1_500, 400, 200, False),
                              (100_000, 16_000, 1_000, 256, True)):
        cfg = config(icycle_len=ln, max_delay=d, accept=aw, comp_delay=cd, cm=cm)
        assert cfg.limits_ok()
    assert not config(icycle_len=10_000, max_delay=1_500, cm=False).limits_ok()


def test_rate_adjustment_step():
    cfg = config(rate_en=True, rate_shift=13)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    sw._step(100.0, -256)
    assert sw.tb.adj == (-256 << 24) >> 13
    for i in itertools.count():
        sw._step(200.0 + 10 * i, -256 * 1000)
        if i > 10:
            break
    assert sw.tb.adj == -(cfg.tb_rate >> P["SYNC_RATE_LIMIT_SHIFT"])


def test_listening_candidate_window():
    """A compression master in listening integrates at the close of the
    candidate window, 24 core cycles after its end AW after the first
    permanence point, on the median of every frame in it; a candidate with
    too few senders is dropped and the next frame opens a new one."""
    cfg = config(int_min=3, ports=0)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    # cycle 0 frames: two senders only, so the candidate is dropped
    for s in (0, 1):
        sw.receive(1_000.0 + 50 * s, s, pcf(ptype=3, icycle=0, sender=s, membership=1 << s))
    sw.advance(9_000.0)
    assert sw.state == sm.LISTEN
    # cycle 1: four senders, the last 300 ns after the first, one outside AW
    times = {0: 11_000.0, 1: 11_100.0, 2: 11_300.0, 3: 11_000.0 + AW + 50}
    for s, t in times.items():
        sw.receive(t, s, pcf(ptype=3, icycle=1, sender=s, membership=1 << s))
    close = 11_000.0 + D + AW + sm.CLOSE_MARGIN_CYCLES * sm.CORE_NS
    sw.advance(close - 1)
    assert sw.state == sm.LISTEN
    sw.advance(close + 1)
    assert sw.state == sm.STABLE
    # the median of the three in the window (0, 100 and 300 ns after the
    # first; k = 3 drops one at each end) is the middle one, and it lands on
    # cycle 1's scheduled receive point
    assert abs(sw.tb.cluster(11_100.0 + D) - (L + D)) < 0.01
    assert sw.tb.cycle == 1


# Rules of CORR_EN, RESTART, the integration cycle and released slots

def integrating_switch(n_masters=4, **kw):
    """A compression master and masters stable on one time line 300 ns
    after the switch's cycle starts."""
    kw.setdefault("members", (1 << n_masters) - 1)
    cfg = config(ports=0xFF, **kw)
    sw = sm.SyncSwitch(cfg)
    net = sm.Network({"a": sw})
    mc = sm.MasterConfig(L, D, AW, CD)
    masters = []
    for i in range(n_masters):
        m = sm.Master(i, mc)
        net.add_master(m, "a", i)
        m.t_on = 0.0
        m.state = sm.STABLE
        m.set_cluster(L + 300.0, L)
        m._realign(0.0)
        masters.append(m)
    sw.enable(0.0)
    return cfg, sw, net, masters


def test_integration_without_corr_en_leaves_cluster_time():
    """With CORR_EN clear and TT enabled the switch integrates and runs its
    states on the masters' time line, but its cluster time never moves and
    no load is refused."""
    cfg, sw, net, masters = integrating_switch(corr_en=False, tt_en=True)
    run_cycles(net, 6)
    assert sw.state == sm.STABLE
    assert not sw.tb.refused and not sw.corrections
    assert not [e for e in sw.log if e[1] == "CORR_REFUSED"]
    assert abs(sw.tb.switch_cluster(net.now) - net.now) < 1e-6
    # the masters' cycles start 300 ns after the switch's
    assert abs(sw.tb.unit_ahead + 300.0) < 1.0
    compressed = [s.pcf for s in sw.sent if s.kind == "compressed"]
    assert compressed and all(p.membership == 0xF for p in compressed)


def test_integration_with_corr_en_refused_while_tt():
    cfg, sw, net, masters = integrating_switch(tt_en=True)
    run_cycles(net, 2)
    assert sw.tb.refused and sw.state == sm.LISTEN
    assert [e for e in sw.log if e[1] == "CORR_REFUSED"]


def test_restart_while_disabled_does_nothing():
    cfg = config()
    sw = sm.SyncSwitch(cfg)
    sw.restart(10.0)
    assert sw.state == sm.DISABLED and not sw.counters
    sw.enable(20.0)
    sw.restart(20.0)
    assert sw.state == sm.LISTEN and sw.counters == {("SYNC_STATE", sm.LISTEN): 1}


def test_integration_cycle_members_and_later_frame():
    """Permanence points at -300, +40, +90, +130 and +205 ns: the candidate
    opened by the first has its window up to +100 and closes 24 core cycles
    later. The frame at +130 comes between, so it is neither a member nor
    counted; the one at +205, after the close but within AW/2 of the median
    (+40), is out of schedule on the next cycle's line. The compressed frame
    of the integration cycle carries the three members."""
    cfg, sw, net, masters = integrating_switch(members=0x1F, n_masters=5)
    for m, late in zip(masters, (-300.0, 40.0, 90.0, 205.0, 130.0)):
        m.go_rogue(0.0, -late)
    run_cycles(net, 1.5)
    members = [s.pcf.membership for s in sw.sent if s.kind == "compressed"]
    assert members[0] == 0x7
    assert sw.counters[("SYNC_WINDOW", 3)] == 1
    assert sw.counters[("SYNC_WINDOW", 4)] == 0
    run_cycles(net, 2.5)
    assert sw.state == sm.STABLE


def test_slot_free_at_its_release():
    """A second PCF of a sender captured just after the first one's
    permanence point is accepted."""
    cfg = config(max_delay=1_000)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    sw.receive(0.0, 0, pcf(ptype=3, icycle=0, sender=0, membership=1))
    sw.advance(1_000.0 + 2 * sm.CORE_NS)
    assert not sw.slots
    t_rx = 1_000.0 + 2 * sm.CORE_NS - (8 + 60 + 4) * 8.0 - cfg.capture_latency
    sw.receive(t_rx, 0, pcf(ptype=3, icycle=0, sender=0, membership=1))
    sw.advance(1_100.0)
    assert sw.counters[("SYNC_REJECT", sm.REJ["DUPLICATE"])] == 0
    assert sw.counters[("SYNC_ACCEPT", 0)] == 2


def test_coldstart_without_corr_en_skips_first_check():
    """The close of the cycle in which the switch turns tentative on an
    acknowledge counts no cycle, with or without CORR_EN. Without CORR_EN
    the cluster time never moves."""
    timers = {}
    for corr in (True, False):
        cfg, sw, net, masters = network(4, corr_en=corr)
        sw.enable(0.0)
        for m in masters:
            m.power_up(0.0)
        while sw.state != sm.TENTATIVE:
            net.run_until(net.now + 100.0)
        net.run_until(net.now + AW)
        timers[corr] = (sw.timer, sw.good)
        run_cycles(net, 8)
        assert sw.state == sm.STABLE and all(m.state == sm.STABLE for m in masters)
        if not corr:
            assert abs(sw.tb.switch_cluster(net.now) - net.now) < 1e-6
    assert timers == {True: (cfg.tentative, 0), False: (cfg.tentative, 0)}


# Tentative after the switch's own coldstart

ACK_L, ACK_D = 12_000, 2_000


def own_coldstart_round(tentative, int_senders, cycles=None):
    """The switch (CS_EN) sends its coldstart in cycle 0, senders 0 to 2
    acknowledge it in cycle 1 on its time line, and int_senders send
    integration frames from cycle 2 on. Returns the switch and its state
    changes as (cycle, state)."""
    cfg = config(cs_en=True, listen=2, tentative=tentative, stable=2, int_min=2, sync_min=2,
                 members=0x7, icycle_len=ACK_L, max_delay=ACK_D, accept=400)
    assert cfg.limits_ok()
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    t = 0.0
    while sw.state != sm.CS_SENT:
        t += 100.0
        sw.advance(t)
        assert t < 5 * ACK_L, "no coldstart of its own"
    changes = []
    last = sw.state
    cycles = cycles or tentative + 4
    for n in range(1, cycles):
        ptype, senders = (sm.CA, (0, 1, 2)) if n == 1 else (sm.INT, int_senders)
        t_rx = sw.tb.real(n * ACK_L + 20.0)
        sw.advance(t_rx)
        for s in senders:
            sw.receive(t_rx, s, pcf(ptype=ptype, icycle=n, sender=s, membership=1 << s))
        end = sw.tb.real((n + 1) * ACK_L - 10.0)
        while t < end:
            t = min(t + 50.0, end)
            sw.advance(t)
            if sw.state != last:
                last = sw.state
                changes.append((sw.tb.cycle, sw.state))
        if sw.state == sm.LISTEN:
            break
    return sw, changes


def test_tentative_on_acknowledge_counts_from_the_next_cycle():
    """One sender from cycle 2 on: the bad cycles are 2 to 1 + t, so the
    switch is listening in cycle 1 + t, with no clique counted."""
    for tentative in range(1, 6):
        sw, changes = own_coldstart_round(tentative, (0,))
        assert changes == [(1, sm.CS_WAIT), (1, sm.TENTATIVE), (1 + tentative, sm.LISTEN)], \
            (tentative, changes)
        assert not any(k[0] == "SYNC_CLIQUE" for k in sw.counters)


def test_tentative_one_stays_through_the_acknowledge_cycle():
    """TENTATIVE 1 and three senders from cycle 2 on: the switch stays
    tentative through cycle 1 and is stable after two good cycles."""
    for tentative in (1, 2, 3):
        sw, changes = own_coldstart_round(tentative, (0, 1, 2), cycles=6)
        assert changes == [(1, sm.CS_WAIT), (1, sm.TENTATIVE), (3, sm.STABLE)], changes


def test_master_tentative_from_acknowledge_checks_next_cycle():
    """A master that acknowledges goes tentative as its acknowledge leaves
    and runs its first check in the cycle after."""
    cfg, sw, net, masters = network(4)
    sw.enable(0.0)
    for m in masters:
        m.power_up(0.0)
    acker = masters[1]
    while acker.state != sm.TENTATIVE:
        net.run_until(net.now + 50.0)
    assert acker.check_at is None and acker.timer == acker.cfg.tentative
    boundary = acker.real(acker.next_b)
    net.run_until(boundary - 10.0)
    assert acker.state == sm.TENTATIVE and acker.timer == acker.cfg.tentative


def test_follower_first_close_after_compressed_frame_is_unchecked():
    """A switch that is not the compression master integrates on a
    compressed frame with CORR_EN set; the close of that cycle runs no
    check, and the next close without a compressed frame is a clique."""
    cfg = config(cm=False, members=0x0F, cm_id=0x10, cm_ports=1 << 8, int_min=2, sync_min=2)
    sw = sm.SyncSwitch(cfg)
    sw.enable(0.0)
    sw.advance(1_000.0)
    sw.receive(1_000.0, 8, pcf(ptype=3, icycle=4, sender=0x10, membership=0x0F))
    sw.advance(1_000.0 + D + 10.0)
    assert sw.state == sm.STABLE and sw.skip_check
    sw.advance(sw.tb.real(4 * L + 2 * D + AW + CD) + 10.0)
    assert sw.state == sm.STABLE and not sw.skip_check
    sw.advance(sw.tb.real(5 * L + 2 * D + AW + CD) + 10.0)
    assert sw.state == sm.LISTEN
    assert sw.counters[("SYNC_CLIQUE", P["SYNC_CLIQUE_SYNCHRONOUS"])] == 1
