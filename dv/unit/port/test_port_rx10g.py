"""10G receive tests against the receive rules of port_model."""

import random

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

import port_model as pm
import test_port as tp

X_RX_PS = tp.X_RX_PS
IDLE_WORD = (0x0707070707070707, 0xFF)
STAMP_TOLERANCE_NS = X_RX_PS / 4000 + 0.05


def stored_frame(length, index):
    """Stored bytes of a frame of `length` wire bytes, tagged with its
    index so that no two frames of a stream are alike."""
    rng = random.Random(7919 * index + length)
    head = bytes.fromhex("020000000001020000000102") + b"\x88\xb7" + index.to_bytes(2, "big")
    return (head + rng.randbytes(length))[:length - 4]


def wire_frame(length, index):
    return tp.wire(stored_frame(length, index))


async def drive_words(dut, words):
    """Drive one word a receive clock, then idle. Returns the time of the
    edge at which each word was driven."""
    times = []
    for rxd, rxc in list(words) + [IDLE_WORD] * 16:
        await RisingEdge(dut.x_rx_clk)
        times.append(get_sim_time("ps"))
        dut.xgmii_rxd.value = rxd
        dut.xgmii_rxc.value = rxc
    return times


def describe(start, data, allowed):
    return f"frame at byte {start} (lane {start % 8}, {len(data)} bytes, allowed {sorted(allowed)})"


def match(frame, data, err, stored):
    """Whether a received frame is the expected outcome of one sent."""
    if frame is None or frame["err"] != err:
        return False
    got = bytes(frame["data"])
    if stored is not None:
        return got == stored
    # an errored frame holds a prefix of what was sent, once it is long
    # enough for the packer to have written real bytes
    return len(data) < 12 or got == data[:len(got)]


async def run_stream(env, lanes, name):
    """Drive a lane stream, then check every frame against the rules:
    received frames byte for byte with their stamps and error codes, and
    the drops counted. Returns the number received and the drops."""
    dut = env.dut
    mon = env.x_mon
    outcomes = pm.xgmii_rx_outcomes(lanes)
    base, before = len(mon.frames), int(dut.x_drop_count.value)
    times = await drive_words(dut, pm.xgmii_words(lanes))
    await Timer(2, "us")
    got = mon.frames[base:]
    counted = int(dut.x_drop_count.value) - before
    assert not mon.violations, f"{name}: {mon.violations}"

    index, dropped = 0, 0
    for start, data, err, stored, allowed in outcomes:
        frame = got[index] if index < len(got) else None
        if pm.RECEIVED in allowed and match(frame, data, err, stored):
            index += 1
            if err == pm.RXERR_NONE:
                t_edge = times[start // 8] + (start % 8) * X_RX_PS / 8
                error = frame["ts"] / tp.Q16 - env.expect_ts(t_edge)
                assert abs(error) <= STAMP_TOLERANCE_NS, \
                    f"{name}: {describe(start, data, allowed)} stamp off by {error:.3f} ns"
        elif pm.DROPPED in allowed:
            dropped += 1
        else:
            seen = "nothing" if frame is None else f"error {frame['err']} on other bytes ({len(frame['data'])})"
            raise AssertionError(f"{name}: {describe(start, data, allowed)} expected error {err}, got {seen}")
    assert index == len(got), f"{name}: {len(got) - index} frames more than sent"
    assert counted == dropped, f"{name}: {counted} drops counted, {dropped} expected"
    return index, dropped


def next_start(end, start_lane):
    """The shortest legal start in lane 0 or 4 after an end character at
    byte `end`: a gap of 5 bytes or more, or lane 4 of the end word after
    a terminate in lanes 0 to 3."""
    word, lane = divmod(end, 8)
    if start_lane == 4 and lane <= 3:
        return 8 * word + 4
    start = 8 * word + start_lane
    while start - end < 5:
        start += 8
    return start


def length_for(start, end_lane, base):
    """A wire length of at least base that puts the terminate of a frame
    starting at byte `start` in lane end_lane."""
    return base + (end_lane - (start + 8 + base)) % 8


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_rx_back_to_back_shortest_gaps(dut):
    """Frames back to back at line rate, with the terminate in every lane
    and the next start in lane 0 and in lane 4 at the shortest legal gap:
    5 to 8 bytes, or lane 4 of the end word after a terminate in lanes 0
    to 3. Lengths from the minimum up to 1,536 bytes; every frame is
    received intact, with its stamp, and nothing is counted."""
    env = tp.Env(dut)
    await env.setup()
    rng = random.Random(1201)
    combos = [(end_lane, start_lane) for end_lane in range(8) for start_lane in (0, 4)]
    plan, gaps = [], {}
    start = 16
    index = 0
    for round_number, base in enumerate((64, 64, 72, 120, 64, 1529)):
        order = combos[:]
        rng.shuffle(order)
        for end_lane, start_lane in order:
            if base > 1500 and index % 4:
                length = length_for(start, end_lane, 64 + 8 * rng.randrange(4))
            else:
                length = length_for(start, end_lane, base + 8 * rng.randrange(2) * (base < 1500))
            data = wire_frame(length, index)
            end = start + 8 + len(data)
            assert end % 8 == end_lane
            plan.append((start, data, pm.XGMII_TERMINATE))
            following = next_start(end, start_lane)
            gaps[(end_lane, start_lane)] = following - end
            start = following
            index += 1
    plan.append((start, wire_frame(64, index), pm.XGMII_TERMINATE))
    received, dropped = await run_stream(env, pm.xgmii_lanes(plan), "shortest gaps")
    assert received == len(plan) and dropped == 0
    dut._log.warning("shortest gaps: %d frames, gap (bytes) by terminate lane and start lane %s", received,
                     ", ".join(f"{t}/{s}: {g}" for (t, s), g in sorted(gaps.items())))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_rx_start_inside_frame(dut):
    """A start character in lane 0 or lane 4 right after frame data, with
    no terminate or idle before it, ends that frame with a symbol error
    (a giant keeps its giant code) and the new frame is received. Cut
    frames start in either lane, right after a frame's end or a cut, and
    are cut in chains."""
    env = tp.Env(dut)
    await env.setup()
    index = 0

    def frame(length):
        nonlocal index
        index += 1
        return wire_frame(length, index)

    cases = []
    # (cut frame start lane, data bytes before the cut, next start lane)
    for first_lane in (0, 4):
        for before in (8, 12, 100, 104, 1536, 1600):
            for next_lane in (0, 4):
                shift = (next_lane - first_lane - before) % 8
                cases.append((first_lane, before + shift, next_lane))
    plan = []
    start = 16
    for first_lane, before, next_lane in cases:
        start = 8 * (start // 8 + 2) + first_lane
        cut = frame(before + 64)[:before]
        plan.append((start, cut, None))
        start += 8 + before
        assert start % 8 == next_lane
        following = frame(96)
        plan.append((start, following, pm.XGMII_TERMINATE))
        start += 8 + len(following) + 12
    # chains: a frame right after an end, then cut twice
    for end_lane in range(4):
        start = 8 * (start // 8 + 2)
        data = frame(length_for(start, end_lane, 80))
        plan.append((start, data, pm.XGMII_TERMINATE))
        start = next_start(start + 8 + len(data), 4 if end_lane % 2 else 0)
        for before in (12, 20):
            plan.append((start, frame(before + 64)[:before], None))
            start += 8 + before
        last = frame(100)
        plan.append((start, last, pm.XGMII_TERMINATE))
        start += 8 + len(last) + 12
    received, dropped = await run_stream(env, pm.xgmii_lanes(plan), "start inside a frame")
    assert received == len(plan) and dropped == 0
    errors = [e for _, _, e, _, _ in pm.xgmii_rx_outcomes(pm.xgmii_lanes(plan))]
    dut._log.warning("start inside a frame: %d frames, %d symbol errors, %d giants", received,
                     errors.count(pm.RXERR_SYMBOL), errors.count(pm.RXERR_GIANT))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_rx_lane0_after_upper_end(dut):
    """A start in lane 0 of the word after a terminate or an error
    character in lanes 4 to 7 (a gap of 1 to 4 bytes) is received or
    dropped whole and counted, never lost without a count."""
    env = tp.Env(dut)
    await env.setup()
    plan, index = [], 0
    start = 16
    for end in (pm.XGMII_TERMINATE, pm.XGMII_ERROR):
        for end_lane in range(4, 8):
            for length in (64, 200):
                index += 1
                data = wire_frame(length_for(start, end_lane, length), index)
                plan.append((start, data, end))
                start = 8 * ((start + 8 + len(data)) // 8 + 1)
    index += 1
    plan.append((start, wire_frame(100, index), pm.XGMII_TERMINATE))
    received, dropped = await run_stream(env, pm.xgmii_lanes(plan), "lane 0 after lanes 4 to 7")
    dut._log.warning("lane-0 start after an end in lanes 4 to 7: %d frames received, %d dropped and counted",
                     received, dropped)


def random_plan(rng, count):
    """Frames of random lengths and start lanes, ended by a terminate, an
    error character or the next start, at random legal gaps."""
    plan = []
    start = 16
    for index in range(count):
        roll = rng.random()
        if roll < 0.04:
            length = rng.randrange(1537, 1600)
        elif roll < 0.10:
            length = rng.randrange(1400, 1537)
        elif roll < 0.16:
            length = rng.randrange(8, 64)
        else:
            length = rng.randrange(64, 200)
        data = bytearray(wire_frame(max(length, 8), index))[:length]
        if rng.random() < 0.08:
            data[rng.randrange(len(data))] ^= 0x10
        roll = rng.random()
        if roll < 0.12 and length % 4 == 0:
            plan.append((start, bytes(data), None))
            start += 8 + length
            continue
        end_byte = pm.XGMII_ERROR if roll < 0.2 else pm.XGMII_TERMINATE
        plan.append((start, bytes(data), end_byte))
        end = start + 8 + length
        choices = [next_start(end, 0), next_start(end, 4)]
        if end % 8 >= 4:
            choices.append(8 * (end // 8 + 1))
        start = rng.choice(choices) + 4 * rng.randrange(4) * (rng.random() < 0.3)
    return plan


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_rx_random_stream(dut):
    """A long stream of random frames: runts, giants and FCS errors among
    them, ended by terminates, error characters and cuts, started in
    either lane at random legal gaps down to the shortest. Every outcome
    and count against the rules."""
    env = tp.Env(dut)
    await env.setup()
    totals = [0, 0]
    for seed in (1301, 1302):
        rng = random.Random(seed)
        plan = random_plan(rng, 250)
        received, dropped = await run_stream(env, pm.xgmii_lanes(plan), f"random stream {seed}")
        totals[0] += received
        totals[1] += dropped
    dut._log.warning("random streams: %d frames received, %d dropped and counted", *totals)


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_rx_short_gap_fifo_full(dut):
    """The core stops reading while a frame ends with its terminate in
    lane 0 and the next starts in lane 4 of that word or in lane 0 of the
    next. When the end beat waits for room, or takes the last place, the
    next frame is dropped whole and counted, and the first ends with its
    own code."""
    env = tp.Env(dut)
    await env.setup()
    capacity = await tp.stalled_capacity(env, "x")
    results = []
    for number, (start_lane, data_beats) in enumerate(
            (lane, beats) for lane in (0, 4) for beats in (capacity - 1, capacity - 2)):
        first = stored_frame(8 * data_beats + 8, 1400 + number)[:8 * data_beats + 4]
        start = 16
        end = start + 8 + len(first) + 4
        assert end % 8 == 0
        plan = [(start, tp.wire(first), pm.XGMII_TERMINATE),
                (next_start(end, start_lane), wire_frame(96, 1410 + number), pm.XGMII_TERMINATE)]
        got, counted = await tp.receive_stalled(env, "x", [pm.xgmii_words(pm.xgmii_lanes(plan))])
        errors = [f["err"] for f in got]
        results.append((start_lane, data_beats, errors, counted))
        assert errors == [pm.RXERR_NONE] and counted == 1, \
            f"start in lane {start_lane}, {data_beats} data beats: errors {errors}, {counted} drops"
        assert bytes(got[0]["data"]) == first, f"start in lane {start_lane}, {data_beats} data beats: data differ"
        await tp.receive_after(env, "x", stored_frame(100, 1420 + number))
    dut._log.info("short gap into a full FIFO: %s", results)


def padded(lanes):
    """Lanes filled with idle to the end of their word and one word more."""
    return lanes + [(pm.XGMII_IDLE, 1)] * (-len(lanes) % 8 + 8)


def lane_words(lanes):
    return pm.xgmii_words(lanes + [(pm.XGMII_IDLE, 1)] * (-len(lanes) % 8))


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_rx_start_after_broken_lane4_start(dut):
    """A lane-4 start whose delimiter is missing because the next word
    starts again: a good lane-0 start there is received, a lane-0 start
    without its delimiter is a second drop, and a lane-4 start in that
    word is received. A lane-4 frame cut by a start right after its
    delimiter ends with a symbol error, and the frame it cuts to may be
    dropped and counted, since the cut frame holds no data."""
    env = tp.Env(dut)
    await env.setup()
    mon, drops = env.x_mon, dut.x_drop_count
    idle4 = [(pm.XGMII_IDLE, 1)] * 4
    start = [(pm.XGMII_START, 1)]
    preamble = [(0x55, 0)] * 6 + [(0xD5, 0)]
    broken_lane4 = idle4 + start + [(0x55, 0)] * 3
    good = stored_frame(100, 1500)
    body = [(b, 0) for b in tp.wire(good)] + [(pm.XGMII_TERMINATE, 1)]
    other = [(b, 0) for b in wire_frame(100, 1501)] + [(pm.XGMII_TERMINATE, 1)]
    # (name, lanes, allowed (error codes, drops) results)
    cases = [
        ("good lane-0 start", broken_lane4 + start + preamble + body, [([pm.RXERR_NONE], 1)]),
        ("lane-0 start without a delimiter",
         padded(broken_lane4 + start + [(0x55, 0)] * 7 + other) + start + preamble + body, [([pm.RXERR_NONE], 2)]),
        ("lane-4 start", broken_lane4 + [(0x55, 0)] * 4 + start + preamble + body, [([pm.RXERR_NONE], 1)]),
        ("start right after a lane-4 delimiter", idle4 + start + preamble + start + preamble + body,
         [([pm.RXERR_SYMBOL, pm.RXERR_NONE], 0), ([pm.RXERR_SYMBOL], 1)]),
    ]
    for name, lanes, allowed in cases:
        base, before = len(mon.frames), int(drops.value)
        await drive_words(dut, lane_words(lanes))
        await Timer(2, "us")
        got = mon.frames[base:]
        result = ([f["err"] for f in got], int(drops.value) - before)
        assert not mon.violations, mon.violations
        assert result in allowed, f"{name}: errors and drops {result}, allowed {allowed}"
        if result[0][-1] == pm.RXERR_NONE:
            assert bytes(got[-1]["data"]) == good, f"{name}: frame differs"
        dut._log.info("%s: errors and drops %s", name, result)
