"""Port block length sweep: wire lengths from 64 to 1,536 bytes through both MACs at the minimum gap."""

import os
import random
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

import port_model as pm
import test_port as tp

CORE_PS = tp.CORE_PS
G_RX_PS = tp.G_RX_PS
G_TX_PS = tp.G_TX_PS
X_RX_PS = tp.X_RX_PS
X_TX_PS = tp.X_TX_PS

ALL_LENGTHS = list(range(pm.MIN_WIRE, pm.MAX_WIRE + 1))

# The simulator runs this sweep at about 18 us of simulated time per
# second, so every length at 1G (about 9.7 ms per direction, nine minutes)
# does not fit the suite's time. Above 200 bytes the 1G streams take every fifth
# length, which still reaches every length modulo 8, and the transmit
# stream is offset by two so the two directions send different lengths.
# ALS_SWEEP_1G_STEP=1 (make test-port-sweep-full) sends every length.
G_STEP = int(os.environ.get("ALS_SWEEP_1G_STEP", "5"))
G_DENSE_TO = 200


def sparse_lengths(offset):
    lengths = list(range(pm.MIN_WIRE, G_DENSE_TO + 1))
    lengths += list(range(G_DENSE_TO + 1 + offset % G_STEP, pm.MAX_WIRE + 1, G_STEP))
    if lengths[-1] != pm.MAX_WIRE:
        lengths.append(pm.MAX_WIRE)
    return lengths


G_RX_LENGTHS = sparse_lengths(0)
G_TX_LENGTHS = sparse_lengths(2)

# stream limits
IDLE_LIMIT_NS = 20_000
X_IDLE = 0x0707070707070707
START, TERMINATE, IDLE = 0xFB, 0xFD, 0x07


def stored_frame(length, index):
    """Stored bytes (no FCS) of a frame of `length` wire bytes, tagged
    with its index and length."""
    rng = random.Random(length * 10007 + index)
    head = bytes.fromhex("020000000001020000000102") + b"\x88\xb7"
    head += index.to_bytes(2, "big") + length.to_bytes(2, "big")
    return head + rng.randbytes(length - 4 - len(head))


def xgmii_rx_plan(lengths):
    """Start positions (bytes from the first word) for every length in
    lane 0 and in lane 4. Each start is the earliest lane-0 or lane-4
    position at least 12 bytes after the terminate character, and the
    next length for that lane is taken, so every gap is 12 to 15 bytes."""
    pending = {0: list(lengths), 4: list(lengths)}
    plan = []
    pos = 16
    while pending[0] or pending[4]:
        lane = pos % 8
        if not pending[lane]:
            pos += 4
            continue
        length = pending[lane].pop(0)
        plan.append((pos, length))
        pos = -(-(pos + 8 + length + pm.MIN_GAP) // 4) * 4
    return plan


def xgmii_rx_words(plan, wires):
    """Data and control words of the planned frames."""
    end = plan[-1][0] + 8 + len(wires[-1]) + 1
    total = -(-end // 8) * 8 + 16
    data = bytearray([IDLE]) * total
    ctrl = bytearray([1]) * total
    for (pos, _), frame in zip(plan, wires):
        body = pm.PREAMBLE[1:] + frame
        data[pos] = START
        data[pos + 1:pos + 1 + len(body)] = body
        ctrl[pos + 1:pos + 1 + len(body)] = bytes(len(body))
        data[pos + 1 + len(body)] = TERMINATE
    words, ctrls, masks = [], [], {}
    for i in range(0, total, 8):
        words.append(int.from_bytes(data[i:i + 8], "little"))
        key = bytes(ctrl[i:i + 8])
        if key not in masks:
            masks[key] = sum(bit << k for k, bit in enumerate(key))
        ctrls.append(masks[key])
    return words, ctrls


def gmii_rx_bytes(wires):
    """Per-cycle data and valid of back-to-back frames, and the cycle at
    which each frame starts."""
    data, valid, starts = bytearray(4), bytearray(4), []
    for frame in wires:
        starts.append(len(data))
        body = pm.PREAMBLE + frame
        data += body + bytes(pm.MIN_GAP)
        valid += b"\x01" * len(body) + bytes(pm.MIN_GAP)
    return data, valid, starts


def describe(expected, seen):
    if len(expected) != len(seen):
        return f"{len(expected)} bytes expected, {len(seen)} seen"
    first = next(i for i, (a, b) in enumerate(zip(expected, seen)) if a != b)
    return f"first difference at byte {first}: {expected[first]:#04x} expected, {seen[first]:#04x} seen"


class SweepEnv(tp.Env):
    """Clocks, resets, time base and receive monitors, with no pin models:
    the sweep drives and samples the pins itself."""

    async def setup(self, offset_ns=0):
        dut = self.dut
        resets = (dut.rst_n, dut.g_rx_rst_n, dut.g_tx_rst_n, dut.x_rx_rst_n, dut.x_tx_rst_n)
        for sig in resets:
            sig.value = 0
        await Timer(1000, "ps")
        start = get_sim_time("ps")
        t0 = (start // CORE_PS + 1) * CORE_PS
        await Timer(t0 - start, "ps")
        # clocks run in the simulator interface, not in Python tasks, which
        # more than doubles the simulation speed
        self.clocks = [Clock(dut.clk, CORE_PS, unit="ps", impl="gpi")]
        self.clocks[-1].start()
        self.tb = pm.TimeBase(CORE_PS, t0, local0_ns=1_000_000 + random.randrange(10**6))
        for sig, period in ((dut.g_rx_clk, G_RX_PS), (dut.g_tx_clk, G_TX_PS),
                            (dut.x_rx_clk, X_RX_PS), (dut.x_tx_clk, X_TX_PS)):
            await Timer(random.randrange(1, 997), "ps")
            self.clocks.append(Clock(sig, period, unit="ps", impl="gpi"))
            self.clocks[-1].start()
        self.sampler = cocotb.start_soon(self.sample_driver())
        await self.reset_all()
        self.g_mon = tp.RxMonitor(dut, "g")
        self.x_mon = tp.RxMonitor(dut, "x")
        await Timer(20, "us")


class Stream:
    """Outcome of one direction of one port."""

    def __init__(self, name, count):
        self.name = name
        self.count = count
        self.failures = []
        self.notes = ""
        self.end_ns = 0

    def fail(self, text):
        self.failures.append(text)


# receive

async def drive_gmii(dut, data, valid, starts, times):
    edge = RisingEdge(dut.g_rx_clk)
    rxd, dv = dut.gmii_rxd, dut.gmii_rx_dv
    starts = set(starts)
    last_dv = 0
    for i in range(len(data)):
        await edge
        rxd.value = data[i]
        if valid[i] != last_dv:
            last_dv = valid[i]
            dv.value = last_dv
        if i in starts:
            times.append(get_sim_time("ps"))


async def drive_xgmii(dut, words, ctrls, starts, times):
    edge = RisingEdge(dut.x_rx_clk)
    rxd, rxc = dut.xgmii_rxd, dut.xgmii_rxc
    starts = set(starts)
    last_ctrl = 0xFF
    for i in range(len(words)):
        await edge
        rxd.value = words[i]
        if ctrls[i] != last_ctrl:
            last_ctrl = ctrls[i]
            rxc.value = last_ctrl
        if i in starts:
            times.append(get_sim_time("ps"))


async def wait_frames(mon, count):
    deadline = get_sim_time("ns") + IDLE_LIMIT_NS
    while len(mon.frames) < count and get_sim_time("ns") < deadline:
        await Timer(500, "ns")


def check_rx(stream, env, mon, cases, times, period_ps):
    """Compare each received frame with the model's outcome, including the
    start-of-frame stamp. cases holds (wire, lane) per sent frame."""
    if mon.violations:
        stream.fail(f"beat order: {mon.violations[:3]}")
    if mon.cut:
        stream.fail(f"{mon.cut} frames flushed")
    if len(mon.frames) != len(cases):
        stream.fail(f"{len(mon.frames)} frames received for {len(cases)} sent")
    tolerance = period_ps / 4000 + 0.05
    worst = 0.0
    for index, (got, (frame, lane), t_start) in enumerate(zip(mon.frames, cases, times)):
        err, stored = pm.rx_expect(frame)
        case = f"frame {index}, wire length {len(frame)}, start lane {lane}"
        if got["err"] != err:
            stream.fail(f"{case}: error code {err} expected, {got['err']} seen")
            continue
        if bytes(got["data"]) != stored:
            stream.fail(f"{case}: stored bytes differ, {describe(stored, bytes(got['data']))}")
            continue
        # the stamp names the edge at which the source drove the first byte
        expected = env.tb.local_ns(t_start) + lane * pm.XGMII_LANE_NS
        error = got["ts"] / tp.Q16 - expected
        worst = max(worst, abs(error))
        if abs(error) > tolerance:
            stream.fail(f"{case}: stamp {got['ts'] / tp.Q16:.3f} ns, {expected:.3f} ns expected")
    stream.notes = f"stamp error max {worst:.3f} ns"


async def run_rx_1g(env, stream, lengths):
    wires = [tp.wire(stored_frame(length, i)) for i, length in enumerate(lengths)]
    data, valid, starts = gmii_rx_bytes(wires)
    times = []
    await drive_gmii(env.dut, data, valid, starts, times)
    await wait_frames(env.g_mon, len(wires))
    stream.end_ns = get_sim_time("ns")
    check_rx(stream, env, env.g_mon, [(w, 0) for w in wires], times, G_RX_PS)


async def run_rx_10g(env, stream, lengths):
    plan = xgmii_rx_plan(lengths)
    wires = [tp.wire(stored_frame(length, i)) for i, (_, length) in enumerate(plan)]
    words, ctrls = xgmii_rx_words(plan, wires)
    times = []
    await drive_xgmii(env.dut, words, ctrls, [pos // 8 for pos, _ in plan], times)
    await wait_frames(env.x_mon, len(wires))
    stream.end_ns = get_sim_time("ns")
    cases = [(w, pos % 8) for w, (pos, _) in zip(wires, plan)]
    check_rx(stream, env, env.x_mon, cases, times, X_RX_PS)
    lanes = [pos % 8 for pos, _ in plan]
    stream.notes += f", starts in lane 0: {lanes.count(0)}, lane 4: {lanes.count(4)}"


# transmit

async def push_tx(dut, prefix, beats, done):
    """Write beats into a transmit FIFO whenever it has room, so the MAC
    never waits for data."""
    fall = FallingEdge(dut.clk)
    valid = getattr(dut, prefix + "_txq_valid")
    data = getattr(dut, prefix + "_txq_data")
    ready = getattr(dut, prefix + "_txq_ready")
    rise = RisingEdge(ready)
    await fall
    valid.value = 1
    index = 0
    while index < len(beats):
        data.value = beats[index]
        if int(ready.value):
            index += 1
            await fall
        else:
            await rise
            await fall
    valid.value = 0
    done.append(get_sim_time("ns"))


async def sink_gmii(dut, count, frames, done):
    """Frames on the GMII transmit pins with the idle cycles before each."""
    edge = RisingEdge(dut.g_tx_clk)
    en, txd = dut.gmii_tx_en, dut.gmii_txd
    idle_limit = IDLE_LIMIT_NS * 1000 // G_TX_PS
    current, idle, gap = None, 0, None
    while len(frames) < count:
        await edge
        if int(en.value):
            if current is None:
                current = bytearray()
                gap = idle if frames else None
            current.append(int(txd.value))
        else:
            if current is not None:
                frames.append((bytes(current), gap, None, ""))
                current = None
                idle = 0
            idle += 1
            if done and idle > idle_limit:
                break


async def sink_xgmii(dut, count, frames, done):
    """Frames on the XGMII transmit pins: bytes after the start character,
    the start position and the gap from the terminate character."""
    edge = RisingEdge(dut.x_tx_clk)
    txd, txc = dut.xgmii_txd, dut.xgmii_txc
    idle_limit = IDLE_LIMIT_NS * 1000 // X_TX_PS
    current, start, end, gap, fault = None, 0, None, None, ""
    word = 0
    idle = 0
    while len(frames) < count:
        await edge
        word += 1
        ctrl = int(txc.value)
        data = int(txd.value)
        if current is None:
            if ctrl == 0xFF and data == X_IDLE:
                idle += 1
                if done and idle > idle_limit:
                    break
                continue
            idle = 0
            lanes = data.to_bytes(8, "little")
            first = next((k for k in range(8) if lanes[k] != IDLE or not (ctrl >> k) & 1), 0)
            start = word * 8 + first
            gap = start - end if end is not None else None
            fault = ""
            if first not in (0, 4) or ctrl != (0x01 if first == 0 else 0x1F) or lanes[first] != START:
                fault = f"start word {data:#018x}/{ctrl:#04x}"
            current = bytearray(lanes[first + 1:])
            continue
        lanes = data.to_bytes(8, "little")
        if ctrl == 0:
            current += lanes
            continue
        k = next(k for k in range(8) if (ctrl >> k) & 1)
        current += lanes[:k]
        end = word * 8 + k
        if lanes[k] != TERMINATE or ctrl >> k != 0xFF >> k or lanes[k + 1:] != bytes([IDLE]) * (7 - k):
            fault = fault or f"end word {data:#018x}/{ctrl:#04x}"
        frames.append((bytes(current), gap, start, fault))
        current = None


def check_tx(stream, items, frames, preamble, gap_ok):
    if len(frames) != len(items):
        stream.fail(f"{len(frames)} frames sent for {len(items)} stored")
    gaps = []
    for index, (stored, frame) in enumerate(zip(items, frames)):
        body, gap, start, fault = frame
        case = f"frame {index}, stored length {len(stored)} (wire {len(stored) + 4})"
        if fault:
            stream.fail(f"{case}: {fault}")
            continue
        if body[:len(preamble)] != preamble:
            stream.fail(f"{case}: preamble {body[:len(preamble)].hex()}")
            continue
        expected = pm.tx_expect(stored, 0, 0)
        if body[len(preamble):] != expected:
            stream.fail(f"{case}: wire bytes differ, {describe(expected, body[len(preamble):])}")
            continue
        if gap is not None:
            gaps.append(gap)
            problem = gap_ok(gap, items[index - 1])
            if problem:
                stream.fail(f"{case}: {problem}")
    if gaps:
        stream.notes = f"gap {min(gaps)} to {max(gaps)} bytes"


async def run_tx(env, stream, prefix, lengths):
    dut = env.dut
    items = [stored_frame(length, i) for i, length in enumerate(lengths)]
    beats = [beat for stored in items for beat in pm.tx_beats(stored, 0)]
    frames, done = [], []
    er_count = [0]
    if prefix == "g":
        sink = cocotb.start_soon(sink_gmii(dut, len(items), frames, done))
        er_watch = cocotb.start_soon(count_rises(dut.gmii_tx_er, er_count))
    else:
        sink = cocotb.start_soon(sink_xgmii(dut, len(items), frames, done))
        er_watch = None
    aborts = int(getattr(dut, prefix + "_abort_count").value)
    late = int(getattr(dut, prefix + "_late_count").value)
    await push_tx(dut, prefix, beats, done)
    await sink
    stream.end_ns = get_sim_time("ns")
    if er_watch:
        er_watch.cancel()
    if prefix == "g":
        if er_count[0]:
            stream.fail(f"TX_ER raised {er_count[0]} times")

        def gap_ok(gap, previous):
            return "" if gap == pm.MIN_GAP else f"gap of {gap} byte times, {pm.MIN_GAP} expected"
    else:

        deficit = [0]

        def gap_ok(gap, previous):
            expected, deficit[0] = pm.xgmii_tx_gap(len(previous), deficit[0])
            return "" if gap == expected else f"gap of {gap} bytes, {expected} expected"

    preamble = pm.PREAMBLE if prefix == "g" else pm.PREAMBLE[1:]
    check_tx(stream, items, frames, preamble, gap_ok)
    if int(getattr(dut, prefix + "_abort_count").value) != aborts:
        stream.fail("tx_abort_pulse raised")
    if int(getattr(dut, prefix + "_late_count").value) != late:
        stream.fail("tx_late_pulse raised")


async def count_rises(signal, count):
    while True:
        await RisingEdge(signal)
        count[0] += 1


def sweep_duration_us():
    x_rx = xgmii_rx_plan(ALL_LENGTHS)[-1][0] * X_RX_PS / 8e6
    x_tx = sum(length + 8 + 19 for length in ALL_LENGTHS) * X_TX_PS / 8e6
    g_rx = sum(length + 8 + pm.MIN_GAP for length in G_RX_LENGTHS) * G_RX_PS / 1e6
    g_tx = sum(length + 8 + pm.MIN_GAP for length in G_TX_LENGTHS) * G_TX_PS / 1e6
    return max(x_rx, x_tx, g_rx, g_tx)


# watchdog at 1.5 times the longest stream, plus setup and drain
WATCHDOG_US = int(1.5 * sweep_duration_us()) + 100


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_length_sweep(dut):
    """Every wire length from 64 to 1,536 bytes through the 10G receive
    MAC twice (a start in lane 0 and one in lane 4) and once through the
    10G transmit MAC, and through both 1G MACs every length up to 200
    bytes and every fifth length above (201, 206, ... on receive, 203,
    208, ... on transmit, plus 1,536), all back to back at the minimum
    gap with the receive FIFOs drained at full rate. The four streams run
    at once. Every frame is compared with the model: receive error code,
    stored bytes and stamp, transmit wire bytes and gap."""
    env = SweepEnv(dut)
    await env.setup()
    wall = time.time()
    begin_ns = get_sim_time("ns")
    streams = {
        "1G receive": Stream("1G receive", len(G_RX_LENGTHS)),
        "1G transmit": Stream("1G transmit", len(G_TX_LENGTHS)),
        "10G receive": Stream("10G receive", 2 * len(ALL_LENGTHS)),
        "10G transmit": Stream("10G transmit", len(ALL_LENGTHS)),
    }
    tasks = [
        cocotb.start_soon(run_rx_1g(env, streams["1G receive"], G_RX_LENGTHS)),
        cocotb.start_soon(run_tx(env, streams["1G transmit"], "g", G_TX_LENGTHS)),
        cocotb.start_soon(run_rx_10g(env, streams["10G receive"], ALL_LENGTHS)),
        cocotb.start_soon(run_tx(env, streams["10G transmit"], "x", ALL_LENGTHS)),
    ]
    for task in tasks:
        await task
    end_ns = get_sim_time("ns")
    seconds = time.time() - wall
    dut._log.warning("sweep: %.1f us simulated in %.1f s (%.1f us/s)", (end_ns - begin_ns) / 1000, seconds,
                     (end_ns - begin_ns) / 1000 / seconds)
    for stream in streams.values():
        dut._log.warning("%s: %d frames, %d failures, done after %.1f us, %s", stream.name, stream.count,
                         len(stream.failures), (stream.end_ns - begin_ns) / 1000, stream.notes)
        for text in stream.failures[:10]:
            dut._log.error("%s: %s", stream.name, text)
    failed = [f"{s.name}: {len(s.failures)} failures, first: {s.failures[0]}" for s in streams.values() if s.failures]
    assert not failed, "; ".join(failed)
