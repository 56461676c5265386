"""10G transmit: lane 0 and lane 4 starts, the deficit idle count and the
launch gate, with the gaps expected from the interface page's table."""

import random
import struct
import zlib

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time

import port_model as pm
from test_port import X_TX_PS, Env, ether

START, TERMINATE, ERROR, IDLE = 0xFB, 0xFD, 0xFE, 0x07
IDLE_WORD = 0x0707070707070707
LANE_PS = X_TX_PS / 8


def gaps_after(stored_lengths, dic=0):
    """Gap after each frame of a back-to-back run and the deficit count
    after it, from the interface page's table (XGMII ports 8 and 9,
    Transmit). The run starts with the given count."""
    out = []
    for stored in stored_lengths:
        k = max(stored, 60) % 4
        if k == 0:
            gap = 12
        elif dic + k <= 3:
            gap = 12 - k
            dic += k
        else:
            gap = 16 - k
            dic += k - 4
        out.append((gap, dic))
    return out


def wire_bytes(stored):
    """Frame bytes after the delimiter: zero padding up to 60 bytes, then
    the CRC-32 of the padded frame, least significant byte first."""
    padded = stored + bytes(max(0, 60 - len(stored)))
    return padded + struct.pack("<I", zlib.crc32(padded) & 0xFFFFFFFF)


class XgmiiWire:
    """Frames on the XGMII transmit pins, read lane by lane at every port
    clock edge. Positions count bytes from the first word seen."""

    def __init__(self, dut):
        self.dut = dut
        self.frames = []
        self.faults = []
        self.current = None
        self.word = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.x_tx_clk)
            await ReadOnly()
            data = int(dut.xgmii_txd.value)
            ctrl = int(dut.xgmii_txc.value)
            t_ps = get_sim_time("ps")
            word = self.word
            self.word += 1
            if self.current is None and data == IDLE_WORD and ctrl == 0xFF:
                continue
            for lane in range(8):
                byte = data >> (8 * lane) & 0xFF
                control = ctrl >> lane & 1
                pos = 8 * word + lane
                if self.current is None:
                    if control and byte == START:
                        if lane not in (0, 4):
                            self.faults.append(f"start in lane {lane} at byte {pos}")
                        self.current = {"start": pos, "lane": lane, "t_ps": t_ps + lane * LANE_PS,
                                        "body": bytearray()}
                    elif not (control and byte == IDLE):
                        self.faults.append(f"lane {lane} {byte:#04x}/{control} outside a frame at byte {pos}")
                elif control:
                    self.current["end"] = pos
                    self.current["error"] = byte != TERMINATE
                    self.frames.append(self.current)
                    self.current = None
                else:
                    self.current["body"] += bytes([byte])

    async def wait_frames(self, count, timeout_us):
        async def waiter():
            while len(self.frames) < count:
                await RisingEdge(self.dut.x_tx_clk)
        await with_timeout(waiter(), timeout_us, "us")


def frame_problem(frame, stored):
    """Difference between a frame on the pins and the padded stored frame
    with its FCS, or an empty string."""
    body = bytes(frame["body"])
    expected = pm.PREAMBLE[1:] + wire_bytes(stored)
    if frame["error"]:
        return "ends with an error character"
    if body == expected:
        return ""
    if len(body) != len(expected):
        return f"{len(body)} bytes after the start character, {len(expected)} expected"
    first = next(i for i in range(len(body)) if body[i] != expected[i])
    return f"byte {first} is {body[first]:#04x}, {expected[first]:#04x} expected"


async def push_beats(dut, beats):
    """One beat per core cycle into the 10G transmit FIFO while it is ready."""
    for beat in beats:
        await FallingEdge(dut.clk)
        dut.x_txq_valid.value = 1
        dut.x_txq_data.value = beat
        while not int(dut.x_txq_ready.value):
            await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.x_txq_valid.value = 0


def check_run(frames, stored_lengths, items, dic=0):
    """Frames of one back-to-back run: bytes, start lanes, every gap against
    the table and the running deficit. Returns a list of problems."""
    problems = []
    expected = gaps_after(stored_lengths, dic)
    deficit = dic
    for index, (frame, stored) in enumerate(zip(frames, items)):
        problem = frame_problem(frame, stored)
        if problem:
            problems.append(f"frame {index} (stored {len(stored)}): {problem}")
        if frame["lane"] not in (0, 4):
            problems.append(f"frame {index}: start in lane {frame['lane']}")
        if index == 0:
            continue
        gap = frame["start"] - frames[index - 1]["end"]
        want = expected[index - 1][0]
        if gap != want:
            problems.append(f"gap before frame {index} (after stored {len(items[index - 1])}): {gap} bytes, "
                            f"{want} expected")
        if not 9 <= gap <= 15:
            problems.append(f"gap before frame {index}: {gap} bytes, outside 9 to 15")
        deficit += 12 - gap
        if not 0 <= deficit <= 3:
            problems.append(f"gaps up to frame {index} add up to {deficit} bytes short of 12 per gap")
    return problems


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_tx10g_all_lengths(dut):
    """Every wire length from 64 to 1,518 bytes once, in a shuffled order,
    and six frames stored shorter than 60 bytes or just above, back to back
    through the 10G transmit MAC. Every frame is compared byte for byte, and
    every gap with the table's gap from a deficit count that starts at 0."""
    env = Env(dut)
    await env.setup()
    rng = random.Random(64)
    stored_lengths = list(range(60, 1515))
    rng.shuffle(stored_lengths)
    for position, length in zip((5, 100, 400, 700, 1000, 1300), (14, 33, 59, 1, 7, 57)):
        stored_lengths.insert(position, length)
    items = [bytes(rng.getrandbits(8) for _ in range(length)) for length in stored_lengths]
    beats = [beat for stored in items for beat in pm.tx_beats(stored, 0)]
    wire = XgmiiWire(dut)
    late, aborts = int(dut.x_late_count.value), int(dut.x_abort_count.value)
    await push_beats(dut, beats)
    await wire.wait_frames(len(items), 2000)
    await Timer(1, "us")
    problems = wire.faults + check_run(wire.frames, stored_lengths, items)
    if len(wire.frames) != len(items):
        problems.append(f"{len(wire.frames)} frames on the pins for {len(items)} pushed")
    if int(dut.x_late_count.value) != late or int(dut.x_abort_count.value) != aborts:
        problems.append("late or abort pulse raised")
    gaps = [b["start"] - a["end"] for a, b in zip(wire.frames, wire.frames[1:])]
    lanes = [f["lane"] for f in wire.frames]
    dut._log.warning("%d frames back to back: gaps %d to %d bytes, mean %.3f; %d lane-0 and %d lane-4 starts",
                     len(wire.frames), min(gaps), max(gaps), sum(gaps) / len(gaps), lanes.count(0), lanes.count(4))
    for text in problems[:10]:
        dut._log.error(text)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_tx10g_launch_lanes(dut):
    """TT frames with launch times spread over the 6.4 ns of a word: each
    starts in lane 0 or lane 4, both lanes are used, and the start
    character's time (the driving edge plus 0.8 ns per lane before it) is
    within one port cycle of the launch time in cluster time."""
    env = Env(dut)
    await env.setup(offset_ns=-7_777)
    rng = random.Random(17)
    wire = XgmiiWire(dut)
    late = int(dut.x_late_count.value)
    errors = {0: [], 4: []}
    for number in range(64):
        lead_ps = (700 + rng.randrange(300)) * 1000
        launch_ns = int(env.tb.cluster_ns(get_sim_time("ps") + lead_ps)) + number % 7
        stored = ether(60 + rng.randrange(80), 300 + number)
        header = pm.TXH_LAUNCH_EN | (launch_ns & ((1 << 40) - 1))
        before = len(wire.frames)
        await push_beats(dut, pm.tx_beats(stored, header))
        await wire.wait_frames(before + 1, 20)
        frame = wire.frames[-1]
        problem = frame_problem(frame, stored)
        assert not problem, f"launch {number}: {problem}"
        errors[frame["lane"]].append(env.tb.cluster_ns(frame["t_ps"]) - launch_ns)
        await Timer(rng.randrange(200, 600), "ns")
    assert not wire.faults, wire.faults[:5]
    every = errors[0] + errors[4]
    worst = max(abs(e) for e in every)
    dut._log.warning("10G launch error over %d launches (%d in lane 0, %d in lane 4): max %.3f ns "
                     "(%.2f port cycles), mean %.3f ns", len(every), len(errors[0]), len(errors[4]), worst,
                     worst * 1000 / X_TX_PS, sum(every) / len(every))
    assert errors[0] and errors[4], "launches did not use both lanes"
    assert worst <= X_TX_PS / 1000, "launch outside one port cycle"
    assert int(dut.x_late_count.value) == late, "late pulse for a launch in time"


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_tx10g_not_ready(dut):
    """A frame that leaves a deficit behind is followed by one pushed only
    after a delay, so it is not ready when the gap ends. That frame starts
    in lane 0 or lane 4 with a gap of more than the table's, and the frames
    pushed right behind it keep the table's gaps from a count of 0. With no
    delay the same frames run back to back from the count the first one
    left."""
    env = Env(dut)
    await env.setup()
    rng = random.Random(23)
    wire = XgmiiWire(dut)
    # the first frame leaves a count of 1; a count kept at 1 would give the
    # second frame (remainder 3) a gap of 13 and not 9
    first_length, run_lengths = 61, [63, 62, 65, 66, 63, 67]
    summary = []
    on_time = late = 0
    for delay_ns in [0] + [rng.randrange(20, 400) for _ in range(12)]:
        items = [ether(first_length, 600 + delay_ns)] + [ether(n, 700 + i) for i, n in enumerate(run_lengths)]
        mark = len(wire.frames)
        await push_beats(dut, pm.tx_beats(items[0], 0))
        if delay_ns:
            await Timer(delay_ns, "ns")
        await push_beats(dut, [beat for stored in items[1:] for beat in pm.tx_beats(stored, 0)])
        await wire.wait_frames(mark + len(items), 40)
        frames = wire.frames[mark:]
        gap = frames[1]["start"] - frames[0]["end"]
        table_gap = gaps_after([first_length])[0][0]
        if gap == table_gap:
            # on time, so the count of the first frame carries on
            on_time += 1
            problems = check_run(frames, [len(s) for s in items], items)
        else:
            late += 1
            assert gap > table_gap, f"delay {delay_ns} ns: gap of {gap} bytes, {table_gap} at least"
            problems = check_run(frames[1:], [len(s) for s in items[1:]], items[1:])
            problems += [f"first frame: {p}" for p in [frame_problem(frames[0], items[0])] if p]
            if frames[1]["lane"] not in (0, 4):
                problems.append(f"late frame starts in lane {frames[1]['lane']}")
        assert not problems, f"delay {delay_ns} ns: {problems}"
        summary.append(f"{delay_ns} ns: gap {gap}, lane {frames[1]['lane']}")
        await Timer(2, "us")
    assert not wire.faults, wire.faults[:5]
    assert on_time and late, f"{on_time} frames on time and {late} late at the gap end"
    dut._log.warning("not ready at the gap end: %s", "; ".join(summary))
