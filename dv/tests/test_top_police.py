"""Policing of RC flows whose frames from 1G and 10G ports are looked up
out of their start order."""

import itertools
from collections import Counter

from als_env import H
from top_common import HOST, P, add_unicast, am, bring_up, cocotb, frames, settle, station

SLOW_LEN = 114
FAST_LEN = 60
FAST_PORT = 8
PAIR_NS = 1_500


async def add_rc_flow(env, flow, dst, mask, gap, burst):
    await add_unicast(env, dst, mask, klass=P["CLASS_RC"], flow=flow)
    for bank in (0, 1):
        await env.write_flow(bank, flow, am.FlowEntry(gap=gap, burst=burst), rc=True)


async def send_pairs(env, pairs, first_ns):
    """pairs: (flow, 1G port, offset) in send order. Each pair starts a
    114-byte frame on its 1G port and, offset ns later, a 60-byte frame of
    the same flow on port 8, which ends first."""
    for n, (flow, slow_port, offset) in enumerate(pairs):
        start = first_ns + n * PAIR_NS
        dst = station(0x300 + flow)
        await env.wait_until(start)
        env.send(slow_port, frames.build(dst, station(0x10), payload=frames.filler(2 * n, 120),
                                         length=SLOW_LEN))
        await env.wait_until(start + offset)
        env.send(FAST_PORT, frames.build(dst, station(0x11),
                                         payload=frames.filler(2 * n + 1, 60), length=FAST_LEN))


def pair_starts(env, flows):
    """(1G start, 10G start) of every pair of the flows, as sent."""
    starts = {}
    for rec in env.sent:
        flow = int.from_bytes(rec["data"][4:6], "big") - 0x300
        if flow in flows and "t_sof" in rec:
            starts.setdefault(flow, []).append((rec["port"], rec["t_sof"]))
    return starts


@cocotb.test()
async def rc_gap_zero_conforms_in_any_lookup_order(dut):
    env = await bring_up(dut, seed=61, budget=45_000)
    offsets = [0, 30, 60, 90, 120, 150, 210, 800]
    flows = {11: (0, 5, 0), 12: (1, 6, 1), 13: (2, 7, 2)}
    for flow, (_, out_port, burst) in flows.items():
        await add_rc_flow(env, flow, station(0x300 + flow), (1 << HOST) | (1 << out_port),
                          gap=0, burst=burst)
    pairs = [(flow, slow_port, offset) for offset in offsets
             for flow, (slow_port, _, _) in flows.items()]
    await send_pairs(env, pairs, env.cluster_ns() + 2_000)
    await settle(env, 10_000)
    env.scoreboard()
    for flow in flows:
        env.check(env.model.counter("CEV_FLOW_POLICED", flow) == 0,
                  f"model polices flow {flow} with a gap of 0")
    await env.check_counters([("CEV_FLOW_POLICED", f) for f in flows]
                             + [("CEV_TX_OK", p) for p in (HOST, 5, 6, 7)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def rc_starts_further_apart_than_the_gap_conform(dut):
    env = await bring_up(dut, seed=62, budget=45_000)
    gap = 100
    await add_rc_flow(env, 14, station(0x300 + 14), (1 << HOST) | (1 << 5), gap=gap, burst=1)
    await add_rc_flow(env, 15, station(0x300 + 15), (1 << HOST) | (1 << 6), gap=gap, burst=2)
    # The 10G frame starts 160 to 210 ns after the 1G frame and is looked
    # up first. Both frames conform in either lookup order.
    pairs = [(flow, slow_port, offset) for offset in (160, 180, 200, 210)
             for flow, slow_port in ((14, 0), (15, 1))]
    first = env.cluster_ns() + 2_000
    await send_pairs(env, pairs, first)
    # two 10G frames back to back, about 70 ns apart: the second is policed
    await env.wait_until(first + len(pairs) * PAIR_NS)
    for n in range(2):
        env.send(FAST_PORT, frames.build(station(0x300 + 14), station(0x12),
                                         payload=frames.filler(90 + n, 60), length=FAST_LEN))
    await settle(env, 10_000)
    env.scoreboard()
    starts = pair_starts(env, (14, 15))
    for flow, sent in starts.items():
        slow = [t for port, t in sent if port != FAST_PORT]
        fast = [t for port, t in sent if port == FAST_PORT][:len(slow)]
        spacing = [b - a for a, b in zip(slow, fast)]
        env.check(all(gap < d < 230 for d in spacing),
                  f"flow {flow}: 10G starts {spacing} ns after the 1G starts, "
                  f"outside {gap} to 230 ns")
    env.check(env.model.counter("CEV_FLOW_POLICED", 14) == 1
              and env.model.counter("CEV_FLOW_POLICED", 15) == 0,
              "model's policed counts differ from the rule's 1 and 0")
    await env.check_counters([("CEV_FLOW_POLICED", 14), ("CEV_FLOW_POLICED", 15),
                              ("CEV_TX_OK", HOST), ("CEV_TX_OK", 5), ("CEV_TX_OK", 6)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


# Rounds of frames looked up out of start order
#
# The planned lookups of one flow from two ports lie at least 50 ns apart,
# taking the time each frame's 24th byte is driven, because the model
# cannot tell which of two closer lookups ends first.

START_SLACK_NS = 12
FRAME_NUMBERS = itertools.count()


class Planned:
    def __init__(self, flow, round_number, name, port, at, length, passes):
        self.flow = flow
        self.round = round_number
        self.name = name
        self.port = port
        self.at = at
        self.passes = passes
        self.data = frames.build(station(0x300 + flow), station(0x20 + port),
                                 payload=frames.filler(next(FRAME_NUMBERS), 60), length=length)
        self.rec = None

    def __repr__(self):
        return f"flow {self.flow} round {self.round} frame {self.name} (port {self.port})"


def plan_rounds(flow, shape, rounds, spacing, first=0):
    """shape: (name, port, offset, stored length, passes) of every frame of
    a round, or a function of the round number giving them."""
    planned = []
    for n in range(rounds):
        frames_of_round = shape(n) if callable(shape) else shape
        base = first + n * spacing
        for name, port, offset, length, passes in frames_of_round:
            planned.append(Planned(flow, n, name, port, base + offset, length, passes))
    return planned


async def send_planned(env, planned, start):
    for item in sorted(planned, key=lambda item: item.at):
        await env.wait_until(start + item.at)
        item.rec = env.send(item.port, item.data)


async def add_host_flow(env, flow, gap, burst):
    await add_rc_flow(env, flow, station(0x300 + flow), 1 << HOST, gap=gap, burst=burst)


def check_starts(env, planned, start):
    late = [(item, item.rec["t_sof"] - start - item.at) for item in planned]
    env.log.info("frames started %.1f to %.1f ns after their planned times",
                 min(d for _, d in late), max(d for _, d in late))
    for item, d in late:
        env.check(0 <= d <= START_SLACK_NS,
                  f"{item} started {d:.1f} ns after its planned time, outside 0 to "
                  f"{START_SLACK_NS} ns")


def check_host(env, planned):
    want = Counter(item.data for item in planned if item.passes)
    seen = Counter(s.data for s in env.seen[HOST])
    missing = [item for item in planned if item.passes and seen[item.data] == 0]
    extra = [item for item in planned if not item.passes and seen[item.data]]
    env.check(seen == want, f"host got {sum(seen.values())} frames, {sum(want.values())} "
                            f"expected; missing {missing}, policed ones delivered {extra}")


async def read_error_log(env):
    """Pops every entry: (code, port, flow)."""
    entries = []
    for _ in range(H["ELOG_DEPTH"] + 1):
        info = await env.read("REG_ELOG_INFO")
        if not (info >> H["ELOG_INFO_VALID_BIT"]) & 1:
            break
        entries.append(((info >> H["ELOG_INFO_CODE_LSB"]) & 0xF,
                        (info >> H["ELOG_INFO_PORT_LSB"]) & 0xF,
                        (info >> H["ELOG_INFO_FLOW_LSB"]) & 0x3FF))
        await env.write("REG_ELOG_POP", 0)
    overflow = await env.read("REG_ELOG_OVERFLOW")
    env.check(overflow == 0, f"ELOG_OVERFLOW {overflow}")
    return entries


async def check_policing(env, planned):
    """Policed counts, error log and host frames against the planned
    outcome, and the same counts against the model."""
    env.model.run_until(env.cluster_ns())
    flows = sorted({item.flow for item in planned})
    dropped = [item for item in planned if not item.passes]
    for flow in flows:
        want = sum(1 for item in dropped if item.flow == flow)
        modelled = env.model.counter("CEV_FLOW_POLICED", flow)
        count, _ = await env.read_counter(P["CEV_FLOW_POLICED"], flow, with_sum=False)
        env.check(modelled == want, f"model FLOW_POLICED[{flow}] = {modelled}, expected {want}")
        env.check(count == want, f"FLOW_POLICED[{flow}] = {count}, expected {want}")
    dropped.sort(key=lambda item: item.rec["t_sof"])
    want_log = [(P["EEV_POLICED"], item.port, item.flow) for item in dropped]
    log = await read_error_log(env)
    env.check(env.model.errors == want_log,
              f"model error log {env.model.errors}, expected {want_log}")
    env.check(log == want_log, f"error log {log}, expected {want_log}")
    check_host(env, planned)
    await env.check_counters([("CEV_FLOW_POLICED", f) for f in flows] + [("CEV_TX_OK", HOST)])


async def run_rounds(env, planned):
    start = env.cluster_ns() + 2_000
    await send_planned(env, planned, start)
    await settle(env, 10_000)
    check_starts(env, planned, start)
    env.scoreboard()
    await check_policing(env, planned)
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def rc_slow_frame_looked_up_after_a_fast_one_passes(dut):
    env = await bring_up(dut, seed=63, budget=120_000)
    flow = 21
    await add_host_flow(env, flow, gap=10_000, burst=2)

    # one frame, then 40 us idle before every round
    def shape(n):
        return [("A", n % 6, 0, 300, True), ("B", 8 + n % 2, 20 * n, 60, True)]
    planned = plan_rounds(flow, [("E", 9, 0, 60, True)], 1, 0)
    planned += plan_rounds(flow, shape, 6, 40_000, first=40_000)
    await run_rounds(env, planned)


@cocotb.test()
async def rc_slow_frame_between_fast_frames_is_policed(dut):
    env = await bring_up(dut, seed=64, budget=70_000)
    # burst 0 and 1 both give tau = 0; D is looked up before C
    flows = {22: (0, 8, 0), 23: (1, 9, 1)}
    planned = []
    for n, (flow, (slow, fast, burst)) in enumerate(flows.items()):
        await add_host_flow(env, flow, gap=100, burst=burst)
        shape = [("A", fast, 0, 60, True), ("C", slow, 20, 1000, False),
                 ("D", fast, 200, 60, True)]
        planned += plan_rounds(flow, shape, 6, 20_000, first=10_000 * n)
    await run_rounds(env, planned)


@cocotb.test()
async def rc_late_frame_that_would_shorten_the_next_gap_is_policed(dut):
    env = await bring_up(dut, seed=65, budget=70_000)
    # G = 100 and B = 2. Flow 24: 10G frames at 0 and 80 pass, and the 1G
    # frame at 20 to 60 would leave the one at 80 short of its gap. Flow 25:
    # with the second 10G frame at 130 the same 1G frame fits.
    await add_host_flow(env, 24, gap=100, burst=2)
    await add_host_flow(env, 25, gap=100, burst=2)

    def shape(second, passes):
        return lambda n: [("A", 8, 0, 60, True), ("B", 8, second, 60, True),
                          ("C", n % 4, 20 + 8 * n, 60, passes)]
    planned = plan_rounds(24, shape(80, False), 6, 20_000)
    planned += plan_rounds(25, shape(130, True), 6, 20_000, first=10_000)
    await run_rounds(env, planned)


@cocotb.test()
async def rc_frame_overtaken_by_two_is_judged_in_place(dut):
    env = await bring_up(dut, seed=66, budget=70_000)
    # G = 100 and B = 4: the 10G frames at 50 (port 8) and 130 (port 9) are
    # looked up first, and the 1G frame at 20 conforms in its place
    flow = 26
    await add_host_flow(env, flow, gap=100, burst=4)

    def shape(n):
        return [("C", n % 4, 20, 60, True), ("A", 8, 50, 60, True), ("B", 9, 130, 60, True)]
    planned = plan_rounds(flow, shape, 6, 20_000)
    await run_rounds(env, planned)


# Frames that follow on one 10G port are sent with an 8-byte gap, so a
# 60-byte frame repeats every 64 ns from either start lane. The source
# cannot be asked for the shortest gap of 5 bytes: it would give 4 after a
# lane-4 start.
TRAIN_GAP_BYTES = 8
TRAIN_NS = 64


def close_trains(env):
    for port in (8, 9):
        env.src[port].ifg = TRAIN_GAP_BYTES


def overtaken_by_two(second):
    """Trial n: a 300-byte frame X on a 1G port, Y on a 10G port second(n)
    ns later, and Z right behind Y on the same port in even trials or 55 to
    70 ns after Y on the other 10G port in odd ones."""
    def shape(n):
        y_port = 8 + n % 2
        y = second(n)
        if n % 2 == 0:
            z_port, z = y_port, y + TRAIN_NS
        else:
            z_port, z = 17 - y_port, y + 55 + 3 * n
        return [("X", n % 6, 0, 300, True), ("Y", y_port, y, 60, True),
                ("Z", z_port, z, 60, True)]
    return shape


@cocotb.test()
async def rc_frame_overtaken_by_two_passes_within_its_burst(dut):
    env = await bring_up(dut, seed=67, budget=200_000)
    close_trains(env)
    # G = 10,000 and B = 3, Y 20 to 60 ns after X: Y and Z are looked up
    # first, and X conforms in its place and leaves both in line
    flow = 27
    await add_host_flow(env, flow, gap=10_000, burst=3)
    await run_rounds(env, plan_rounds(flow, overtaken_by_two(lambda n: 20 + 8 * n), 6, 80_000,
                                      first=40_000))


@cocotb.test()
async def rc_frame_overtaken_by_two_passes_with_starts_apart(dut):
    env = await bring_up(dut, seed=68, budget=220_000)
    close_trains(env)
    # G = 40 with a burst of 0 and of 1, Y 60 to 70 ns after X: neighbours
    # start more than 40 ns apart, and X and Z more than 80 ns
    planned = []
    for n, (flow, burst) in enumerate(((28, 0), (29, 1))):
        await add_host_flow(env, flow, gap=40, burst=burst)
        planned += plan_rounds(flow, overtaken_by_two(lambda n: 60 + 2 * n), 6, 80_000,
                               first=40_000 * (n + 1))
    await run_rounds(env, planned)


def overtaken_by_many(x_passes, late=False):
    """A 60-byte 1G frame X, four 60-byte frames back to back on port 8 and
    three on port 9 that start after X, and two host frames, all looked up
    before X. With late set, a second 1G frame L at 166 ns is looked up
    last."""
    def shape(n):
        out = [("X", n % 6, 0, 60, x_passes)]
        out += [(f"P{k}", 8, 2 + TRAIN_NS * k, 60, True) for k in range(4)]
        out += [(f"Q{k}", 9, 26 + TRAIN_NS * k, 60, True) for k in range(3)]
        out += [("H0", HOST, 50, 60, True), ("H1", HOST, 150, 60, True)]
        if late:
            out.append(("L", (n + 3) % 6, 166, 60, False))
        return out
    return shape


@cocotb.test()
async def rc_frame_overtaken_by_many_is_judged_in_place(dut):
    env = await bring_up(dut, seed=69, budget=130_000)
    close_trains(env)
    # G = 58. With B = 7 every frame conforms in start order, so all pass
    # in any lookup order. With L added only L does not conform in start
    # order, and it is looked up last and dropped. With B = 6 only Q2 (at
    # 154) does not conform in start order, but the frames other than X
    # keep the rule, so X is the one dropped: it conforms in its place and
    # would leave Q2 short.
    # P3's lookup comes some 35 ns before X's, closer than the model can
    # order, so the starts leave the outcome the same in either order. With
    # B = 7 the frames other than L keep the rule by 20 ns, and with B = 6
    # those other than X keep it by 18 ns and those other than P3 break it
    # by 20 ns.
    planned = []
    cases = ((30, 7, True, False), (31, 6, False, False), (32, 7, True, True))
    for n, (flow, burst, x_passes, late) in enumerate(cases):
        await add_host_flow(env, flow, gap=58, burst=burst)
        planned += plan_rounds(flow, overtaken_by_many(x_passes, late), 6, 40_000,
                               first=13_000 * (n + 1))
    await run_rounds(env, planned)
