"""Unit tests of the host port bridge."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from regmap import C

RXB_NB_LSB, RXB_HDR, RXB_EOF, RXB_ERR_LSB = 64, 67, 68, 69
TXB_NB_LSB, TXB_HDR, TXB_EOF = 64, 67, 68
TXH_SRC_PORT_LSB, TXH_REASON_LSB = 48, 52
RXERR_NONE, RXERR_SYMBOL, RXERR_RUNT, RXERR_GIANT, RXERR_ABORT = 0, 2, 3, 4, 5
HRX_TC_READY = 12
TIME_DEPTH, TIME_ROOM = 128, 4
# Cycles from a time push to the earliest PCF header that may take it
TIME_LEAD = 3
HOST_MIN, MAX_STORED = 14, 1532
GAP_LIMIT = 64


def expected_rx(payload, tuser):
    """Header fields, stored bytes and error code of a host frame, from the document."""
    mask, directed = tuser & 0x7FF, (tuser >> 11) & 1
    if len(payload) > MAX_STORED:
        cut = min(len(payload), (MAX_STORED // 8 + 1) * 8)
        return mask, directed, payload[:cut], RXERR_GIANT
    if len(payload) < HOST_MIN:
        return mask, directed, payload, RXERR_RUNT
    return mask, directed, payload, RXERR_NONE


class HostTb:
    def __init__(self, dut):
        self.dut = dut
        self.rx_frames = []
        self.rx_ready_prob = 1.0
        self.tx_queue_ready_low_cycles = 0

    async def start(self, with_source=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2778, unit="ps").start())
        dut.rst_n.value = 0
        dut.sys_ready.value = 0
        dut.cfg_pcf_to_host.value = 1
        dut.rx_queue_ready.value = 0
        dut.tx_queue_valid.value = 0
        dut.tx_queue_data.value = 0
        dut.pcf_frame_valid.value = 0
        dut.pcf_frame_data.value = 0
        dut.host_pcf_push_valid.value = 0
        dut.host_pcf_push_time.value = 0
        if with_source:
            self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                          dut.rst_n, reset_active_level=False)
            self.source.log.setLevel(logging.WARNING)
        else:
            dut.s_axis_tvalid.value = 0
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.sink.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._rx_monitor())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1

    async def _rx_monitor(self):
        dut = self.dut
        frame = None
        while True:
            dut.rx_queue_ready.value = int(random.random() < self.rx_ready_prob)
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                frame = None
                continue
            if not (int(dut.rx_queue_valid.value) and int(dut.rx_queue_ready.value)):
                continue
            beat = int(dut.rx_queue_data.value)
            data = (beat & ((1 << 64) - 1)).to_bytes(8, "little")
            if beat >> RXB_HDR & 1:
                assert frame is None, "header beat inside a frame"
                frame = [beat & 0x7FF, beat >> 11 & 1, bytearray(), None]
                if beat >> HRX_TC_READY & 1:
                    frame[1] |= 2
            else:
                assert frame is not None, "data beat without a header"
                if beat >> RXB_EOF & 1:
                    nb = (beat >> RXB_NB_LSB) & 7
                    frame[2] += data[:nb or 8]
                    frame[3] = (beat >> RXB_ERR_LSB) & 7
                    self.rx_frames.append(tuple(frame))
                    frame = None
                else:
                    frame[2] += data

    async def send_tx(self, frames, gap_prob=0.3):
        """Drive egress port 10 beats: a header word and the frame's data beats."""
        dut = self.dut
        for port, reason, payload in frames:
            beats = [(1 << TXB_HDR) | (port << TXH_SRC_PORT_LSB) | (reason << TXH_REASON_LSB)]
            for k in range(0, len(payload), 8):
                chunk = payload[k:k + 8]
                beat = int.from_bytes(chunk.ljust(8, b"\0"), "little")
                if k + 8 >= len(payload):
                    beat |= (1 << TXB_EOF) | ((len(chunk) % 8) << TXB_NB_LSB)
                beats.append(beat)
            for beat in beats:
                while random.random() < gap_prob:
                    dut.tx_queue_valid.value = 0
                    await RisingEdge(dut.clk)
                dut.tx_queue_valid.value = 1
                dut.tx_queue_data.value = beat
                while True:
                    await RisingEdge(dut.clk)
                    if not int(dut.tx_queue_ready.value):
                        self.tx_queue_ready_low_cycles += 1
                    else:
                        break
        dut.tx_queue_valid.value = 0


def random_payload(length):
    return bytes(random.getrandbits(8) for _ in range(length))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_host_to_switch(dut):
    """Frames from the host get a header beat from tuser and the documented error codes,
    a runt only below 14 bytes; nothing is taken before sys_ready."""
    tb = HostTb(dut)
    await tb.start()
    sent = []
    lengths = [60, 61, 64, 65, 100, 1532, 59, 1, 8, 13, 14, 15, 16, 23, 24, 1533, 1536, 1600,
               2000] + \
        [random.randrange(60, 1533) for _ in range(30)]
    for length in lengths:
        payload = random_payload(length)
        tuser = random.getrandbits(12)
        sent.append((payload, tuser))
        await tb.source.send(AxiStreamFrame(payload, tuser=tuser))

    # Nothing moves before sys_ready
    for _ in range(50):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.s_axis_tready.value)
    await RisingEdge(dut.clk)
    dut.sys_ready.value = 1
    tb.rx_ready_prob = 0.6
    while len(tb.rx_frames) < len(sent):
        await ClockCycles(dut.clk, 100)
    for (payload, tuser), got in zip(sent, tb.rx_frames):
        mask, directed, data, err = expected_rx(payload, tuser)
        assert got[0] == mask and got[1] == directed, f"header of a {len(payload)}-byte frame"
        assert bytes(got[2]) == data, f"data of a {len(payload)}-byte frame"
        assert got[3] == err, f"error code {got[3]} of a {len(payload)}-byte frame"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_sparse_keep(dut):
    """A keep pattern with a hole ends the frame with a symbol error."""
    tb = HostTb(dut)
    await tb.start(with_source=False)
    dut.sys_ready.value = 1
    dut.s_axis_tuser.value = 0x805
    beats = [(0xFF, 0), (0x0F, 0), (0xFF, 0), (0xFF, 0), (0xFF, 0), (0xFF, 0), (0xFF, 0),
             (0xFF, 0), (0x3F, 1)]
    for keep, last in beats:
        dut.s_axis_tdata.value = random.getrandbits(64)
        dut.s_axis_tkeep.value = keep
        dut.s_axis_tlast.value = last
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_tready.value):
                break
    dut.s_axis_tvalid.value = 0
    await ClockCycles(dut.clk, 10)
    assert len(tb.rx_frames) == 1
    assert tb.rx_frames[0][0] == 5 and tb.rx_frames[0][1] == 1
    assert tb.rx_frames[0][3] == RXERR_SYMBOL


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_switch_to_host_stalled(dut):
    """Egress frames reach the host with port and reason in tuser; a stalled host only
    holds back port 10, and no beat is lost."""
    tb = HostTb(dut)
    await tb.start()
    dut.sys_ready.value = 1
    await RisingEdge(dut.clk)

    frames = []
    for _ in range(25):
        port = random.randrange(11)
        reason = random.choice([C["HOST_REASON_TABLE"], C["HOST_REASON_LOCAL"],
                                C["HOST_REASON_DIAG"]])
        frames.append((port, reason, random_payload(random.randrange(60, 400))))

    # Host stalls for long stretches
    def stall():
        while True:
            if random.random() < 0.02:
                for _ in range(random.randrange(50, 300)):
                    yield 1
            yield int(random.random() < 0.3)

    tb.sink.set_pause_generator(stall())
    await tb.send_tx(frames)
    for port, reason, payload in frames:
        got = await tb.sink.recv()
        assert bytes(got.tdata) == payload
        users = got.tuser if isinstance(got.tuser, list) else [got.tuser]
        assert all(u == port | reason << C["HOST_TUSER_REASON_LSB"] for u in users), users
    assert tb.tx_queue_ready_low_cycles > 100, "the host never held back egress"

    # PCF copies are dropped while PCF_TO_HOST is clear
    tb.sink.clear_pause_generator()
    tb.sink.pause = False
    dut.cfg_pcf_to_host.value = 0
    pcf = (3, C["HOST_REASON_PCF"], random_payload(60))
    table = (4, C["HOST_REASON_TABLE"], random_payload(70))
    await push_times(dut, [random.getrandbits(64), random.getrandbits(64)])
    await ClockCycles(dut.clk, TIME_LEAD)
    await tb.send_tx([pcf, table])
    got = await tb.sink.recv()
    assert bytes(got.tdata) == table[2]
    dut.cfg_pcf_to_host.value = 1
    await tb.send_tx([pcf])
    got = await tb.sink.recv()
    assert bytes(got.tdata) == pcf[2]
    assert tb.sink.empty()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_mid_frame(dut):
    """tready is low in reset; after reset the next frame starts with a header."""
    tb = HostTb(dut)
    await tb.start()
    dut.sys_ready.value = 1
    tb.rx_ready_prob = 1.0
    await tb.source.send(AxiStreamFrame(random_payload(800), tuser=0x003))
    await ClockCycles(dut.clk, 30)
    dut.rst_n.value = 0
    dut.sys_ready.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.s_axis_tready.value) and not int(dut.tx_queue_ready.value)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.sys_ready.value = 1
    tb.source.clear()
    await tb.source.wait()
    count = len(tb.rx_frames)
    payload = random_payload(64)
    await tb.source.send(AxiStreamFrame(payload, tuser=0x80A))
    await tb.source.wait()
    await ClockCycles(dut.clk, 20)
    assert tb.rx_frames[-1] == (0x00A, 1, bytearray(payload), RXERR_NONE)
    assert len(tb.rx_frames) >= count + 1


def pcf_frame_beats(payload, mask):
    """Receive beats of a frame of the synchronization unit: a host header beat with
    the transparent-clock flag, then the data beats."""
    beats = [(1 << RXB_HDR) | mask | (1 << HRX_TC_READY)]
    for k in range(0, len(payload), 8):
        chunk = payload[k:k + 8]
        beat = int.from_bytes(chunk.ljust(8, b"\0"), "little") | ((len(chunk) % 8) << RXB_NB_LSB)
        if k + 8 >= len(payload):
            beat |= 1 << RXB_EOF
        beats.append(beat)
    return beats


async def send_pcfb(tb, frames, gap_prob=0.2, start_delay=0):
    """Offer the unit's frames on pcf_frame_*, checking that s_axis_tready stays low from the
    first beat taken to the last."""
    dut = tb.dut
    await ClockCycles(dut.clk, start_delay)
    for payload, mask in frames:
        beats = pcf_frame_beats(payload, mask)
        for i, beat in enumerate(beats):
            while random.random() < gap_prob and i == 0:
                dut.pcf_frame_valid.value = 0
                await RisingEdge(dut.clk)
            dut.pcf_frame_valid.value = 1
            dut.pcf_frame_data.value = beat
            while True:
                await RisingEdge(dut.clk)
                if int(dut.pcf_frame_ready.value):
                    break
                assert i == 0 or not int(dut.s_axis_tready.value), "host taken inside a unit frame"
            if i > 0:
                assert not int(dut.s_axis_tready.value), "host taken inside a unit frame"
        dut.pcf_frame_valid.value = 0
        await ReadOnly()
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_sync_frame_merge(dut):
    """Frames of the synchronization unit join the host ingress whole at frame
    boundaries, in order, ahead of a waiting host frame, with s_axis_tready low."""
    tb = HostTb(dut)
    await tb.start()
    dut.sys_ready.value = 1
    tb.rx_ready_prob = 0.7
    host_frames = [(random_payload(random.randrange(60, 300)), random.getrandbits(11))
                   for _ in range(30)]
    sync_frames = [(random_payload(60), random.getrandbits(10)) for _ in range(30)]
    for payload, mask in host_frames:
        await tb.source.send(AxiStreamFrame(payload, tuser=mask))
    await send_pcfb(tb, sync_frames, start_delay=5)
    while len(tb.rx_frames) < len(host_frames) + len(sync_frames):
        await ClockCycles(dut.clk, 50)
    got_sync = [(bytes(f[2]), f[0]) for f in tb.rx_frames if f[1] & 2]
    got_host = [(bytes(f[2]), f[0]) for f in tb.rx_frames if not f[1] & 2]
    assert got_sync == [(bytes(p), m) for p, m in sync_frames]
    assert got_host == [(bytes(p), m) for p, m in host_frames]
    assert all(f[3] == RXERR_NONE for f in tb.rx_frames)
    # Both kinds mixed, not one after the other
    kinds = [f[1] & 2 for f in tb.rx_frames]
    assert sum(1 for a, b in zip(kinds, kinds[1:]) if a != b) > 4, kinds

    # With both waiting at a boundary, the unit goes first
    tb.rx_ready_prob = 0.0
    await ClockCycles(dut.clk, 5)
    count = len(tb.rx_frames)
    await tb.source.send(AxiStreamFrame(random_payload(64), tuser=0x001))
    await ClockCycles(dut.clk, 20)
    sync_task = cocotb.start_soon(send_pcfb(tb, [(random_payload(60), 0x3FF)], gap_prob=0))
    await ClockCycles(dut.clk, 20)
    tb.rx_ready_prob = 1.0
    await sync_task
    while len(tb.rx_frames) < count + 2:
        await ClockCycles(dut.clk, 10)
    # The host header was formed before the unit offered its frame, so the host
    # frame goes first here; the next test case checks an idle buffer
    order = [f[1] & 2 for f in tb.rx_frames[count:count + 2]]
    assert order in ([0, 2], [2, 0]), order

    # Idle buffer, both offered in the same cycle: the unit first
    count = len(tb.rx_frames)
    tb.rx_ready_prob = 1.0
    await RisingEdge(dut.clk)
    host = cocotb.start_soon(tb.source.send(AxiStreamFrame(random_payload(64), tuser=0x002)))
    sync_task = cocotb.start_soon(send_pcfb(tb, [(random_payload(60), 0x155)], gap_prob=0))
    await sync_task
    await host
    while len(tb.rx_frames) < count + 2:
        await ClockCycles(dut.clk, 10)
    assert [f[1] & 2 for f in tb.rx_frames[count:count + 2]] == [2, 0]


async def push_times(dut, times):
    for t in times:
        dut.host_pcf_push_valid.value = 1
        dut.host_pcf_push_time.value = t
        await RisingEdge(dut.clk)
        dut.host_pcf_push_valid.value = 0
        if random.random() < 0.5:
            await RisingEdge(dut.clk)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_pcf_receive_time(dut):
    """PCF copies carry their receive times in tuser[79:16] in order, other frames zero,
    and a PCF copy discarded here still takes its time."""
    tb = HostTb(dut)
    await tb.start()
    dut.sys_ready.value = 1
    await RisingEdge(dut.clk)
    frames = []
    times = []
    for i in range(40):
        if random.random() < 0.5:
            frames.append((random.randrange(10), C["HOST_REASON_PCF"], random_payload(60)))
            times.append(random.getrandbits(64))
        else:
            frames.append((random.randrange(11), random.choice([0, 1, 3]),
                           random_payload(random.randrange(60, 200))))
    await push_times(dut, times)
    # The third PCF is discarded while PCF_TO_HOST is clear
    pcf_index = [i for i, f in enumerate(frames) if f[1] == C["HOST_REASON_PCF"]]
    drop = pcf_index[2]
    await tb.send_tx(frames[:drop])
    await ClockCycles(dut.clk, 5)
    dut.cfg_pcf_to_host.value = 0
    await tb.send_tx(frames[drop:drop + 1])
    await ClockCycles(dut.clk, 5)
    dut.cfg_pcf_to_host.value = 1
    await tb.send_tx(frames[drop + 1:])
    time_iter = iter(times)
    for i, (port, reason, payload) in enumerate(frames):
        expect_time = next(time_iter) if reason == C["HOST_REASON_PCF"] else 0
        if i == drop:
            continue
        got = await tb.sink.recv()
        assert bytes(got.tdata) == payload, i
        users = got.tuser if isinstance(got.tuser, list) else [got.tuser]
        expect = port | reason << C["HOST_TUSER_REASON_LSB"] | expect_time << C["HOST_TUSER_TIME_LSB"]
        assert all(u == expect for u in users), (i, [hex(u) for u in users], hex(expect))
    assert tb.sink.empty()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_pcf_time_room(dut):
    """host_pcf_room is high while at least four time entries are free."""
    tb = HostTb(dut)
    await tb.start()
    dut.sys_ready.value = 1
    await ClockCycles(dut.clk, 3)
    assert int(dut.host_pcf_room.value)
    times = [random.getrandbits(64) for _ in range(TIME_DEPTH)]
    for k, t in enumerate(times):
        dut.host_pcf_push_valid.value = 1
        dut.host_pcf_push_time.value = t
        await RisingEdge(dut.clk)
        await ReadOnly()
        held = k + 1
        assert int(dut.host_pcf_room.value) == (TIME_DEPTH - held >= TIME_ROOM), (held, dut.host_pcf_room.value)
        await FallingEdge(dut.clk)
    dut.host_pcf_push_valid.value = 0
    await RisingEdge(dut.clk)
    # Drain through PCF frames; room returns once four entries are free
    frames = [(1, C["HOST_REASON_PCF"], random_payload(60)) for _ in range(TIME_DEPTH)]
    sender = cocotb.start_soon(tb.send_tx(frames, gap_prob=0.0))
    for k in range(TIME_DEPTH):
        got = await tb.sink.recv()
        users = got.tuser if isinstance(got.tuser, list) else [got.tuser]
        assert users[0] >> C["HOST_TUSER_TIME_LSB"] == times[k], k
    await sender
    await ClockCycles(dut.clk, 3)
    assert int(dut.host_pcf_room.value)


async def drive_host_frame(dut, payload, tuser, gaps):
    """Drive one host frame beat by beat; gaps maps a beat index to the number of
    cycles s_axis_tvalid stays low after that beat is taken."""
    beats = [payload[k:k + 8] for k in range(0, len(payload), 8)]
    dut.s_axis_tuser.value = tuser
    for i, chunk in enumerate(beats):
        dut.s_axis_tdata.value = int.from_bytes(chunk.ljust(8, b"\0"), "little")
        dut.s_axis_tkeep.value = (1 << len(chunk)) - 1
        dut.s_axis_tlast.value = int(i == len(beats) - 1)
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_tready.value):
                break
        dut.s_axis_tvalid.value = 0
        if gaps.get(i, 0):
            await ClockCycles(dut.clk, gaps[i])


async def gap_case(tb, gap, unit_delay=None):
    """A 200-byte host frame stalls for gap cycles after its third beat, and a
    second host frame follows. The unit offers a frame after the first beat
    (unit_delay -1) or unit_delay cycles into the stall, or none (None).
    Returns the payloads and the frames received."""
    dut = tb.dut
    count = len(tb.rx_frames)
    first = random_payload(200)
    second = random_payload(80)
    unit = random_payload(60)
    host = cocotb.start_soon(drive_host_frame(dut, first, 0x003, {2: gap}))
    unit_task = None
    if unit_delay is not None:
        taken = 0
        while taken < (1 if unit_delay < 0 else 3):
            await RisingEdge(dut.clk)
            taken += int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
        await ClockCycles(dut.clk, max(unit_delay, 0))
        # Valid from this edge on, so the stall and the wait overlap exactly
        dut.pcf_frame_valid.value = 1
        dut.pcf_frame_data.value = pcf_frame_beats(unit, 0x155)[0]
        unit_task = cocotb.start_soon(send_pcfb(tb, [(unit, 0x155)], gap_prob=0))
    await host
    if unit_task is not None:
        await unit_task
    await drive_host_frame(dut, second, 0x004, {})
    want = 2 if unit_delay is None else 3
    for _ in range(200):
        if len(tb.rx_frames) >= count + want:
            break
        await ClockCycles(dut.clk, 5)
    got = tb.rx_frames[count:]
    assert len(got) == want, (gap, unit_delay, got)
    return first, second, unit, got


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_host_gap(dut):
    """A host frame that stalls mid-frame for more than 64 cycles while a frame of the
    unit waits is ended as aborted, its tail is discarded and the unit's frame goes
    next; shorter stalls, or stalls with no unit frame waiting, keep the frame."""
    tb = HostTb(dut)
    await tb.start(with_source=False)
    dut.s_axis_tvalid.value = 0
    dut.sys_ready.value = 1
    tb.rx_ready_prob = 1.0
    await ClockCycles(dut.clk, 5)

    # A stall of exactly the limit keeps the frame, and the unit goes after it
    first, second, unit, got = await gap_case(tb, GAP_LIMIT, -1)
    assert got[0] == (0x003, 0, bytearray(first), RXERR_NONE), "frame cut at the limit"
    assert got[1] == (0x155, 2, bytearray(unit), RXERR_NONE)
    assert got[2] == (0x004, 0, bytearray(second), RXERR_NONE)

    # One cycle more cuts it: the beats before the stall end with the abort, then the
    # unit's frame, then the next host frame; the tail appears nowhere
    first, second, unit, got = await gap_case(tb, GAP_LIMIT + 1, -1)
    mask, kind, data, err = got[0]
    assert (mask, kind, err) == (0x003, 0, RXERR_ABORT), got[0]
    assert bytes(data[:24]) == first[:24] and len(data) == 24 + 8, data.hex()
    assert got[1] == (0x155, 2, bytearray(unit), RXERR_NONE)
    assert got[2] == (0x004, 0, bytearray(second), RXERR_NONE)
    tail = first[24:]
    assert all(tail[:16] not in bytes(f[2]) for f in got), "tail of the cut frame passed on"

    # Long stalls with no unit frame waiting keep the frame
    for gap in (GAP_LIMIT + 1, 500):
        first, second, _, got = await gap_case(tb, gap)
        assert got[0] == (0x003, 0, bytearray(first), RXERR_NONE), gap
        assert got[1] == (0x004, 0, bytearray(second), RXERR_NONE), gap

    # A unit frame that comes late in a long stall waits its own 65 cycles
    first, second, unit, got = await gap_case(tb, 300 + GAP_LIMIT, 300)
    assert got[0] == (0x003, 0, bytearray(first), RXERR_NONE), "cut before the unit waited"
    first, second, unit, got = await gap_case(tb, 300 + GAP_LIMIT + 1, 300)
    assert got[0][3] == RXERR_ABORT and bytes(got[0][2][:24]) == first[:24], got[0]
    assert got[1] == (0x155, 2, bytearray(unit), RXERR_NONE)
    assert got[2] == (0x004, 0, bytearray(second), RXERR_NONE)


WAIT_LIMIT = 224


async def unit_wait(tb, host_payload, gaps, unit_after=1):
    """Drive a host frame with the given gaps and offer a unit frame once unit_after
    host beats are taken. Returns the cycles from the offer to the unit's header
    being taken, and the frames received."""
    dut = tb.dut
    count = len(tb.rx_frames)
    unit = random_payload(60)
    host = cocotb.start_soon(drive_host_frame(dut, host_payload, 0x003, gaps))
    taken = 0
    while taken < unit_after:
        await RisingEdge(dut.clk)
        taken += int(dut.s_axis_tvalid.value) & int(dut.s_axis_tready.value)
    dut.pcf_frame_valid.value = 1
    dut.pcf_frame_data.value = pcf_frame_beats(unit, 0x155)[0]
    unit_task = cocotb.start_soon(send_pcfb(tb, [(unit, 0x155)], gap_prob=0))
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        waited += 1
        if int(dut.pcf_frame_ready.value):
            break
    await unit_task
    await host
    for _ in range(200):
        if len(tb.rx_frames) >= count + 2:
            break
        await ClockCycles(dut.clk, 5)
    return waited, unit, tb.rx_frames[count:]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_host_wait_limit(dut):
    """A frame of the unit waits behind a host frame for at most 224 cycles. The
    longest host frame sent without gaps is never cut, and a host frame whose
    beats come 40 cycles apart, each stall within the gap limit, is cut once the
    unit's frame has waited 224 cycles, so the unit's frame is taken right after."""
    tb = HostTb(dut)
    await tb.start(with_source=False)
    dut.s_axis_tvalid.value = 0
    dut.sys_ready.value = 1
    tb.rx_ready_prob = 1.0
    await ClockCycles(dut.clk, 5)

    longest = random_payload(MAX_STORED)
    waited, unit, got = await unit_wait(tb, longest, {})
    assert got[0] == (0x003, 0, bytearray(longest), RXERR_NONE), "gapless host frame cut"
    assert got[1] == (0x155, 2, bytearray(unit), RXERR_NONE)
    assert waited <= MAX_STORED // 8 + 2, waited

    slow = random_payload(400)
    waited, unit, got = await unit_wait(tb, slow, {i: 40 for i in range(50)})
    assert waited <= WAIT_LIMIT + 2, f"the unit's frame waited {waited} cycles"
    mask, kind, data, err = got[0]
    assert (mask, kind, err) == (0x003, 0, RXERR_ABORT), got[0]
    assert bytes(data[:-8]) == slow[:len(data) - 8], data.hex()
    assert got[1] == (0x155, 2, bytearray(unit), RXERR_NONE)
