"""XGMII ports 8 and 9 at line rate: deficit gaps on transmit, the shortest
receive gaps and a start inside a frame."""

import os
import random
import struct
from collections import Counter

from cocotb.triggers import Timer

from als_env import XGMII_LANE_PS, XgmiiLanes
from top_common import P, add_unicast, am, bring_up, cocotb, frames, settle, station

LONG = os.environ.get("ALS_XGMII_LONG") == "1"
TEN_G = (8, 9)
PARTNER = {8: 9, 9: 8}
MINIMUM = P["MIN_FRAME_STORED"]
# the backlog may pass what the idle switch holds in flight by this many frames
BACKLOG_SLACK_FRAMES = 4
# frames on an egress fed faster than its line rate before it always has one ready
READY_AFTER = 24


def address(port):
    return station(0x700 + port)


async def ten_g_pair(dut, seed, budget):
    env = await bring_up(dut, seed=seed, budget=budget)
    for port in TEN_G:
        await add_unicast(env, address(port), 1 << port)
    return env


def frame_for(port, number, length):
    # the number keeps every frame's bytes its own
    tag = port * 100_000 + number
    return frames.build(address(PARTNER[port]), address(port),
                        payload=struct.pack(">I", tag) + frames.filler(tag, 60), length=length)


def line_rate_lanes(port, lengths, first=0):
    """Frames back to back with the gaps of the transmit rule."""
    lanes = XgmiiLanes()
    lanes.idle(first)
    dic = 0
    for number, length in enumerate(lengths):
        lanes.frame(frame_for(port, number, length))
        gap, dic = am.xgmii_gap(length, dic)
        lanes.gap_to(gap)
    return lanes


def wire_gaps(env, port, ready=None, seen=None):
    """Check every gap between two frames sent on an XGMII port against the
    deficit rule. A frame that starts later than the rule says was not
    ready, and the count starts again from 0. ready gives the cluster time
    by which a seen frame was surely ready to start, or None; such a frame
    must not start late. seen replaces the frames of the port's egress.
    Returns the indices of the late starts."""
    late = []
    dic = 0
    run = 0
    run_gaps = 0
    gaps = Counter()
    lanes = Counter()
    seen = env.seen[port] if seen is None else seen
    for index, (before, after) in enumerate(zip(seen, seen[1:])):
        if before.end_ps is None:
            env.check(False, f"port {port}: no end time for {before}")
            return list(range(len(seen)))
        gap_ps = round(after.start_ps - before.end_ps)
        gap = gap_ps // XGMII_LANE_PS
        gaps[gap] += 1
        lanes[after.start_lane] += 1
        env.check(gap_ps % XGMII_LANE_PS == 0 and after.start_lane in (0, 4),
                  f"port {port}: {after} starts off a lane 0 or 4 ({gap_ps} ps after "
                  f"the end before, lane {after.start_lane})")
        want, next_dic = am.xgmii_gap(len(before.data), dic)
        if gap == want:
            dic = next_dic
            run += 1
            run_gaps += gap
            env.check(abs(run_gaps - 12 * run) <= 3,
                      f"port {port}: {run} gaps sum to {run_gaps} bytes before {after}")
            continue
        env.check(gap > want, f"port {port}: gap of {gap} bytes after a {len(before.data)}-byte "
                              f"frame with deficit count {dic}, the rule gives {want}")
        due = ready(after) if ready is not None else None
        gap_end = env.cluster_ns(before.end_ps) + want * XGMII_LANE_PS / 1000
        if due is not None:
            env.check(due > gap_end,
                      f"port {port}: gap of {gap} bytes after a {len(before.data)}-byte frame "
                      f"with deficit count {dic}, the rule gives {want}, and the frame after "
                      f"it was ready {gap_end - due:.0f} ns before that gap ended")
        late.append(index)
        dic = 0
        run = 0
        run_gaps = 0
    env.log.info("port %d: %d gaps, %d before a frame that was not ready (%s); gaps in bytes "
                 "%s, start lanes %s", port, max(len(seen) - 1, 0), len(late), late[:12],
                 dict(sorted(gaps.items())), dict(sorted(lanes.items())))
    return late


def told(env, port):
    return [r for r in env.sent if r["port"] == port and "t_eof" in r]


async def sample_backlog(env, port, samples, step_ns=100):
    """Frames that have ended on port's ingress minus frames that have
    ended on its partner's egress."""
    while True:
        received = sum(1 for r in env.sent if r["port"] == port and "t_eof" in r)
        samples.append((env.cluster_ns(), received - len(env.seen[PARTNER[port]])))
        await Timer(step_ns, "ns")


def keeps_pace(env, port, samples, title):
    """The partner egress must send at the pace of its ingress. Each frame
    may start once it has arrived and waited as long as the first frame
    did on the idle switch, and no earlier than the frame before it plus
    their spacing on the ingress wire. A frame that starts more than a few
    minimum frames after that, or a backlog in frames more than a few past
    what that pace holds, means the egress falls behind."""
    recs = told(env, port)
    seen = {bytes(s.data): s for s in env.seen[PARTNER[port]]}
    pairs = [(rec, seen.get(bytes(rec["data"]))) for rec in recs]
    if not pairs or pairs[0][1] is None:
        env.check(False, f"{title}: the first frame of port {port} was not seen on port "
                         f"{PARTNER[port]}")
        return None
    slack_ns = BACKLOG_SLACK_FRAMES * am.wire_ns(port, MINIMUM)
    wait = env.cluster_ns(pairs[0][1].start_ps) - pairs[0][0]["t_eof"]
    paced = None
    paced_ends = []
    behind = []
    previous = None
    for rec, s in pairs:
        start = rec["t_eof"] + wait
        if paced is not None:
            start = max(start, paced + rec["t_sof"] - previous["t_sof"])
        paced, previous = start, rec
        paced_ends.append(start + rec["t_eof"] - rec["t_sof"])
        if s is not None:
            behind.append(env.cluster_ns(s.start_ps) - start)
    paced_ends.sort()
    ends = sorted(r["t_eof"] for r in recs)
    paced_most = 0
    most = 0
    for t, backlog in samples:
        arrived = sum(1 for e in ends if e <= t)
        paced_most = max(paced_most, arrived - sum(1 for e in paced_ends if e <= t))
        most = max(most, backlog)
    env.log.info("%s: port %d to %d, first wait %.0f ns, start after the pace %.0f to %.0f ns; "
                 "backlog at most %d frames, %d at the pace", title, port, PARTNER[port],
                 wait, min(behind), max(behind), most, paced_most)
    env.check(max(behind) <= slack_ns,
              f"{title}: port {PARTNER[port]} started a frame from port {port} {max(behind):.0f} "
              f"ns after the ingress pace allows, limit {slack_ns:.0f} ns")
    env.check(most <= paced_most + BACKLOG_SLACK_FRAMES,
              f"{title}: backlog of {most} frames from port {port} to {PARTNER[port]}, "
              f"{paced_most} at the ingress pace, limit {BACKLOG_SLACK_FRAMES} more")
    return wait


async def run_line_rate(env, lengths, title):
    samples = {port: [] for port in TEN_G}
    stimulus = {port: env.watch_xgmii_rx(port) for port in TEN_G}
    for port in TEN_G:
        # the two ports start a few bytes apart
        env.drive_xgmii(port, line_rate_lanes(port, lengths[port], 4 * (port - 8)).words())
    watchers = [cocotb.start_soon(sample_backlog(env, port, samples[port])) for port in TEN_G]
    await env.idle_sources()
    await settle(env, 20_000)
    for task in watchers:
        task.cancel()
    env.scoreboard()
    # the checks below must find the stimulus itself at line rate
    for port in TEN_G:
        late = wire_gaps(env, port, seen=stimulus[port])
        times = [round(env.sim_ps(r["t_sof"])) for r in told(env, port)]
        env.check(not late and [s.start_ps for s in stimulus[port]] == times,
                  f"{title}: stimulus of port {port} with {len(late)} late starts, or starts "
                  f"other than those told to the model")
    for port in TEN_G:
        sent = len(told(env, port))
        env.check(sent == len(lengths[port]), f"{title}: port {port} sent {sent} frames, "
                                              f"{len(lengths[port])} built")
        wait = keeps_pace(env, port, samples[port], title)
        if wait is None:
            continue
        # a frame is surely ready once the first frame's wait and four
        # minimum frames have passed since its ingress end
        ready = {bytes(r["data"]): r["t_eof"] + wait + BACKLOG_SLACK_FRAMES *
                 am.wire_ns(port, MINIMUM) for r in told(env, port)}
        wire_gaps(env, PARTNER[port], lambda s, ready=ready: ready.get(bytes(s.data)))
    for port in TEN_G:
        for code in ("CEV_RX_DROP", "CEV_RX_ABORT", "CEV_RX_NOCELL"):
            index = port if code != "CEV_RX_NOCELL" else P["CLASS_BE"]
            env.check(env.model.counter(code, index) == 0, f"model counts {code}[{index}]")
    await env.check_all_counters()


def mixed_lengths(rng, count):
    # every length mod 4 and mod 8, short and long frames
    deck = [rng.choice((60, 61, 62, 63, 64, 65, 66, 67)) + 8 * rng.randrange(0, 12)
            for _ in range(count)]
    for i in range(0, count, 9):
        deck[i] = rng.randrange(MINIMUM, P["MAX_FRAME_STORED"] + 1)
    return deck


@cocotb.test()
async def minimum_frames_at_line_rate(dut):
    count = 2_000 if LONG else 600
    env = await ten_g_pair(dut, seed=81, budget=40_000 + count * 30)
    await run_line_rate(env, {port: [MINIMUM] * count for port in TEN_G},
                        "minimum frames at line rate")
    env.finish()


@cocotb.test()
async def mixed_frames_at_line_rate(dut):
    count = 2_000 if LONG else 250
    rng = random.Random(82)
    lengths = {port: mixed_lengths(rng, count) for port in TEN_G}
    span = sum(am.wire_ns(8, n) for n in lengths[8])
    env = await ten_g_pair(dut, seed=82, budget=40_000 + int(span / am.CORE_NS * 1.3))
    await run_line_rate(env, lengths, "mixed frames at line rate")
    env.finish()


def shortest_gap(end_lane, start_lane):
    gap = (start_lane - end_lane) % 8
    return gap or 8


def length_ending_in(start_lane, end_lane, rng):
    """A length whose terminate falls in end_lane after a start in start_lane."""
    return MINIMUM + (end_lane - start_lane - 12 - MINIMUM) % 8 + 8 * rng.randrange(0, 6)


def short_gap_lanes(port, rng, repeats):
    """Every end lane 0 to 7 with the next start in lane 0 and lane 4 at the
    shortest gap, and after an end in lanes 4 to 7 also lane 0 one word
    later, which every port must receive."""
    cases = [(end, start, 0) for end in range(8) for start in (0, 4)]
    cases += [(end, 0, 8) for end in range(4, 8)]
    lanes = XgmiiLanes()
    lanes.idle(4 * (port - 8))
    start = lanes.position % 8
    number = 0
    for _ in range(repeats):
        rng.shuffle(cases)
        for end, next_start, more in cases:
            lanes.frame(frame_for(port, number, length_ending_in(start, end, rng)))
            number += 1
            gap = shortest_gap(end, next_start) + more
            lanes.gap_to(gap)
            start = next_start
    lanes.frame(frame_for(port, number, MINIMUM))
    lanes.gap_to(12)
    return lanes


async def check_either_frames(env):
    """Frames after a terminate in lanes 4 to 7 with a lane-0 start 1 to 4
    bytes on may be received or dropped. Each must be sent whole to its
    partner port or be counted RX_DROP. Returns the counter ranges for the
    frames received and dropped and the extra byte sums."""
    slack = {}
    sums = {}
    for port in TEN_G:
        either = [r for r in env.sent if r["port"] == port and r.get("either")]
        arrived = [bytes(s.data) for s in env.seen[PARTNER[port]]]
        got = [r for r in either if bytes(r["data"]) in arrived]
        for r in got:
            env.check(arrived.count(bytes(r["data"])) == 1,
                      f"port {port}: a frame after a short gap left port {PARTNER[port]} twice")
        dropped = len(either) - len(got)
        env.log.info("port %d: %d frames after a 1 to 4 byte gap into lane 0, %d received "
                     "and %d dropped", port, len(either), len(got), dropped)
        slack[("CEV_RX_OK", port)] = (len(got), len(got))
        slack[("CEV_RX_DROP", port)] = (dropped, dropped)
        slack[("CEV_TX_OK", PARTNER[port])] = (len(got), len(got))
        sums[("CEV_RX_OK", port)] = sum(len(r["data"]) for r in got)
        sums[("CEV_TX_OK", PARTNER[port])] = sum(len(r["data"]) + 4 for r in got)
    return slack, sums


async def check_sums(env, sums):
    for (name, index), extra in sums.items():
        _, total = await env.read_counter(P[name], index)
        want = env.model.sums[(P[name], index)] + extra
        env.check(total == want, f"counter {name}[{index}] bytes = {total}, model {want} "
                                 f"with the frames after short gaps")


@cocotb.test()
async def shortest_receive_gaps(dut):
    repeats = 4
    env = await ten_g_pair(dut, seed=83, budget=60_000 + repeats * 20 * 400)
    rng = random.Random(83)
    for port in TEN_G:
        found = env.drive_xgmii(port, short_gap_lanes(port, rng, repeats).words())
        shown = {}
        for f, _ in found:
            shown[f.outcome] = shown.get(f.outcome, 0) + 1
        env.log.info("port %d: %d frames, outcomes by the receive rules %s", port,
                     len(found), shown)
    await env.idle_sources()
    await settle(env, 20_000)
    env.scoreboard()
    # the ingress runs faster than its partner's egress, so after the first
    # frames every frame is ready when the gap before it ends
    for port in TEN_G:
        late = [i for i in wire_gaps(env, port) if i >= READY_AFTER]
        env.check(not late, f"port {port}: frames {late[:6]} not ready at the end of the gap "
                            f"although their partner port runs ahead")
    slack, sums = await check_either_frames(env)
    await env.check_all_counters(slack)
    await check_sums(env, sums)
    env.finish()


def cut_lanes(port, rng):
    """Pairs of a frame cut by a start character right after its data and
    the frame that start begins, from both start lanes into both."""
    lanes = XgmiiLanes()
    lanes.idle(4 * (port - 8))
    number = 0
    for first_lane in (0, 4):
        for cut_lane in (0, 4):
            for _ in range(3):
                while lanes.position % 8 != first_lane:
                    lanes.idle()
                length = rng.randrange(100, 400)
                # keep at least 64 frame bytes and stop right before a start lane
                keep = 8 + 64 + rng.randrange(0, 24)
                while (lanes.position + 1 + keep) % 8 != cut_lane:
                    keep += 1
                lanes.frame(frame_for(port, number, length), keep=keep)
                lanes.frame(frame_for(port, number + 1, rng.randrange(MINIMUM, 200)))
                number += 2
                lanes.gap_to(12)
    return lanes


@cocotb.test()
async def start_inside_a_frame(dut):
    env = await ten_g_pair(dut, seed=84, budget=60_000)
    rng = random.Random(84)
    cuts = {}
    for port in TEN_G:
        found = env.drive_xgmii(port, cut_lanes(port, rng).words())
        cuts[port] = sum(1 for f, _ in found if f.err == "symbol")
        env.check(cuts[port] == 12 and len(found) == 24,
                  f"port {port}: {cuts[port]} cut frames of {len(found)} by the receive rules")
    await env.idle_sources()
    await settle(env, 20_000)
    env.scoreboard()
    for port in TEN_G:
        env.check(env.model.counter("CEV_RX_SYMBOL", port) == cuts[port],
                  f"model counts {env.model.counter('CEV_RX_SYMBOL', port)} RX_SYMBOL on "
                  f"port {port}")
        wire_gaps(env, port)
    await env.check_all_counters()
    env.finish()
