"""Self-tests of the reference model against the worked examples of the
unit pages and a few end-to-end cases."""

import itertools
import random
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import als_model as am  # noqa: E402
import frames  # noqa: E402
from vh import P  # noqa: E402

SRC = "02:00:00:00:10:01"
DST = "02:00:00:00:20:02"


def test_hash_places_spread():
    key = (5 << 48) | 0x0123456789AB
    h0, h1 = am.hash_buckets(key)
    b = [(key >> (8 * i)) & 0xFF for i in range(8)]
    assert h0 == b[0] ^ b[1] ^ b[2] ^ b[3] ^ b[4] ^ b[5] ^ b[6] ^ b[7]
    table = am.HashTable()
    places = [table.insert(am.HashEntry(dmac=0x0123456789AB, vid=v)) for v in range(20)]
    assert None not in places and len(set(places)) == 20


def test_window_example():
    cfg = am.Config()
    cfg.icycle_len = 100_000
    cfg.hash.insert(am.HashEntry(DST, klass=P["CLASS_TT"], flow=3))
    cfg.flows[0][3] = am.FlowEntry(win_start=300_000, win_end=300_500, period_log2=2,
                                   tt_mask=1 << 1)
    m = am.SwitchModel(cfg)
    rx = m.receive(0, frames.build(DST, SRC, tag=(0, 4, 1)), 7 * 100_000 + 30)
    m.run_until(800_000)
    assert rx.lookup["drop"] is None
    rx = m.receive(0, frames.build(DST, SRC, tag=(0, 8, 2)), 9 * 100_000 + 30)
    m.run_until(1_000_000)
    assert rx.lookup["drop"] == "window"
    assert m.counter("CEV_FLOW_WINDOW", 3) == 1


def test_due_period_example():
    assert am.due_period(0x1_0203, 3, 1, 0xF8) == 0x1_0200 & 0x1FF
    assert am.due_period(0x1_0203, 3, 0, None) == 0x1_0200 & 0x1FF


def tt_setup(window=16, k=0, lag=0, race=0, hold=1 << 1, es=0, port_hold=0):
    cfg = am.Config()
    cfg.icycle_len = 100_000
    cfg.seq_window = window
    cfg.tt_en = True
    cfg.port_es = es
    cfg.port_hold = port_hold
    cfg.hash.insert(am.HashEntry(DST, klass=P["CLASS_TT"], flow=7))
    cfg.flows[0][7] = am.FlowEntry(win_start=0, win_end=99_999, period_log2=k, lag=lag,
                                   tt_mask=hold, race_mask=race)
    return cfg


def test_sequence_wrap():
    cfg = tt_setup(window=4, hold=0, race=1 << 1)
    m = am.SwitchModel(cfg)
    t = 1000.0
    for seq in (65534, 65535, 0, 1, 2):
        m.receive(0, frames.build(DST, SRC, tag=(0, 0, seq)), t)
        t += 2000
    m.receive(2, frames.build(DST, SRC, tag=(1, 0, 65535)), t)
    m.run_until(t + 10_000)
    assert m.counter("CEV_FLOW_ACCEPT", 7) == 5
    assert m.counter("CEV_FLOW_STALE", 7) == 1
    seqs = [c.seq for c in m.out[1]]
    assert seqs == [65534, 65535, 0, 1, 2]
    assert all(frames.parse(c.data).kind == 1 for c in m.out[1])


def test_flood_and_counters():
    cfg = am.Config()
    m = am.SwitchModel(cfg)
    data = frames.build("02:00:00:00:99:99", SRC, payload=frames.filler(1, 100))
    m.receive(0, data, 1000.0)
    m.run_until(100_000)
    ports = sorted(p for p in range(11) if m.out[p])
    assert ports == list(range(1, 10))
    assert m.counter("CEV_LOOKUP_MISS", 0) == 1
    # receive bytes are stored lengths, transmit bytes carry the FCS
    assert m.sums[(P["CEV_RX_OK"], 0)] == len(data)
    assert m.sums[(P["CEV_TX_OK"], 1)] == len(data) + 4
    assert m.free_cells() == P["CELLS"] - P["ALL_PORTS"]
    assert all(m.out[p][0].data == data for p in ports)


def test_tt_dispatch_and_race():
    cfg = tt_setup(race=1 << 8, hold=(1 << 1) | (1 << 8))
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 50_000), am.SchedEntry(8, 7, 0, 60_000)]
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, tag=(0, 1, 5)), 100_000 + 1000)
    m.run_until(300_000)
    race = [c for c in m.out[8] if c.launch is None]
    tt8 = [c for c in m.out[8] if c.launch is not None]
    tt1 = m.out[1]
    assert len(race) == 1 and frames.parse(race[0].data).kind == 1
    assert [c.launch for c in tt8] == [160_000]
    assert [c.launch for c in tt1] == [150_000]
    assert frames.parse(tt1[0].data).kind == 0
    assert m.counter("CEV_TT_MISS", 1) == 2   # periods 0 and 2 had no frame
    assert m.counter("CEV_TT_MISS", 8) == 2


def test_duplicate_and_late():
    cfg = tt_setup(hold=1 << 1)
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 50_000)]
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, tag=(0, 1, 5)), 100_000 + 1000)
    m.receive(2, frames.build(DST, SRC, tag=(1, 1, 5)), 100_000 + 3000)
    m.receive(2, frames.build(DST, SRC, tag=(1, 1, 6)), 100_000 + 70_000)
    m.run_until(400_000)
    assert m.counter("CEV_FLOW_DUP", 7) == 1
    assert m.counter("CEV_FLOW_LATE", 7) == 1
    assert [c.seq for c in m.out[1]] == [5]


def test_end_system_port_keeps_order():
    es = 1 << 3
    cfg = tt_setup(k=0, lag=1, hold=es, es=es)
    cfg.qlim_cells[(3, P["QTYPE_RACE"])] = 0
    cfg.sched[0] = [am.SchedEntry(3, 7, 0, 60_000)]
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, tag=(1, 1, 10)), 100_000 + 50_000)
    m.run_until(180_000)
    cfg.qlim_cells[(3, P["QTYPE_RACE"])] = 0x40
    m.receive(0, frames.build(DST, SRC, tag=(1, 2, 11)), 200_000 + 50_000)
    m.run_until(500_000)
    assert [c.seq for c in m.out[3]] == [10, 11]


def test_guard_holds_best_effort():
    cfg = tt_setup(hold=1 << 1)
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 20_000)]
    cfg.hash.insert(am.HashEntry("02:00:00:00:30:03", mask=1 << 1))
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, tag=(0, 1, 1)), 100_000 + 1000)
    be = frames.build("02:00:00:00:30:03", SRC, length=1500)
    m.receive(2, be, 100_000 + 8000)
    m.run_until(300_000)
    labels = [(c.label, c.start) for c in m.out[1]]
    assert labels[0][0] == "TT" and labels[0][1] == 120_000
    assert labels[1][0] == "BE" and labels[1][1] >= 120_000


def test_tt_frame_held_for_the_tt_mask():
    # the reserved bits (the former hold mask) name port 8 and have no effect
    cfg = tt_setup(hold=1 << 1)
    cfg.flows[0][7].reserved = 1 << 8
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 50_000), am.SchedEntry(8, 7, 0, 60_000)]
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, tag=(0, 1, 5)), 100_000 + 2000)
    m.run_until(190_000)
    assert [c.launch for c in m.out[1]] == [150_000]
    assert m.out[8] == []
    # the slot of period 1 matches, and port 8 is not pending there
    assert m.counter("CEV_TT_MISS", 8) == 1
    assert m.counter("CEV_TT_MISS", 1) == 1


def test_tt_frame_held_for_every_port_of_the_tt_mask():
    cfg = tt_setup(hold=(1 << 1) | (1 << 8) | (1 << am.HOST))
    cfg.flows[0][7].reserved = 1 << 1
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 50_000), am.SchedEntry(8, 7, 0, 60_000)]
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, tag=(0, 1, 5)), 100_000 + 2000)
    m.run_until(190_000)
    assert [c.launch for c in m.out[1]] == [150_000]
    assert [c.launch for c in m.out[8]] == [160_000]
    # the host is never held for; it gets its copy at once
    (host,) = m.out[am.HOST]
    assert host.launch is None and host.qtype == P["QTYPE_RACE"]
    assert m.counter("CEV_FLOW_ACCEPT", 7) == 1


def test_flow_entry_reserved_bits():
    fe = am.FlowEntry(tt_mask=1 << 3, race_mask=1 << 9, reserved=0x7FF)
    assert (fe.word() >> 101) & 0x7FF == 0x7FF
    assert (fe.word() >> 79) & 0x7FF == 1 << 3
    assert (am.FlowEntry(gap=5, reserved=0x401).word(rc=True) >> 101) == 0x401


def start_order_passes(starts, gap, burst):
    """Passes of frames looked up in start order, by the TAT rule."""
    tau = (max(burst, 1) - 1) * gap
    tat = None
    out = []
    for t in starts:
        conforms = gap == 0 or tat is None or t + tau >= tat
        if conforms:
            tat = max(t, tat if tat is not None else t) + gap
        out.append(conforms)
    return out


def keeps_gap_and_burst(starts, gap, burst):
    """Every two frames k apart in start order start k x G - tau apart."""
    tau = (max(burst, 1) - 1) * gap
    starts = sorted(starts)
    return all(b - a >= k * gap - tau
               for i, a in enumerate(starts) for k, b in enumerate(starts[i + 1:], 1))


class PlacedPolicer:
    """The rule from the specification, kept apart from the model: a frame
    passes when the flow's passed frames with it added keep the gap and
    burst, unless it started before a released frame of its flow or is
    looked up 4,096 ns or more after its start. The latest 30 passed frames
    of all flows are kept in lookup order. Times are not wrapped."""

    def __init__(self):
        self.passed = {}
        self.kept = []
        self.released = {}

    def police(self, flow, t, gap, burst, at=None):
        at = t if at is None else at
        stale = at - t >= 4096 or t < self.released.get(flow, t)
        if stale:
            return gap == 0
        starts = self.passed.setdefault(flow, [])
        if gap and not keeps_gap_and_burst(starts + [t], gap, burst):
            return False
        starts.append(t)
        self.kept.append((flow, t))
        if len(self.kept) > 30:
            old, start = self.kept.pop(0)
            self.released[old] = max(self.released.get(old, start), start)
        return True


def test_police_gap_zero_takes_every_order():
    for burst in (0, 1, 2):
        m = am.SwitchModel()
        for t in (1000, 900, 950, 950, 2000, 10):
            assert m.police(1, t, 0, burst)


def test_police_first_frame():
    m = am.SwitchModel()
    assert m.police(1, 5_000, 300, 2)
    assert m.policer[1].starts == [5_000] and m.policer[1].tat(300) == 5_300


def test_police_example_frame_overtaken_by_two():
    # G = 10,000, B = 3, idle for 40 us; the 10G frames at 1,050 and 1,112
    # are looked up before the 1G frame at 1,000
    m = am.SwitchModel()
    assert m.police(1, 1_000 - 40_000, 10_000, 3)
    assert m.police(1, 1_050, 10_000, 3) and m.police(1, 1_112, 10_000, 3)
    assert m.policer[1].tat(10_000) == 21_050
    assert m.police(1, 1_000, 10_000, 3)
    assert m.policer[1].starts[1:] == [1_000, 1_050, 1_112]
    assert m.policer[1].tat(10_000) == 31_000
    # with B = 2 the 1G frame would leave the one at 1,112 short
    m = am.SwitchModel()
    assert m.police(1, 1_050, 10_000, 2) and m.police(1, 1_112, 10_000, 2)
    assert not m.police(1, 1_000, 10_000, 2)
    assert start_order_passes([1_000, 1_050, 1_112], 10_000, 2) == [True, True, False]


def test_police_example_neighbours_apart_in_every_order():
    # G = 40, B = 1: starts 0, 65 and 130 pass in every order of lookups
    for burst in (0, 1):
        for order in itertools.permutations((0, 65, 130)):
            m = am.SwitchModel()
            assert all(m.police(1, t, 40, burst) for t in order), (burst, order)
    # 0, 30 and 130 keep every pair but not the first neighbours
    for order in itertools.permutations((0, 30, 130)):
        m = am.SwitchModel()
        assert [m.police(1, t, 40, 1) for t in order].count(False) == 1


def test_police_example_late_frame_does_not_conform_in_its_place():
    # G = 100, B = 1: 20 + 0 < 100
    m = am.SwitchModel()
    assert m.police(1, 0, 100, 1) and m.police(1, 200, 100, 1)
    assert not m.police(1, 20, 100, 1)
    assert m.policer[1].starts == [0, 200]


def test_police_burst_in_start_order():
    # G = 1,000 and B = 3: tau = 2,000
    m = am.SwitchModel()
    assert [m.police(2, t, 1000, 3) for t in (0, 10, 20, 30)] == [True, True, True, False]
    assert m.policer[2].tat(1000) == 3000
    assert m.police(2, 1000, 1000, 3)
    assert m.policer[2].tat(1000) == 4000


def test_police_late_frame_before_one_passed():
    # the later frame decides alone: S + tau >= t + G
    m = am.SwitchModel()
    assert m.police(1, 1150, 100, 1) and m.police(1, 1000, 100, 1)
    assert m.policer[1].starts == [1000, 1150]
    m = am.SwitchModel()
    assert m.police(1, 1150, 100, 1) and not m.police(1, 1100, 100, 1)
    assert m.policer[1].starts == [1150]
    # a burst of 2 lets the late frame in closer than the gap
    m = am.SwitchModel()
    assert m.police(1, 1150, 300, 2) and m.police(1, 1000, 300, 2)
    assert m.policer[1].tat(300) == 1600


def test_police_late_frame_would_leave_a_later_one_short():
    # G = 100, B = 2: 30 conforms after 0, but 80 would then be short of
    # its gap, so the late frame is dropped and 80 keeps its place
    m = am.SwitchModel()
    assert m.police(1, 0, 100, 2) and m.police(1, 80, 100, 2)
    assert not m.police(1, 30, 100, 2)
    assert m.policer[1].starts == [0, 80]
    # in start order the third frame is the one dropped
    m = am.SwitchModel()
    assert [m.police(1, t, 100, 2) for t in (0, 30, 80)] == [True, True, False]
    # the frame left short can be further on: 0, 100 and 150 pass, and 30
    # conforms after 0 and keeps 100 in line, but leaves 150 short
    m = am.SwitchModel()
    assert all(m.police(1, t, 100, 2) for t in (0, 100, 150))
    assert not m.police(1, 30, 100, 2)
    assert m.policer[1].starts == [0, 100, 150]
    assert m.police(1, 300, 100, 2)


def test_police_frame_overtaken_by_two_is_judged_in_its_place():
    # G = 100, B = 4: 20 passes after 50 and 130 were looked up, as in
    # start order
    for order in itertools.permutations((20, 50, 130)):
        m = am.SwitchModel()
        assert all(m.police(1, t, 100, 4) for t in order), order
        assert m.policer[1].starts == [20, 50, 130]


def test_police_frame_at_the_start_of_a_passed_one():
    m = am.SwitchModel()
    assert m.police(1, 0, 100, 2) and m.police(1, 150, 100, 2)
    assert m.police(1, 0, 100, 2)
    assert m.policer[1].starts == [0, 0, 150] and m.policer[1].tat(100) == 300


def test_police_burst_zero_and_one_alike():
    rng = random.Random(11)
    for _ in range(100):
        starts = [rng.randrange(0, 2_000) for _ in range(12)]
        verdicts = []
        for burst in (0, 1):
            m = am.SwitchModel()
            verdicts.append([m.police(1, t, 150, burst) for t in starts])
        assert verdicts[0] == verdicts[1]


def test_police_frame_overtaken_by_many():
    # a 1G frame at 0 looked up after seven 10G frames and two host frames
    # of its flow, G = 58: with B = 7 every frame conforms in start order
    fast = sorted([2 + 64 * n for n in range(4)] + [26 + 64 * n for n in range(3)] + [50, 150])
    assert all(start_order_passes([0] + fast, 58, 7))
    m = am.SwitchModel()
    assert all(m.police(1, t, 58, 7) for t in fast + [0])
    # with B = 6 only the frame at 154 does not conform in start order, and
    # all but the 1G frame keep the rule, so the 1G frame is the one dropped
    # whether it is looked up before or after the frame at 194
    verdicts = start_order_passes([0] + fast, 58, 6)
    assert [t for t, ok in zip([0] + fast, verdicts) if not ok] == [154]
    m = am.SwitchModel()
    assert [m.police(1, t, 58, 6) for t in fast + [0]] == [True] * len(fast) + [False]
    m = am.SwitchModel()
    order = [t for t in fast if t != 194] + [0, 194]
    assert [m.police(1, t, 58, 6) for t in order] == [True] * (len(fast) - 1) + [False, True]
    # with B = 7 and a second 1G frame at 166 looked up last, that frame
    # alone does not conform in start order and is dropped
    verdicts = start_order_passes(sorted([0, 166] + fast), 58, 7)
    assert [t for t, ok in zip(sorted([0, 166] + fast), verdicts) if not ok] == [166]
    m = am.SwitchModel()
    assert [m.police(1, t, 58, 7) for t in fast + [0, 166]] == [True] * (len(fast) + 1) + [False]


def test_police_lookup_limit():
    m = am.SwitchModel()
    assert m.police(1, 10_000, 100, 1, at=10_000 + 4_095)
    assert not m.police(1, 10_200, 100, 1, at=10_200 + 4_096)
    assert m.policer[1].starts == [10_000]
    # a frame that would conform is dropped as well, and with G = 0 it
    # passes without going into the state
    assert not m.police(1, 30_000, 100, 1, at=40_000)
    assert m.police(1, 30_000, 0, 1, at=40_000)
    assert m.policer[1].starts == [10_000]
    assert m.police(1, 30_000, 100, 1, at=30_300)


def test_police_latest_thirty_of_all_flows_are_kept():
    # flow 1 passes a frame at 1,000, then 29 frames of flows 2 to 30 pass
    m = am.SwitchModel()
    assert m.police(1, 1_000, 100, 4)
    assert all(m.police(f, 1_100, 100, 1) for f in range(2, 31))
    assert m.policer[1].released is None
    assert m.police(1, 900, 100, 4)
    m = am.SwitchModel()
    assert m.police(1, 1_000, 100, 4)
    assert all(m.police(f, 1_100, 100, 1) for f in range(2, 32))
    # the 31st passed frame releases the one of flow 1
    assert m.policer[1].released == 1_000 and len(m.rc_kept) == 30
    assert not m.police(1, 999, 100, 4)
    assert m.police(1, 999, 0, 4)
    assert m.policer[1].starts == [1_000]
    assert m.police(1, 1_000, 100, 4) and m.police(1, 1_050, 100, 4)


def test_police_released_frames_still_count():
    # G = 100, B = 1: the frame at 0 is released, and its TAT still holds
    m = am.SwitchModel()
    assert m.police(1, 0, 100, 1)
    assert all(m.police(f, 10, 100, 1) for f in range(2, 32))
    assert m.policer[1].released == 0
    assert not m.police(1, 50, 100, 1)
    assert m.police(1, 100, 100, 1)
    assert m.policer[1].base == 100 and m.policer[1].starts == [100]
    # a kept frame that started before the released one is passed over too
    m = am.SwitchModel()
    assert m.police(1, 300, 100, 3) and m.police(1, 100, 100, 3)
    assert all(m.police(f, 10, 100, 1) for f in range(2, 31))
    assert m.policer[1].released == 300
    assert not m.police(1, 200, 100, 3)
    assert not m.police(1, 299, 100, 3)
    assert m.police(1, 300, 100, 3)
    assert m.policer[1].base == 400 and m.policer[1].starts == [300]


def test_police_matches_the_rule_in_any_lookup_order():
    # Frames of two flows, most looked up up to 400 ns late and some up to
    # 6,000 ns; the passed ones keep the gap and burst, frames looked up in
    # start order follow the TAT rule, and every verdict matches the rule
    # with its limits.
    rng = random.Random(5)
    limits = Counter()
    for trial in range(300):
        gap = rng.choice((0, 50, 100, 250, 1000))
        burst = rng.randrange(0, 5)
        base = rng.choice((0, (1 << 48) - 5 * gap - 300))
        sends = []
        for t in rng.sample(range(0, 20 * max(gap, 50)), 50):
            late = rng.choice((0, rng.randrange(400), rng.randrange(400), rng.randrange(6000)))
            sends.append((rng.choice((1, 2)), t, t + late))
        m = am.SwitchModel()
        rule = PlacedPolicer()
        passed = {1: [], 2: []}
        for flow, t, at in sorted(sends, key=lambda s: s[2]):
            released = rule.released.get(flow)
            limits["late"] += at - t >= 4096
            limits["released"] += released is not None and t < released
            verdict = m.police(flow, (base + t) % (1 << 48), gap, burst,
                               at=(base + at) % (1 << 48))
            assert verdict == rule.police(flow, t, gap, burst, at=at), (trial, flow, t)
            if verdict:
                passed[flow].append(t)
        for starts in passed.values():
            assert gap == 0 or keeps_gap_and_burst(starts, gap, burst), trial
        starts = sorted(t for _, t, _ in sends)
        m = am.SwitchModel()
        verdicts = [m.police(3, (base + t) % (1 << 48), gap, burst) for t in starts]
        assert verdicts == start_order_passes(starts, gap, burst), trial
    assert limits["late"] > 100 and limits["released"] > 100, limits


def test_police_every_frame_conforming_in_start_order_passes_in_any_order():
    rng = random.Random(7)
    for trial in range(200):
        gap = rng.choice((20, 60, 200))
        burst = rng.randrange(0, 6)
        starts = sorted(rng.sample(range(0, 30 * gap), 20))
        conforming = [t for t, ok in zip(starts, start_order_passes(starts, gap, burst)) if ok]
        m = am.SwitchModel()
        assert all(m.police(1, t, gap, burst) for t in rng.sample(conforming, len(conforming)))


def test_police_across_the_time_wrap():
    top = (1 << 48) - 50
    m = am.SwitchModel()
    assert m.police(3, top, 100, 1)
    assert not m.police(3, top + 60, 100, 1)
    assert m.police(3, (top + 100) % (1 << 48), 100, 1)
    assert m.policer[3].starts == [top, 50] and m.policer[3].tat(100) == 150
    assert not m.police(3, top + 20, 100, 1)
    # late frames on both sides of the wrap, with later frames after it
    m = am.SwitchModel()
    assert m.police(3, top, 100, 2) and m.police(3, (top + 200) % (1 << 48), 100, 2)
    assert m.police(3, (top + 260) % (1 << 48), 100, 2)
    assert m.police(3, top + 40, 100, 2)
    assert m.policer[3].starts == [top, top + 40, 150, 210]
    assert m.policer[3].tat(100) == 350
    assert not m.police(3, (top + 100) % (1 << 48), 100, 2)
    assert m.police(3, (top + 400) % (1 << 48), 100, 2)
    # the lookup limit across the wrap
    assert not m.police(4, top, 100, 1, at=(top + 4_096) % (1 << 48))
    assert m.police(4, top, 100, 1, at=(top + 4_095) % (1 << 48))


def test_police_state_cleared_after_its_latest_frame():
    # the largest G + tau is below 2^40, so a clear changes no verdict
    gap, burst = (1 << 32) - 1, 255
    m = am.SwitchModel()
    assert m.police(1, 0, gap, burst) and m.police(1, 10, gap, burst)
    assert m.police(1, (1 << 41) - 1, gap, burst)
    assert m.policer[1].starts == [0, 10, (1 << 41) - 1]
    assert m.police(1, 1 << 42, gap, burst)
    assert m.policer[1].starts == [1 << 42]
    assert m.rc_kept == am.deque([(1, 1 << 42)])


def rc_frames(gap, burst, sends, until):
    """Frames of flow 9 to the host and port 5; sends: (port, start, stored
    length). Returns the model and the received frames in send order."""
    cfg = am.Config()
    cfg.hash.insert(am.HashEntry(DST, klass=P["CLASS_RC"], mask=(1 << am.HOST) | (1 << 5),
                                 flow=9))
    cfg.flows[0][9] = am.FlowEntry(gap=gap, burst=burst)
    m = am.SwitchModel(cfg)
    received = [m.receive(port, frames.build(DST, SRC, payload=frames.filler(n, length),
                                             length=length), float(t))
                for n, (port, t, length) in enumerate(sends)]
    m.run_until(until)
    return m, received


def rc_pair(gap, burst, offset):
    """A 114-byte frame from port 0 and, offset ns after its start, a
    60-byte frame of the same flow from port 8."""
    m, (slow, fast) = rc_frames(gap, burst, [(0, 10_000, 114), (8, 10_000 + offset, 60)],
                                30_000)
    return m, slow, fast


def test_rc_pair_looked_up_out_of_start_order():
    for offset in (0, 100, 210):
        m, slow, fast = rc_pair(0, 2, offset)
        # the 10G frame ends, and is looked up, before the 1G frame
        assert fast.key_time < slow.key_time and fast.t_eof < slow.t_eof
        assert m.counter("CEV_FLOW_POLICED", 9) == 0
        assert len(m.out[am.HOST]) == 2 and len(m.out[5]) == 2
    m, slow, fast = rc_pair(100, 1, 150)
    assert m.counter("CEV_FLOW_POLICED", 9) == 0
    m, slow, fast = rc_pair(300, 2, 150)
    assert m.counter("CEV_FLOW_POLICED", 9) == 0
    m, slow, fast = rc_pair(300, 1, 150)
    assert m.counter("CEV_FLOW_POLICED", 9) == 1
    assert slow.lookup["drop"] == "policed" and fast.lookup["drop"] is None
    assert m.errors == [(P["EEV_POLICED"], 0, 9)]


def test_rc_slow_frame_looked_up_after_fast_frames():
    # 300-byte 1G frame, then a 60-byte 10G frame 0 to 100 ns later, every
    # 40 us, with G = 10,000 and B = 2: all pass
    sends = []
    for n, offset in enumerate((0, 20, 40, 60, 80, 100)):
        sends += [(0, 10_000 + 40_000 * n, 300), (8, 10_000 + 40_000 * n + offset, 60)]
    m, received = rc_frames(10_000, 2, sends, 260_000)
    assert all(fast.key_time < slow.key_time for slow, fast in zip(received[::2], received[1::2]))
    assert m.counter("CEV_FLOW_POLICED", 9) == 0 and m.errors == []
    assert len(m.out[am.HOST]) == 12
    # A (10G), C (1,000 bytes, 1G) 20 ns later and D (10G) 200 ns after A,
    # every 20 us, with G = 100 and B = 0 or 1: C is dropped every time
    for burst in (0, 1):
        sends = []
        for n in range(6):
            start = 10_000 + 20_000 * n
            sends += [(8, start, 60), (0, start + 20, 1000), (8, start + 200, 60)]
        m, received = rc_frames(100, burst, sends, 150_000)
        assert all(d.key_time < c.key_time for c, d in zip(received[1::3], received[2::3]))
        assert [rx.lookup["drop"] for rx in received] == [None, "policed", None] * 6
        assert m.errors == [(P["EEV_POLICED"], 0, 9)] * 6
        assert len(m.out[am.HOST]) == 12


def test_rc_late_frames_judged_in_their_place():
    # G = 100, B = 2: 10G frames at 0 and 80, then the 1G frame at 30 would
    # leave the one at 80 short of its gap
    m, received = rc_frames(100, 2, [(8, 10_000, 60), (8, 10_080, 60), (0, 10_030, 60)],
                            20_000)
    assert received[2].key_time > received[1].key_time
    assert [rx.lookup["drop"] for rx in received] == [None, None, "policed"]
    assert m.policer[9].starts == [10_000, 10_080]
    # G = 100, B = 4: 10G frames at 50 (port 8) and 130 (port 9) are looked
    # up before the 1G frame at 20, which conforms in its place
    m, received = rc_frames(100, 4, [(8, 10_050, 60), (9, 10_130, 60), (0, 10_020, 60)],
                            20_000)
    assert received[2].key_time > received[1].key_time
    assert [rx.lookup["drop"] for rx in received] == [None, None, None]
    assert m.policer[9].starts == [10_020, 10_050, 10_130]


def overtaken_by_two(n, second):
    """Trial n of a 300-byte 1G frame X and 10G frames Y and Z after it,
    Z right behind Y on the same port in even trials and on the other
    port in odd ones."""
    x = 10_000 + 80_000 * n
    y = x + second(n)
    y_port = 8 + n % 2
    z_port, z = (y_port, y + 64) if n % 2 == 0 else (17 - y_port, y + 55 + 3 * n)
    return [(n % 6, x, 300), (y_port, y, 60), (z_port, z, 60)]


def test_rc_frame_overtaken_by_two_passes():
    # G = 10,000 and B = 3 with Y 20 to 60 ns after X, and G = 40 with B = 0
    # or 1 and Y 60 to 70 ns after X: X is looked up last and all three pass
    for gap, burst, second in ((10_000, 3, lambda n: 20 + 8 * n), (40, 0, lambda n: 60 + 2 * n),
                               (40, 1, lambda n: 60 + 2 * n)):
        sends = [s for n in range(6) for s in overtaken_by_two(n, second)]
        m, received = rc_frames(gap, burst, sends, 500_000)
        for x, y, z in zip(received[::3], received[1::3], received[2::3]):
            assert y.key_time < z.key_time < x.key_time
        assert [rx.lookup["drop"] for rx in received] == [None] * 18, (gap, burst)
        assert m.errors == [] and len(m.out[am.HOST]) == 18


def overtaken_by_many(first, late=False):
    """A 60-byte 1G frame at first, four 10G frames back to back on port 8
    and three on port 9 after it, and two host frames, all 60 bytes; with
    late, a second 1G frame 166 ns after the first."""
    sends = [(0, first, 60)]
    sends += [(8, first + 2 + 64 * n, 60) for n in range(4)]
    sends += [(9, first + 26 + 64 * n, 60) for n in range(3)]
    sends += [(am.HOST, first + 50, 60), (am.HOST, first + 150, 60)]
    if late:
        sends.append((3, first + 166, 60))
    return sorted(sends, key=lambda s: s[1])


def test_rc_frame_overtaken_by_many():
    # G = 58: with B = 7 every frame passes; with B = 6 the 1G frame at the
    # start is dropped, though in start order the 10G frame at 154 is; with
    # B = 7 and the second 1G frame, that one is dropped
    for burst, late, dropped in ((7, False, []), (6, False, [0] * 4), (7, True, [3] * 4)):
        sends = [s for n in range(4) for s in overtaken_by_many(10_000 + 40_000 * n, late)]
        m, received = rc_frames(58, burst, sends, 200_000)
        first = [rx for rx in received if rx.port == 0]
        assert all(rx.key_time < x.key_time for x in first for rx in received
                   if 0 < rx.t_sof - x.t_sof < 160)
        assert [rx.port for rx in received if rx.lookup["drop"]] == dropped
        assert all(rx.lookup["drop"] in (None, "policed") for rx in received)
        assert len(m.out[am.HOST]) == len(received) - len(dropped)


def test_icycle_length_change_restarts_the_grid():
    m = am.SwitchModel()
    m.cfg.icycle_len = 10_000
    m.run_until(35_000)
    m.change_icycle_len(16_000)
    assert m.cycle_of(35_044) == 2 and m.next_cycle_pulse == 3
    m.run_until(50_000)
    assert m.next_cycle_pulse == 4


def test_frame_across_a_backward_step_keeps_its_grid():
    cfg = am.Config()
    cfg.icycle_len = 4_096
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 9))
    m = am.SwitchModel(cfg)
    m.run_until(9_000)
    m.step_offset(10_000, -5 * 4_096)
    rx = m.receive(8, frames.build(DST, SRC, length=60), 9_990)
    m.run_until(20_000)
    assert rx.lookup["drop"] is None and not m.unsure_arrivals
    assert rx.lookup["cycle"] == -3 and m.counter("CEV_RX_OK", 8) == 1


def test_frame_older_than_three_cycles_is_dropped():
    cfg = am.Config()
    cfg.icycle_len = 4_096
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 2))
    m = am.SwitchModel(cfg)
    rx = am.Received(1, frames.build(DST, SRC, length=60), 1_000, 21_000, None, 0)
    rx.key_time = 1_000 + 4 * 4_096
    assert m.classify(rx)["drop"] == "old"
    assert m.counter("CEV_RX_DROP", 1) == 1 and not m.unsure_arrivals
    rx.key_time = 1_000 + 3 * 4_096 - 200
    assert m.classify(rx)["drop"] is None


def test_quota_and_reserves():
    cfg = am.Config()
    cfg.quota[P["CLASS_BE"]] = 0x800
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 1))
    m = am.SwitchModel(cfg)
    m.tx_blocked.add(1)
    cfg.qlim_cells[(1, P["QTYPE_BE"])] = 0xFFF
    t = 1000.0
    for i in range(120):
        m.receive(8, frames.build(DST, SRC, length=1500), t)
        t += 1300
    m.run_until(t + 10_000)
    stored = m.counter("CEV_RX_OK", 8)
    # 24 cells a frame; TT and PCF reserves and the pre-class reserves stay free
    assert stored == (P["CELLS"] - 11 - 256 - 64 - 17) // 24
    assert m.counter("CEV_RX_NOCELL", P["CLASS_BE"]) == 120 - stored


def test_quota_of_class():
    cfg = am.Config()
    cfg.quota[P["CLASS_BE"]] = 100
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 1))
    m = am.SwitchModel(cfg)
    m.tx_blocked.add(1)
    for i in range(6):
        m.receive(8, frames.build(DST, SRC, length=1500), 1000.0 + 1300 * i)
    m.run_until(20_000)
    assert m.counter("CEV_RX_OK", 8) == 4
    assert m.counter("CEV_RX_NOCELL", P["CLASS_BE"]) == 2
    m.block_tx(1, False)
    m.run_until(200_000)
    assert len(m.out[1]) == 4 and m.cells[P["CLASS_BE"]] == 0


def test_no_free_slot_is_late():
    cfg = tt_setup(hold=1 << 1, lag=1)
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 90_000)]
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, tag=(0, 1, 5)), 100_000 + 1000)
    m.receive(0, frames.build(DST, SRC, tag=(0, 1, 6)), 100_000 + 5000)
    m.run_until(150_000)
    assert m.counter("CEV_FLOW_ACCEPT", 7) == 1
    assert m.counter("CEV_FLOW_LATE", 7) == 1


def test_short_host_frame_padded_on_network_ports():
    cfg = am.Config()
    cfg.hash.insert(am.HashEntry(DST, mask=(1 << 1) | (1 << 8)))
    m = am.SwitchModel(cfg)
    data = frames.build(DST, SRC, length=40)
    m.receive(am.HOST, data, 1000.0)
    m.run_until(100_000)
    assert m.counter("CEV_RX_OK", am.HOST) == 1
    for port in (1, 8):
        (copy,) = m.out[port]
        assert copy.data == data + bytes(20)
        assert m.sums[(P["CEV_TX_OK"], port)] == 64


def test_counter_keys_cover_every_port_queue_and_flow():
    m = am.SwitchModel()
    keys = m.counter_keys(flows=[7])
    assert ("CEV_RX_DROP", am.HOST) in keys and ("CEV_QUEUE_FULL", 43) in keys
    assert ("CEV_FLOW_LATE", 7) in keys and ("CEV_RX_NOCELL", 3) in keys
    assert len(keys) == len(set(keys)) == 13 * 11 + 4 + 44 + 8


def test_wire_time_with_the_average_gap():
    assert am.wire_ns(0, 60) == 84 * 8.0
    assert abs(am.wire_ns(8, 60) - 84 * 0.8) < 1e-9
    assert abs(am.wire_ns(8, 65) - 89 * 0.8) < 1e-9
    assert abs(am.wire_ns(8, 65, gap=9) - 86 * 0.8) < 1e-9
    # a short host frame holds the wire as the padded frame
    assert am.wire_ns(8, 40) == am.wire_ns(8, 60)


def test_xgmii_gap_follows_the_deficit_count():
    # k = padded length mod 4
    assert am.xgmii_gap(60, 2) == (12, 2)
    assert am.xgmii_gap(40, 3) == (12, 3)
    assert am.xgmii_gap(61, 0) == (11, 1)
    assert am.xgmii_gap(63, 0) == (9, 3)
    assert am.xgmii_gap(62, 2) == (14, 0)
    assert am.xgmii_gap(63, 3) == (13, 2)
    # every gap 9 to 15, and any run within 3 bytes of 12 a gap
    dic, total = 0, 0
    for n, length in enumerate([61, 63, 62, 65, 64, 67, 1513, 66, 61, 63] * 50, 1):
        gap, dic = am.xgmii_gap(length, dic)
        total += gap
        assert 9 <= gap <= 15 and 0 <= dic <= 3
        assert abs(total - 12 * n) <= 3


def test_guard_charges_the_longest_gap():
    assert am.xgmii_gap_bound(64) == 12 and am.xgmii_gap_bound(65) == 15
    assert am.xgmii_gap_bound(40) == 12 and am.xgmii_gap_bound(67) == 13
    # the charge is rounded up to whole ns
    assert am.guard_wire_ns(9, 61) == 71.0
    assert am.guard_wire_ns(8, 64) == 71.0
    assert am.guard_wire_ns(8, 14) == am.guard_wire_ns(8, 60) == 68.0
    assert am.guard_wire_ns(0, 14) == 672.0
    # a frame's charge is 0 or 4 bytes past its wire time, before rounding
    for length in range(60, 200):
        bound = am.guard_wire_ns(8, length)
        for dic in range(4):
            over = bound - am.wire_ns(8, length, am.xgmii_gap(length, dic)[0])
            assert -1e-6 <= over < 4 * 0.8 + 1


def test_guard_counts_projected_free_time():
    # Ten 400-byte frames wait for port 9 to leave transmit reset. The guard
    # charges each (400 + 24) x 0.8 ns from now + 512 ns, so five fit before
    # the launch, although a sixth would end on the wire before it. The sixth
    # waits until the dispatch misses, which frees the launch.
    cfg = am.Config()
    cfg.tt_en = True
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 9))
    release = 10_000.0
    launch = release + 512 + 5 * 339.2 + 100
    cfg.sched[0] = [am.SchedEntry(9, 7, 0, int(launch))]
    m = am.SwitchModel(cfg)
    m.block_tx(9, True)
    for i in range(10):
        m.receive(8, frames.build(DST, SRC, payload=frames.filler(i, 40), length=400),
                  1000.0 + 400 * i)
    m.run_until(release)
    m.block_tx(9, False)
    m.run_until(30_000)
    ends = [c.start + am.wire_ns(9, 400) for c in m.out[9]]
    before = [e for e in ends if e <= int(launch)]
    assert len(m.out[9]) == 10 and len(before) == 5
    assert m.out[9][5].start >= int(launch) - cfg.lead_ns
    assert m.counter("CEV_TT_MISS", 9) == 1


def test_tx_ok_counts_when_the_last_beat_is_pushed():
    cfg = am.Config()
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 1))
    m = am.SwitchModel(cfg)
    m.receive(0, frames.build(DST, SRC, length=1500), 1000.0)
    m.run_until(14_000)
    (copy,) = m.out[1]
    m2 = am.SwitchModel(cfg)
    m2.receive(0, frames.build(DST, SRC, length=1500), 1000.0)
    m2.run_until(copy.start + 1000)
    assert m2.counter("CEV_TX_OK", 1) == 0
    # the 16-beat transmit FIFO takes the last beat a little over 1 us
    # before the frame leaves the pins
    m2.run_until(copy.start + am.wire_ns(1, 1500) - 900)
    assert m2.counter("CEV_TX_OK", 1) == 1
    assert m2.sums[(P["CEV_TX_OK"], 1)] == 1504


def test_drain_finds_the_end_of_traffic():
    cfg = am.Config()
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 1))
    m = am.SwitchModel(cfg)
    for i in range(3):
        m.receive(0, frames.build(DST, SRC, payload=frames.filler(i, 40), length=1000), 1000.0)
    end = m.drain(1000.0, 100_000.0, step=100.0)
    last = m.out[1][-1]
    assert len(m.out[1]) == 3 and end >= last.start + am.wire_ns(1, 1000)
    assert end - (last.start + am.wire_ns(1, 1000)) <= 100.0
    m.block_tx(1, True)
    m.receive(0, frames.build(DST, SRC, length=100), end)
    assert m.drain(end, end + 50_000) is None
    assert m.drain(end, end + 50_000, ignore=[1]) is not None


def test_lookup_takes_the_entry_in_force_at_the_key_bytes():
    # the model hears of a frame only at its end, after the entry was deleted
    cfg = am.Config()
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 1))
    m = am.SwitchModel(cfg)
    m.run_until(5_000)
    cfg.hash.delete(int.from_bytes(frames.mac(DST), "big"))
    rx = m.receive(0, frames.build(DST, SRC, length=1500), 1000.0, 13_000.0)
    m.run_until(40_000)
    assert rx.lookup["drop"] is None and len(m.out[1]) == 1
    assert m.counter("CEV_LOOKUP_MISS", 0) == 0


def test_quota_reached_mid_frame():
    # A long 1G frame holds cells while a 10G frame arrives, so the quota
    # is met in the 10G frame's middle; once that frame is freed the 1G
    # frame has room again and is stored whole.
    cfg = am.Config()
    cfg.quota[P["CLASS_BE"]] = 30
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 1))
    m = am.SwitchModel(cfg)
    m.tx_blocked.add(1)
    long_start = 1000.0
    short_start = long_start + 9000.0
    short = m.receive(8, frames.build(DST, SRC, payload=frames.filler(1, 40), length=1000),
                      short_start)
    m.run_until(short.t_eof + 200)
    # the 1G frame has not ended, so the model waits for it
    assert m.counter("CEV_RX_OK", 8) == 0 and m.deferred[8]
    long = m.receive(0, frames.build(DST, SRC, payload=frames.filler(2, 40), length=1500),
                     long_start)
    m.run_until(long.t_eof + 20_000)
    assert not m.deferred[8]
    assert short.outcome[0] == "cut" and 0 < short.outcome[1] < frames.cells(1000)
    assert m.counter("CEV_RX_NOCELL", P["CLASS_BE"]) == 1
    assert m.counter("CEV_RX_OK", 8) == 0
    assert m.counter("CEV_RX_OK", 0) == 1
    assert m.cells[P["CLASS_BE"]] == frames.cells(1500)


def test_charges_follow_the_bytes():
    plan = am.charge_plan(0, 0.0, 1500)
    assert sum(n for _, n in plan) == frames.cells(1500)
    assert plan[0][1] == 1
    # one cell every 64 bytes at 8 ns a byte
    assert abs((plan[2][0] - plan[1][0]) - 512.0) < 1e-6
    fast = am.charge_plan(8, 0.0, 1500)
    assert sum(n for _, n in fast) == frames.cells(1500)
    assert all(a[0] < b[0] for a, b in zip(fast, fast[1:]))


class StillWatch:
    """Buffer counts that stand still, or step once at `step`, with the
    ingress events and queue pops a test gives."""

    def __init__(self, be, step=None, after=None, events=(), until=1e9):
        self.be, self.step, self.after = be, step, after
        self.events = {p: list(events) if p == 8 else [] for p in range(P["ALL_PORTS"])}
        self.until = until
        self.pops = {}
        self.refused = []

    def _counts(self, be):
        return (be, 0, 0, 0, P["CELLS"] - 11 - be)

    def span(self, t0, t1):
        if self.step is None or t1 < self.step:
            return [self._counts(self.be)]
        if t0 >= self.step:
            return [self._counts(self.after)]
        return [self._counts(self.be), self._counts(self.after)]

    def outcome(self, port, index):
        events = self.events[port]
        return events[index] if index < len(events) else None

    def popped_before(self, queue, t):
        return sum(cells for when, cells in self.pops.get(queue, []) if when < t)

    def claim_refusal(self, queue, t0, t1):
        for entry in self.refused:
            if entry[0] == queue and t0 <= entry[1] <= t1:
                self.refused.remove(entry)
                return True
        return False

    def tt_commit_start(self, port, flow, seq, after):
        return None

    def tt_event_start(self, flow, port, release, period):
        return None


def watched(watch, quota=100):
    cfg = am.Config()
    cfg.quota[P["CLASS_BE"]] = quota
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 1))
    m = am.SwitchModel(cfg)
    m.watch = watch
    return m


def test_watched_charges_follow_the_counts_seen():
    # far below the quota the frame is stored, whatever the model's own count
    m = watched(StillWatch(be=10, events=[(0.0, P["CEV_RX_OK"], 1000)]))
    rx = m.receive(8, frames.build(DST, SRC, length=1000), 1000.0)
    m.run_until(rx.t_eof + 1_000)
    assert rx.outcome == "ok" and m.counter("CEV_RX_OK", 8) == 1
    # at the quota every charge is refused, so the first one cuts the frame
    m = watched(StillWatch(be=100, events=[(0.0, P["CEV_RX_NOCELL"], P["CLASS_BE"])]))
    rx = m.receive(8, frames.build(DST, SRC, length=1000), 1000.0)
    m.run_until(rx.t_eof + 1_000)
    assert rx.outcome == ("cut", 0) and m.counter("CEV_RX_NOCELL", P["CLASS_BE"]) == 1


def test_watched_charge_at_the_limit_takes_the_ingress_event():
    for code, value, outcome in ((P["CEV_RX_OK"], 1000, "ok"),
                                 (P["CEV_RX_NOCELL"], P["CLASS_BE"], "cut")):
        # the count falls from the quota at the first charge's estimate
        plan = am.charge_plan(8, 1000.0, 1000)
        watch = StillWatch(be=100, step=plan[0][0], after=10, events=[(0.0, code, value)])
        m = watched(watch)
        rx = m.receive(8, frames.build(DST, SRC, length=1000), 1000.0)
        m.run_until(rx.t_eof + 1_000)
        assert (rx.outcome if outcome == "ok" else rx.outcome[0]) == outcome
        assert m.watch_stats["frames_open"] == 1


def test_watched_frame_waits_for_its_event():
    watch = StillWatch(be=10)
    m = watched(watch)
    rx = m.receive(8, frames.build(DST, SRC, length=200), 1000.0)
    watch.until = rx.t_eof + 1_000
    m.run_until(watch.until)
    assert rx.outcome is None and m.deferred[8]
    watch.events[8].append((rx.t_eof + 50, P["CEV_RX_OK"], 200))
    watch.until = rx.t_eof + 2_000
    m.run_until(watch.until)
    assert rx.outcome == "ok" and len(m.queues[(1, P["QTYPE_BE"])]) + len(m.out[1]) == 1


def test_watched_admission_counts_the_pops_seen():
    # 4 cells held against a limit of 6; a 4-cell copy fits only once the
    # pop seen inside the admission span has been counted, so the queue's
    # refusal count decides
    queue = 1 * P["QTYPES"] + P["QTYPE_BE"]
    for refused in (False, True):
        watch = StillWatch(be=10)
        m = watched(watch, quota=0x400)
        m.cfg.qlim_cells[(1, P["QTYPE_BE"])] = 6
        m.tx_blocked.add(1)
        first = m.receive(8, frames.build(DST, SRC, length=200), 1000.0)
        watch.events[8].append((first.t_eof + 50, P["CEV_RX_OK"], 200))
        m.run_until(first.t_eof + 1_000)
        second = m.receive(8, frames.build(DST, SRC, length=200), 5000.0)
        seen = second.t_eof + 50
        watch.events[8].append((seen, P["CEV_RX_OK"], 200))
        watch.pops[queue] = [(seen + 10 * am.CORE_NS, 4)]
        if refused:
            watch.refused.append((queue, seen + 20 * am.CORE_NS))
        m.run_until(second.t_eof + 1_000)
        assert m.counter("CEV_QUEUE_FULL", queue) == int(refused)
        assert m.watch_stats["copies_open"] == 1


def test_watched_admission_follows_the_switch_commit_order():
    # Two 4-cell copies for a queue with a limit of 6. The frame of port 9
    # ends first, but the switch commits the frame of port 8 first, so
    # that one is admitted and the other refused.
    queue = 1 * P["QTYPES"] + P["QTYPE_BE"]
    watch = StillWatch(be=10)
    m = watched(watch, quota=0x400)
    m.cfg.qlim_cells[(1, P["QTYPE_BE"])] = 6
    m.tx_blocked.add(1)
    late = m.receive(9, frames.build(DST, SRC, length=200), 1000.0)
    early = m.receive(8, frames.build(DST, "02:00:00:00:10:02", length=200), 1020.0)
    watch.events[8].append((early.t_eof + 30, P["CEV_RX_OK"], 200))
    watch.events[9].append((early.t_eof + 40, P["CEV_RX_OK"], 200))
    m.run_until(early.t_eof + 1_000)
    assert early.outcome == "ok" and late.outcome == "ok"
    assert m.counter("CEV_QUEUE_FULL", queue) == 1
    assert [c.src for c in m.queues[(1, P["QTYPE_BE"])]] == [8]


class OrderWatch(StillWatch):
    """Starts of one TT commit and one schedule event in the commit stage."""

    def __init__(self, commit, event, until=1e9):
        super().__init__(be=0, until=until)
        self.commit, self.event = commit, event

    def tt_commit_start(self, port, flow, seq, after):
        return self.commit if self.commit is not None and self.commit <= self.until else None

    def tt_event_start(self, flow, port, release, period):
        return self.event if self.event is not None and self.event <= self.until else None


def test_watched_tt_commit_and_dispatch_take_the_switch_order():
    # The model's commit falls 20 ns after the dispatch of its period, so
    # the order in which the commit stage started the two decides
    cfg = tt_setup(hold=1 << 1)
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 50_000)]
    launch = 150_000
    event_at = launch - cfg.lead_ns
    data = frames.build(DST, SRC, tag=(0, 1, 5), length=100)
    t_sof = event_at + 20 - cfg.commit_ns - am.frame_ns(0, 100)
    for commit_first in (True, False):
        switch_event = event_at + 15 * am.CORE_NS
        switch_commit = switch_event + (-am.CORE_NS if commit_first else am.CORE_NS)
        m = am.SwitchModel(tt_setup(hold=1 << 1))
        m.cfg.sched[0] = list(cfg.sched[0])
        m.watch = OrderWatch(switch_commit, switch_event)
        m.receive(0, data, t_sof)
        m.run_until(200_000)
        sent = [c.seq for c in m.out[1] if c.launch == launch]
        assert sent == ([5] if commit_first else [])
        assert m.counter("CEV_FLOW_LATE", 7) == int(not commit_first)
        assert m.counter("CEV_TT_MISS", 1) == 1 + int(not commit_first)
        assert m.watch_stats["tt_pairs_swapped"] == int(commit_first)


def test_watched_tt_event_waits_for_its_start():
    cfg = tt_setup(hold=1 << 1)
    cfg.sched[0] = [am.SchedEntry(1, 7, 0, 50_000)]
    event_at = 150_000 - cfg.lead_ns
    watch = OrderWatch(None, event_at + 15 * am.CORE_NS, until=event_at + 5)
    m = am.SwitchModel(cfg)
    m.watch = watch
    m.run_until(event_at + 5)
    assert m.now < event_at + 5 and m.counter("CEV_TT_MISS", 1) == 1
    watch.until = event_at + 100
    m.run_until(event_at + 100)
    assert m.now == event_at + 100 and m.counter("CEV_TT_MISS", 1) == 2


def test_xgmii_transmit_keeps_the_deficit_count_per_port():
    cfg = am.Config()
    cfg.hash.insert(am.HashEntry(DST, mask=1 << 9))
    m = am.SwitchModel(cfg)
    t = 1000.0
    for i in range(40):
        length = 61 + i % 7
        m.receive(8, frames.build(DST, SRC, payload=frames.filler(i, 40), length=length), t)
        t += am.frame_ns(8, length) + 0.8
    m.run_until(20_000)
    sent = m.out[9]
    dic = 0
    late = 0
    for before, after in zip(sent, sent[1:]):
        gap, next_dic = am.xgmii_gap(len(before.data), dic)
        seen = (after.start - before.start) / 0.8 - 12 - len(before.data)
        if abs(seen - gap) < 1e-6:
            dic = next_dic
        else:
            assert seen > gap
            late += 1
            dic = 0
    # the receive side is faster, so only the first frames can be late
    assert late <= 2


def lanes_to_words(lanes):
    lanes = lanes + [(1, am.XGMII_IDLE)] * (-len(lanes) % 8)
    words = []
    for w in range(0, len(lanes), 8):
        data = sum(b << (8 * i) for i, (_, b) in enumerate(lanes[w:w + 8]))
        ctrl = sum(c << i for i, (c, _) in enumerate(lanes[w:w + 8]))
        words.append((data, ctrl))
    return words


def wire_frame(stored, end=True):
    body = bytes([0x55] * 6 + [0xD5]) + stored + frames.fcs(stored)
    lanes = [(1, am.XGMII_START)] + [(0, b) for b in body]
    return lanes + ([(1, am.XGMII_TERMINATE)] if end else [])


def test_xgmii_receive_gaps_and_cut_frames():
    # from a lane-0 start, 60 bytes end in lane 0, 62 in lane 2 and 64 in lane 4
    short, mid, long = (frames.build(DST, SRC, length=n) for n in (60, 62, 64))
    idle = [(1, am.XGMII_IDLE)]
    found = am.xgmii_receive(lanes_to_words(wire_frame(long) + idle * 3 + wire_frame(mid)))
    assert [f.outcome for f in found] == ["received", "either"]
    assert found[0].stored == long and found[1].stored == mid and found[1].err is None
    assert found[1].start - found[0].end == 4
    found = am.xgmii_receive(lanes_to_words(wire_frame(long) + idle * 7 + wire_frame(mid)))
    assert [f.outcome for f in found] == ["received", "received"]
    found = am.xgmii_receive(lanes_to_words(wire_frame(mid) + idle + wire_frame(short)))
    assert found[1].start - found[0].end == 2 and found[1].outcome == "received"
    # a start right after frame data cuts the frame, and the new one is received
    cut = wire_frame(long, end=False)[:8 + 56]
    found = am.xgmii_receive(lanes_to_words(cut + wire_frame(short)))
    assert [(f.err, f.outcome) for f in found] == [("symbol", "received"), (None, "received")]
    assert found[1].stored == short
    # an error character in lane 0 with idles after it, the next start in lane 4
    lanes = wire_frame(short)[:-1] + [(1, am.XGMII_ERROR)] + idle * 3 + wire_frame(mid)
    found = am.xgmii_receive(lanes_to_words(lanes))
    assert [(f.err, f.outcome) for f in found] == [("symbol", "received"), (None, "received")]
    # a bad FCS
    lanes = wire_frame(short)
    lanes[20] = (0, lanes[20][1] ^ 1)
    assert am.xgmii_receive(lanes_to_words(lanes))[0].err == "fcs"
    # a frame of four bytes after its delimiter leaves the next one to the port
    lanes = wire_frame(short)[:8 + 4] + [(1, am.XGMII_TERMINATE)] + idle * 11 + wire_frame(mid)
    found = am.xgmii_receive(lanes_to_words(lanes))
    assert [f.outcome for f in found] == ["received", "either"]
    lanes = wire_frame(short)[:8 + 5] + [(1, am.XGMII_TERMINATE)] + idle * 10 + wire_frame(mid)
    found = am.xgmii_receive(lanes_to_words(lanes))
    assert [f.outcome for f in found] == ["received", "received"]


def test_launch_late_bounds():
    # 1G period 8 ns: the copy is within 2 ns, the gate counts beyond 4 ns
    assert am.launch_late_bounds(7, -3.8) == (0, 0)
    assert am.launch_late_bounds(7, 2.0) == (0, 0)
    assert am.launch_late_bounds(7, 4.2) == (0, 1)
    assert am.launch_late_bounds(7, 6.0) == (0, 1)
    assert am.launch_late_bounds(7, 6.5) == (1, 1)
    # 10G period 6.4 ns: the limits are 1.6 ns and 4.8 ns
    assert am.launch_late_bounds(8, 1.6) == (0, 0)
    assert am.launch_late_bounds(8, 1.7) == (0, 1)
    assert am.launch_late_bounds(8, 4.9) == (1, 1)
