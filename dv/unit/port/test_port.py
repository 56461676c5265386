"""Port block tests: MAC framing and errors, transmit edits, launch gate,
port time copies and single-domain resets, against port_model."""

import logging
import random
import struct
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Edge, FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.eth import GmiiFrame, GmiiSink, GmiiSource, XgmiiFrame, XgmiiSink, XgmiiSource
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

import port_model as pm

# clock periods in ps; port clocks are a few hundred ppm off nominal so
# that the phases against the core sweep
CORE_PS = 2778
G_RX_PS = 8002
G_TX_PS = 7998
X_RX_PS = 6398
X_TX_PS = 6402
SAMPLE_INTERVAL = 32
Q16 = 65536
CLOCKS = []

# Every test has a simulated-time watchdog of about three times its normal
# run, so a hung MAC fails the test instead of stalling the suite.

for name in ("cocotb.tb_port", "cocotb"):
    logging.getLogger(name).setLevel(logging.WARNING)


def ether(length, seed, etype=0x88B7, vlan=False):
    """A scapy frame of the given stored length (without FCS)."""
    rng = random.Random(seed)
    head = Ether(dst="02:00:00:00:00:%02x" % (seed & 0xFF), src="02:00:00:00:01:02", type=etype)
    if vlan:
        head = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:01:02") / Dot1Q(vlan=5, type=etype)
    pad = length - len(head)
    return bytes(head / Raw(bytes(rng.getrandbits(8) for _ in range(pad))))


def frame_body(frame):
    """Bytes after the delimiter. The GMII sink leaves out the first
    preamble byte, the XGMII sink turns the start character into one."""
    data = bytes(frame.data)
    pre = 7 if isinstance(frame, GmiiFrame) else 8
    assert data[:pre] == pm.PREAMBLE[8 - pre:], "preamble"
    return data[pre:]


def wire(stored):
    return stored + pm.fcs(stored)


class RxMonitor:
    """Rebuilds frames from the receive FIFO beats seen by the core."""

    def __init__(self, dut, prefix):
        self.cap = getattr(dut, prefix + "_rx_cap")
        self.seq = getattr(dut, prefix + "_rx_seq")
        self.frames = []
        self.cut = 0
        self.violations = []
        self.current = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        last = int(self.seq.value)
        while True:
            await Edge(self.seq)
            await ReadOnly()
            seq = int(self.seq.value)
            if seq != (last + 1) & 0xFFFFFFFF:
                self.violations.append("beat lost")
            last = seq
            value = int(self.cap.value)
            if value >> 73:
                self.beat(value & ((1 << 72) - 1))
            if (value >> 72) & 1 and self.current is not None:
                self.cut += 1
                self.current = None

    def beat(self, beat):
        data = beat & pm.MASK64
        if beat & pm.B_HDR:
            if self.current is not None:
                self.violations.append("header inside a frame")
            self.current = {"ts": data, "data": bytearray(), "beats": 1}
            return
        if self.current is None:
            self.violations.append("data beat outside a frame")
            return
        self.current["beats"] += 1
        if beat & pm.B_EOF:
            count = (beat >> pm.B_NB) & 7 or 8
            self.current["data"] += data.to_bytes(8, "little")[:count]
            self.current["err"] = (beat >> pm.B_ERR) & 7
            self.frames.append(self.current)
            self.current = None
        else:
            self.current["data"] += data.to_bytes(8, "little")


class Env:
    """Clocks, resets, the time base model and the pin models."""

    def __init__(self, dut):
        self.dut = dut
        self.toggle = 0
        # cleared to hold the time base samples, so a copy reset meanwhile
        # stays without its first sample
        self.sampling = True

    async def setup(self, offset_ns=0):
        dut = self.dut
        global CLOCKS
        for clock in CLOCKS:
            clock.stop()
        CLOCKS = []
        # resets go low before any clock runs, so no flop is clocked
        # from its random start state
        resets = (dut.rst_n, dut.g_rx_rst_n, dut.g_tx_rst_n, dut.x_rx_rst_n, dut.x_tx_rst_n)
        for sig in resets:
            sig.value = 0
        await Timer(1000, "ps")
        start = get_sim_time("ps")
        t0 = (start // CORE_PS + 1) * CORE_PS
        await Timer(t0 - start, "ps")
        CLOCKS.append(Clock(dut.clk, CORE_PS, unit="ps"))
        CLOCKS[-1].start()
        self.tb = pm.TimeBase(CORE_PS, t0, local0_ns=1_000_000 + random.randrange(10**6))
        self.tb.offset = self.tb.offset_next = (offset_ns * Q16) & pm.MASK64
        for sig, period in ((dut.g_rx_clk, G_RX_PS), (dut.g_tx_clk, G_TX_PS),
                            (dut.x_rx_clk, X_RX_PS), (dut.x_tx_clk, X_TX_PS)):
            await Timer(random.randrange(1, 997), "ps")
            CLOCKS.append(Clock(sig, period, unit="ps"))
            CLOCKS[-1].start()
        self.sampler = cocotb.start_soon(self.sample_driver())
        self.g_src = GmiiSource(dut.gmii_rxd, dut.gmii_rx_er, dut.gmii_rx_dv, dut.g_rx_clk)
        self.g_sink = GmiiSink(dut.gmii_txd, dut.gmii_tx_er, dut.gmii_tx_en, dut.g_tx_clk)
        self.x_src = XgmiiSource(dut.xgmii_rxd, dut.xgmii_rxc, dut.x_rx_clk)
        self.x_sink = XgmiiSink(dut.xgmii_txd, dut.xgmii_txc, dut.x_tx_clk)
        for model in (self.g_src, self.g_sink, self.x_src, self.x_sink):
            model.log.setLevel(logging.WARNING)
        await self.reset_all()
        self.g_mon = RxMonitor(dut, "g")
        self.x_mon = RxMonitor(dut, "x")
        # lock: the copies take their first sample, then settle
        await Timer(20, "us")

    async def sample_driver(self):
        dut = self.dut
        while True:
            await Timer(SAMPLE_INTERVAL * CORE_PS - CORE_PS // 2, "ps")
            await RisingEdge(dut.clk)
            if not self.sampling:
                continue
            n = self.tb.edge_index(get_sim_time("ps"))
            local, cur, nxt, eff, rate = self.tb.sample(n)
            dut.tb_sample_local.value = local & pm.MASK64
            dut.tb_sample_offset.value = cur
            dut.tb_sample_offset_next.value = nxt
            dut.tb_sample_offset_eff.value = eff
            dut.tb_sample_rate.value = rate
            self.toggle ^= 1
            dut.tb_sample_toggle.value = self.toggle

    async def reset_all(self):
        dut = self.dut
        resets = (dut.rst_n, dut.g_rx_rst_n, dut.g_tx_rst_n, dut.x_rx_rst_n, dut.x_tx_rst_n)
        for sig in resets:
            sig.value = 0
        await Timer(200, "ns")
        for sig in resets:
            sig.value = 1
        await Timer(1, "us")

    def expect_ts(self, t_ps):
        return self.tb.local_ns(t_ps)

    async def send_tx(self, prefix, beats):
        """Push beats into a transmit FIFO from the core side."""
        dut = self.dut
        valid = getattr(dut, prefix + "_txq_valid")
        data = getattr(dut, prefix + "_txq_data")
        ready = getattr(dut, prefix + "_txq_ready")
        for beat in beats:
            await FallingEdge(dut.clk)
            valid.value = 1
            data.value = beat
            while not int(ready.value):
                await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        valid.value = 0


async def watch_rx_starts(dut, prefix, starts):
    """Times at which the source drives a frame start, and its lane."""
    signal = dut.gmii_rx_dv if prefix == "g" else dut.x_rx_start
    while True:
        await RisingEdge(signal)
        lane = 0
        if prefix == "x" and not (int(dut.xgmii_rxc.value) & 1 and int(dut.xgmii_rxd.value) & 0xFF == 0xFB):
            lane = 4
        starts.append((get_sim_time("ps"), lane))


def check_rx(mon, sent, env, period_ps, tolerance_ns):
    """Compare received frames with the model's outcome for each sent
    frame, including the start-of-frame stamp."""
    assert not mon.violations, mon.violations
    assert len(mon.frames) == len(sent), f"{len(mon.frames)} frames for {len(sent)} sent"
    worst = 0.0
    for got, (frame_wire, symbol, start) in zip(mon.frames, sent):
        err, stored = pm.rx_expect(frame_wire, symbol)
        assert got["err"] == err, f"length {len(frame_wire)}: error {got['err']} expected {err}"
        if err == pm.RXERR_NONE:
            assert bytes(got["data"]) == stored, f"length {len(frame_wire)}: data differ"
            # the edge at which the source drove the first byte
            t_edge = start[0] + start[1] * period_ps / 8
            expected = env.expect_ts(t_edge)
            error = got["ts"] / Q16 - expected
            worst = max(worst, abs(error))
            assert abs(error) <= tolerance_ns, f"stamp error {error:.3f} ns"
    return worst


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_rx_lengths_1g(dut):
    """GMII receive: lengths 64 to 80 and representative ones up to the
    maximum, back to back at the minimum gap, with their stamps."""
    env = Env(dut)
    await env.setup()
    lengths = list(range(64, 81)) + [127, 128, 255, 256, 511, 1023, 1518, 1522, 1535, 1536]
    sent, starts = [], []
    cocotb.start_soon(watch_rx_starts(dut, "g", starts))
    for i, length in enumerate(lengths):
        stored = ether(length - 4, i)
        sent.append(wire(stored))
        await env.g_src.send(GmiiFrame.from_payload(stored))
    await env.g_src.wait()
    await Timer(2, "us")
    sent = [(w, False, st) for w, st in zip(sent, starts)]
    worst = check_rx(env.g_mon, sent, env, G_RX_PS, G_RX_PS / 4000 + 0.05)
    dut._log.warning("1G receive stamp error max %.3f ns", worst)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_rx_lengths_10g(dut):
    """XGMII receive: every length from 64 to 200 and representative ones
    up to the maximum, with starts in lane 0 and lane 4."""
    env = Env(dut)
    await env.setup()
    lengths = list(range(64, 201)) + [255, 511, 1023, 1518, 1535, 1536]
    sent, starts = [], []
    cocotb.start_soon(watch_rx_starts(dut, "x", starts))
    for i, length in enumerate(lengths):
        stored = ether(length - 4, 1000 + i)
        sent.append(wire(stored))
        await env.x_src.send(XgmiiFrame.from_payload(stored))
    await env.x_src.wait()
    await Timer(2, "us")
    sent = [(w, False, st) for w, st in zip(sent, starts)]
    lanes = {lane for _, lane in starts}
    assert lanes == {0, 4}, f"start lanes seen {lanes}"
    worst = check_rx(env.x_mon, sent, env, X_RX_PS, X_RX_PS / 4000 + 0.05)
    dut._log.warning("10G receive stamp error max %.3f ns", worst)


@cocotb.test(timeout_time=250, timeout_unit="us")
async def test_rx_errors(dut):
    """FCS errors, rx_er and error characters, runts and giants, each
    followed by a good frame."""
    env = Env(dut)
    await env.setup()
    g_sent, x_sent = [], []
    cases = []
    good = ether(96, 7)
    bad_fcs = bytearray(wire(ether(100, 8)))
    bad_fcs[-1] ^= 0x40
    cases.append(("fcs", bytes(bad_fcs), None))
    cases.append(("symbol", wire(ether(120, 9)), 30))
    cases.append(("runt", wire(ether(36, 10)), None))
    cases.append(("runt63", wire(ether(59, 11)), None))
    cases.append(("giant", wire(ether(1533, 12)), None))
    cases.append(("giant2000", wire(ether(1996, 13)), None))
    for name, frame_wire, err_pos in cases:
        for src, sent, cls, prefix in ((env.g_src, g_sent, GmiiFrame, "g"), (env.x_src, x_sent, XgmiiFrame, "x")):
            frame = cls(pm.PREAMBLE + frame_wire)
            if err_pos is not None:
                if cls is GmiiFrame:
                    frame.error = [0] * len(frame.data)
                    frame.error[8 + err_pos] = 1
                else:
                    frame.normalize()
                    frame.data[8 + err_pos] = 0xFE
                    frame.ctrl[8 + err_pos] = 1
            sent.append((frame_wire, err_pos is not None, (0, 0)))
            await src.send(frame)
            frame = cls.from_payload(good)
            sent.append((wire(good), False, (0, 0)))
            await src.send(frame)
    await env.g_src.wait()
    await env.x_src.wait()
    await Timer(3, "us")
    # an error character ends the XGMII frame at once, so only the error
    # code is compared for it
    check_rx(env.g_mon, g_sent, env, G_RX_PS, 1e12)
    check_rx(env.x_mon, x_sent, env, X_RX_PS, 1e12)


def tx_frames(seed):
    """Stored frames and header words: plain frames of several lengths,
    tag rewrites and transparent-clock adds, with and without VLAN."""
    rng = random.Random(seed)
    items = []
    for length in [60, 61, 62, 63, 64, 65, 66, 67, 68, 100, 127, 200, 511, 1514, 1532]:
        items.append((ether(length, rng.randrange(1 << 16)), 0))
    for vlan in (False, True):
        for kind in (0, 1):
            stored = bytearray(ether(80 + kind, rng.randrange(1 << 16), etype=0x88B5, vlan=vlan))
            stored[14 + (4 if vlan else 0)] = 0x80 * (1 - kind) | 0x03
            header = pm.TXH_TAG_SET | (pm.TXH_TAG_KIND if kind else 0) | (pm.TXH_VLAN if vlan else 0)
            items.append((bytes(stored), header))
        stored = bytearray(ether(60 if not vlan else 64, rng.randrange(1 << 16), etype=0x88B6, vlan=vlan))
        pos = 28 + (4 if vlan else 0)
        stored[pos:pos + 8] = rng.getrandbits(64).to_bytes(8, "big")
        items.append((bytes(stored), pm.TXH_TC_ADD | (pm.TXH_VLAN if vlan else 0)))
    return items


async def run_tx(env, prefix, sink, period_ps, starts):
    items = tx_frames(5 if prefix == "g" else 6)
    for stored, header in items:
        await env.send_tx(prefix, pm.tx_beats(stored, header))
    got = []
    for _ in items:
        got.append(await sink.recv())
    worst = 0.0
    previous_end = None
    for (stored, header), frame, t_start in zip(items, got, starts):
        body = frame_body(frame)
        data = body
        sof_q16 = int(env.tb.local_ns(t_start) * Q16)
        expected = pm.tx_expect(stored, header, sof_q16)
        if header & pm.TXH_TC_ADD:
            pos = 28 + (4 if header & pm.TXH_VLAN else 0)
            got_tc = int.from_bytes(body[pos:pos + 8], "big")
            exp_tc = int.from_bytes(expected[pos:pos + 8], "big")
            error = pm.to_signed(got_tc - exp_tc) / Q16
            worst = max(worst, abs(error))
            assert abs(error) <= period_ps / 4000 + 0.05, f"transparent clock error {error:.3f} ns"
            body = body[:pos] + expected[pos:pos + 8] + body[pos + 8:-4]
            body = body + pm.fcs(body)
            assert pm.fcs(data[:-4]) == data[-4:], "FCS of the edited frame"
        assert body == expected, f"frame of {len(stored)} bytes differs"
        if previous_end is not None:
            assert frame.sim_time_start - previous_end >= min_gap_ps(prefix, period_ps)
        previous_end = frame.sim_time_end
    return worst


def min_gap_ps(prefix, period_ps):
    """Shortest gap between two frames: 12 byte times on GMII, and 9 bytes on
    XGMII, where the deficit count shortens a gap by up to 3 bytes."""
    if prefix == "x":
        return 9 * period_ps / 8 - 1
    return 12 * period_ps - 1


async def watch_starts(dut, signal, times):
    while True:
        await RisingEdge(signal)
        times.append(get_sim_time("ps"))


async def watch_xgmii_starts(dut, times):
    """Times of the start characters on the XGMII transmit pins: the edge
    that drives the word, plus 0.8 ns for every lane before lane 4."""
    while True:
        await RisingEdge(dut.x_tx_clk)
        await ReadOnly()
        data, ctrl = int(dut.xgmii_txd.value), int(dut.xgmii_txc.value)
        for lane in (0, 4):
            if ctrl >> lane & 1 and data >> (8 * lane) & 0xFF == 0xFB:
                times.append(get_sim_time("ps") + lane * X_TX_PS / 8)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tx_frames(dut):
    """Transmit on both ports: lengths, copy-kind rewrite, transparent
    clock add from the start character's time, fresh FCS and the minimum
    gap."""
    env = Env(dut)
    await env.setup()
    g_starts, x_starts = [], []
    cocotb.start_soon(watch_starts(dut, dut.gmii_tx_en, g_starts))
    cocotb.start_soon(watch_xgmii_starts(dut, x_starts))
    g_worst = await run_tx(env, "g", env.g_sink, G_TX_PS, g_starts)
    x_worst = await run_tx(env, "x", env.x_sink, X_TX_PS, x_starts)
    dut._log.warning("transparent clock add error max: 1G %.3f ns, 10G %.3f ns", g_worst, x_worst)


async def launch_series(env, prefix, sink, starts, period_ps, count, rng, late_every):
    """Send TT frames with launch times and return the launch errors."""
    errors = []
    late_expected = 0
    for i in range(count):
        now = get_sim_time("ps")
        lead_ns = 600 + rng.randrange(400)
        launch_ns = int(env.tb.cluster_ns(now + lead_ns * 1000)) + rng.random()
        launch_ns = int(launch_ns)
        is_late = late_every and i % late_every == late_every - 1
        if is_late:
            launch_ns -= 2000
            late_expected += 1
        header = pm.TXH_LAUNCH_EN | (launch_ns & ((1 << 40) - 1))
        stored = ether(60 + rng.randrange(40), rng.randrange(1 << 16))
        before = len(starts)
        await env.send_tx(prefix, pm.tx_beats(stored, header))
        frame = await sink.recv()
        assert frame_body(frame)[:-4] == stored
        assert len(starts) == before + 1
        if not is_late:
            error = env.tb.cluster_ns(starts[-1]) - launch_ns
            errors.append(error)
    return errors, late_expected


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_launch(dut):
    """Launch gate on both ports over many launches, across a cluster
    offset step, plus launches already late."""
    env = Env(dut)
    await env.setup(offset_ns=-123_456)
    rng = random.Random(3)
    g_starts, x_starts = [], []
    cocotb.start_soon(watch_starts(dut, dut.gmii_tx_en, g_starts))
    cocotb.start_soon(watch_xgmii_starts(dut, x_starts))
    results = {}
    for phase in range(2):
        if phase == 1:
            # offset step of -500 ns effective 5 us from now
            local_q16 = int(env.tb.local_ns(get_sim_time("ps")) * Q16)
            env.tb.offset_next = (env.tb.offset - 500 * Q16) & pm.MASK64
            env.tb.offset_eff = local_q16 + 5000 * Q16
            await Timer(6, "us")
        for prefix, sink, starts, period in (("g", env.g_sink, g_starts, G_TX_PS),
                                             ("x", env.x_sink, x_starts, X_TX_PS)):
            errors, late = await launch_series(env, prefix, sink, starts, period, 40, rng, 10)
            results.setdefault(prefix, []).extend(errors)
            results.setdefault(prefix + "late", 0)
            results[prefix + "late"] += late
    await Timer(1, "us")
    for prefix, period, late_count in (("g", G_TX_PS, dut.g_late_count), ("x", X_TX_PS, dut.x_late_count)):
        errors = results[prefix]
        worst = max(abs(e) for e in errors)
        mean = sum(errors) / len(errors)
        dut._log.warning("%s launch error over %d launches: max %.3f ns (%.2f port cycles), mean %.3f ns",
                         "1G" if prefix == "g" else "10G", len(errors), worst, worst * 1000 / period, mean)
        assert worst <= period / 1000, "launch outside one port cycle"
        # a launch the gate saw more than half a cycle late, within the
        # copy's quarter-cycle error, may count as late too
        borderline = sum(1 for e in errors if e * 1000 > period / 4)
        late_seen = int(late_count.value)
        assert results[prefix + "late"] <= late_seen <= results[prefix + "late"] + borderline, "late pulses"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_port_time(dut):
    """Port time copies against the time base over a long run, with a
    rate correction of +200 ppm half way."""
    env = Env(dut)
    await env.setup()
    copies = [
        (dut.g_rx_clk, dut.u_p1g.u_core.u_rx_time.time_local, G_RX_PS, "1G rx"),
        (dut.g_tx_clk, dut.u_p1g.u_core.u_tx_time.time_local, G_TX_PS, "1G tx"),
        (dut.x_rx_clk, dut.u_p10g.u_core.u_rx_time.time_local, X_RX_PS, "10G rx"),
        (dut.x_tx_clk, dut.u_p10g.u_core.u_tx_time.time_local, X_TX_PS, "10G tx"),
    ]
    worst = {name: 0.0 for *_, name in copies}

    async def watch(clk, signal, period, name, duration_ps):
        end = get_sim_time("ps") + duration_ps
        while get_sim_time("ps") < end:
            await Timer(period * 5 + random.randrange(period), "ps")
            await RisingEdge(clk)
            t = get_sim_time("ps")
            await ReadOnly()
            error = int(signal.value) / Q16 - env.tb.local_ns(t)
            worst[name] = max(worst[name], abs(error))

    for stage in range(2):
        if stage == 1:
            n = env.tb.edge_index(get_sim_time("ps")) + 10
            env.tb.set_rate(n, round(env.tb.rate_at(n) * (1 + 200e-6)))
        tasks = [cocotb.start_soon(watch(*c, 60_000_000)) for c in copies]
        for task in tasks:
            await task
    for clk, signal, period, name in copies:
        dut._log.warning("%s copy error max %.3f ns (quarter cycle %.3f ns)", name, worst[name], period / 4000)
    for clk, signal, period, name in copies:
        assert worst[name] <= period / 4000, f"{name} copy outside a quarter port cycle"


async def pulse_reset(signal, ns):
    signal.value = 0
    await Timer(ns, "ns")
    signal.value = 1


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_reset_rx(dut):
    """Receive domain and core resets alone in mid-frame, and a frame that
    starts in the first cycle after each reset ends."""
    env = Env(dut)
    await env.setup()
    long = ether(1200, 21)
    after = ether(200, 22)
    for reset_name in ("rx", "core"):
        for prefix, src, cls, clk, rst in (("g", env.g_src, GmiiFrame, dut.g_rx_clk, dut.g_rx_rst_n),
                                           ("x", env.x_src, XgmiiFrame, dut.x_rx_clk, dut.x_rx_rst_n)):
            mon = env.g_mon if prefix == "g" else env.x_mon
            if reset_name == "core":
                rst = dut.rst_n
            base = len(mon.frames)
            cut_before = mon.cut
            await src.send(cls.from_payload(long))
            await Timer(3000 if prefix == "g" else 400, "ns")
            await FallingEdge(clk)
            rst.value = 0
            await Timer(300, "ns")
            await FallingEdge(clk)
            rst.value = 1
            # a frame right away, then one after the FIFO runs again
            await src.send(cls.from_payload(after))
            await src.wait()
            await Timer(1, "us")
            await src.send(cls.from_payload(after))
            await src.wait()
            await Timer(2, "us")
            got = mon.frames[base:]
            assert not mon.violations, mon.violations
            for frame in got:
                assert frame["err"] == pm.RXERR_NONE and bytes(frame["data"]) in (long, after), \
                    f"{prefix} {reset_name}: corrupt frame after reset"
            assert any(bytes(f["data"]) == after for f in got), f"{prefix} {reset_name}: no traffic after reset"
            assert all(bytes(f["data"]) != long for f in got), f"{prefix} {reset_name}: cut frame delivered"
            dut._log.warning("%s reset of %s receive: %d of 2 later frames delivered, partial frames flushed %d",
                             reset_name, prefix, len(got), mon.cut - cut_before)
            await Timer(20, "us")


class PinRecorder:
    """Transmit pins at every port clock edge, with the edge time."""

    def __init__(self, dut, prefix):
        self.prefix = prefix
        if prefix == "g":
            self.clk, self.pins = dut.g_tx_clk, (dut.gmii_tx_en, dut.gmii_tx_er, dut.gmii_txd)
        else:
            self.clk, self.pins = dut.x_tx_clk, (dut.xgmii_txc, dut.xgmii_txd)
        self.samples = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            self.samples.append((get_sim_time("ps"), tuple(int(p.value) for p in self.pins)))

    def since(self, t_ps):
        return [values for t, values in self.samples if t >= t_ps]


def check_cut_on_wire(recorder, t_reset):
    """The frame on the wire when the reset came ends with the interface's
    error code and then goes idle."""
    samples = recorder.since(t_reset)
    if recorder.prefix == "g":
        # TX_ER with TX_EN for at least one cycle, then TX_EN low
        end = next(i for i, (en, _, _) in enumerate(samples) if not en)
        assert end > 0, "1G frame went idle at the reset without TX_ER"
        assert samples[end - 1][1] == 1, "1G cut frame does not end with TX_ER"
        assert all(not en for en, _, _ in samples[end:end + 8]), "1G wire active after the cut"
    else:
        idle = (0xFF, 0x0707070707070707)
        end = next(i for i, word in enumerate(samples) if word == idle)
        assert end > 0, "10G frame went idle at the reset without an error character"
        ctrl, data = samples[end - 1]
        lanes = [k for k in range(8) if (ctrl >> k) & 1 and (data >> (8 * k)) & 0xFF == 0xFE]
        assert lanes, f"10G cut frame does not end with /E/ (txc {ctrl:02x}, txd {data:016x})"
        assert all(word == idle for word in samples[end:end + 8]), "10G wire active after the cut"


async def watch_pulses(signal, times):
    while True:
        await RisingEdge(signal)
        times.append(get_sim_time("ps"))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_reset_tx(dut):
    """Transmit domain and core resets alone in mid-frame: the cut frame
    ends with the interface's error code on the wire, one abort pulse
    reaches the core (after the core reset is released), the FIFO is
    flushed, and a frame pushed in the first cycle the FIFO is ready is
    sent intact."""
    env = Env(dut)
    await env.setup()
    long = ether(1500, 31)
    after = ether(100, 32)
    recorders = {"g": PinRecorder(dut, "g"), "x": PinRecorder(dut, "x")}
    pulse_times = {"g": [], "x": []}
    cocotb.start_soon(watch_pulses(dut.g_tx_abort_pulse, pulse_times["g"]))
    cocotb.start_soon(watch_pulses(dut.x_tx_abort_pulse, pulse_times["x"]))
    for reset_name in ("core", "tx"):
        for prefix, sink, clk, rst, abort_count in (("g", env.g_sink, dut.g_tx_clk, dut.g_tx_rst_n, dut.g_abort_count),
                                                    ("x", env.x_sink, dut.x_tx_clk, dut.x_tx_rst_n, dut.x_abort_count)):
            if reset_name == "core":
                rst = dut.rst_n
            aborts = int(abort_count.value)
            pulses_before = len(pulse_times[prefix])
            sender = cocotb.start_soon(env.send_tx(prefix, pm.tx_beats(long, 0)))
            await Timer(5000 if prefix == "g" else 600, "ns")
            # egress stops pushing at the flush
            sender.cancel()
            getattr(dut, prefix + "_txq_valid").value = 0
            t_reset = get_sim_time("ps")
            rst.value = 0
            await Timer(200, "ns")
            rst.value = 1
            t_release = get_sim_time("ps")
            ready = getattr(dut, prefix + "_txq_ready")
            while not int(ready.value):
                await FallingEdge(dut.clk)
            await env.send_tx(prefix, pm.tx_beats(after, 0))
            cut = await sink.recv()
            good = await sink.recv()
            await Timer(2, "us")
            if prefix == "g":
                cut_error = any(cut.error) if cut.error else False
            else:
                cut_error = 1 in (cut.ctrl or [])
            data = frame_body(cut)
            assert pm.fcs(data[:-4]) != data[-4:] or len(data) < 64, "cut frame looks good"
            assert cut_error, f"{prefix} {reset_name}: cut frame carries no error"
            check_cut_on_wire(recorders[prefix], t_reset)
            assert int(abort_count.value) == aborts + 1, f"{prefix} {reset_name}: abort pulses"
            # the core must be out of reset when the pulse reaches it
            new_pulses = pulse_times[prefix][pulses_before:]
            assert len(new_pulses) == 1, f"{prefix} {reset_name}: {len(new_pulses)} abort pulses"
            if reset_name == "core":
                assert new_pulses[0] > t_release, f"{prefix} core: abort pulse inside the core reset"
            assert frame_body(good) == after + pm.fcs(after), \
                f"{prefix} {reset_name}: frame after reset"
            assert sink.empty()
            recorders[prefix].samples.clear()
            await Timer(20, "us")


async def push_as_egress(env, prefix, frames, pushed, ends):
    """Push frames as egress does: a frame that meets the flush is given up
    and its remaining beats are never pushed, and pushing goes on with the
    next frame once the flush ends. The index of every frame whose header
    beat, or end beat, the FIFO took goes to pushed, or ends."""
    dut = env.dut
    valid = getattr(dut, prefix + "_txq_valid")
    data = getattr(dut, prefix + "_txq_data")
    ready = getattr(dut, prefix + "_txq_ready")
    flush = getattr(dut, prefix + "_txq_flush")
    for index, beats in enumerate(frames):
        for n, beat in enumerate(beats):
            await FallingEdge(dut.clk)
            valid.value = 1
            data.value = beat
            while not int(ready.value) and not int(flush.value):
                await FallingEdge(dut.clk)
            if int(flush.value):
                valid.value = 0
                while int(flush.value):
                    await FallingEdge(dut.clk)
                break
            # taken at the next rising edge
            if n == 0:
                pushed.append(index)
            if n == len(beats) - 1:
                ends.append(index)
    await FallingEdge(dut.clk)
    valid.value = 0


async def watch_wire_starts(dut, prefix, times):
    if prefix == "g":
        await watch_starts(dut, dut.gmii_tx_en, times)
    else:
        await watch_xgmii_starts(dut, times)


async def tx_reset_trial(env, prefix, lengths, start_index, delay_ns, hold, seed, core=False):
    """Reset the transmit domain delay_ns after frame start_index starts on
    the wire, for hold port cycles, and compare the abort pulses plus the
    lost counts with the frames that never left whole. With core set the
    core is reset instead, which counts only the frame cut on the wire.
    Returns the frames whose end beat was pushed but that never started on
    the wire, and the mismatch if there is one."""
    dut = env.dut
    sink = env.g_sink if prefix == "g" else env.x_sink
    tx_clk = getattr(dut, prefix + "_tx_clk")
    tx_rst = dut.rst_n if core else getattr(dut, prefix + "_tx_rst_n")
    aborts = getattr(dut, prefix + "_abort_count")
    lost = getattr(dut, prefix + "_lost_count")
    frames = [ether(length, seed * 16 + n) for n, length in enumerate(lengths)]
    beats = [pm.tx_beats(stored, 0) for stored in frames]
    aborts_before, lost_before = int(aborts.value), int(lost.value)
    pushed, ends, starts = [], [], []
    watcher = cocotb.start_soon(watch_wire_starts(dut, prefix, starts))
    sender = cocotb.start_soon(push_as_egress(env, prefix, beats, pushed, ends))
    while len(starts) <= start_index:
        await RisingEdge(tx_clk)
    await Timer(delay_ns, "ns")
    tx_rst.value = 0
    for _ in range(hold):
        await RisingEdge(tx_clk)
    tx_rst.value = 1
    await sender
    # the last frames leave, and every count reaches the core
    byte_ns = 8 if prefix == "g" else 0.8
    await Timer(int(sum(length + 24 for length in lengths) * byte_ns) + 3000, "ns")
    watcher.cancel()
    received = []
    while not sink.empty():
        received.append(sink.recv_nowait())
    whole = 0
    for frame in received:
        body = frame_body(frame)
        error = any(frame.error) if prefix == "g" and frame.error else False
        if prefix == "x":
            error = 1 in (frame.ctrl or [])
        if not error and any(body == wire(frames[n]) for n in pushed):
            whole += 1
    never_left = len(pushed) - whole
    counted = (int(aborts.value) - aborts_before) + (int(lost.value) - lost_before)
    waiting = len(ends) - len(starts)
    if core:
        never_left = len(starts) - whole
    dut._log.warning(
        "%s %s reset: %d pushed, %d left whole, %d started, %d ends pushed, %d abort pulses, %d lost",
        prefix, "core" if core else "transmit", len(pushed), whole, len(starts), len(ends), int(aborts.value) - aborts_before,
        int(lost.value) - lost_before)
    if counted != never_left:
        return waiting, f"{prefix}: {counted} aborts counted for {never_left} frames that never left"
    return waiting, None


@cocotb.test(timeout_time=900, timeout_unit="us")
async def test_reset_tx_frames_waiting(dut):
    """Transmit resets while one frame is on the wire and whole frames wait
    behind it in the transmit FIFO: the abort pulses and the lost counts of
    the port block add up to the frames whose header was pushed and that
    never left whole. Each port first gets a reset timed near the end of a
    long frame, so that whole short frames wait behind its tail, then
    resets 60 to 100 core cycles after a frame of 300 to 1,000 bytes
    starts, held for 5 to 100 port cycles. A core reset near the end of a
    long frame then counts only the frame cut on the wire. The next frame
    is pushed in the first cycle in which the FIFO takes it."""
    env = Env(dut)
    await env.setup()
    rng = random.Random(41)
    mismatches = []
    for prefix in ("x", "g"):
        beat_ns = 64 if prefix == "g" else 6.4
        # tail of a 300-byte frame, then minimum frames
        long = 300 if prefix == "g" else 1000
        waiting, mismatch = await tx_reset_trial(env, prefix, [long, 60, 60, 60, 60, 100], 0,
                                                 int((long // 8 - 5) * beat_ns), 20, 1)
        assert waiting >= 1, f"{prefix}: no whole frame waited in the FIFO at the reset"
        mismatches += [mismatch] if mismatch else []
        await Timer(5, "us")
        for trial in range(4 if prefix == "x" else 2):
            lengths = [rng.randrange(300, 1001) for _ in range(6)]
            start_index = rng.randrange(0, 3)
            delay_ns = int(rng.randrange(60, 101) * CORE_PS / 1000)
            _, mismatch = await tx_reset_trial(env, prefix, lengths, start_index, delay_ns,
                                               rng.randrange(5, 101), 2 + trial)
            mismatches += [mismatch] if mismatch else []
            await Timer(5, "us")
        # a core reset at the same point counts the cut frame alone
        waiting, mismatch = await tx_reset_trial(env, prefix, [long, 60, 60, 60, 60, 100], 0,
                                                 int((long // 8 - 5) * beat_ns), 20, 9, core=True)
        assert waiting >= 1, f"{prefix}: no whole frame waited in the FIFO at the core reset"
        mismatches += [mismatch] if mismatch else []
        await Timer(5, "us")
    assert not mismatches, "; ".join(mismatches)


def padded_wire(stored):
    """Independent expectation for a short frame: zero bytes up to 60,
    then the CRC-32 of the padded bytes, least significant byte first."""
    padded = stored + bytes(max(0, 60 - len(stored)))
    return padded + struct.pack("<I", zlib.crc32(padded) & 0xFFFFFFFF)


def beats_with_fill(stored, header, rng):
    """Transmit beats whose unused bytes in the last beat are random, as
    the core may leave them."""
    beats = pm.tx_beats(stored, header)
    tail = len(stored) % 8
    if tail:
        fill = rng.getrandbits(8 * (8 - tail)) << (8 * tail)
        beats[-1] |= fill
    return beats


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_tx_padding(dut):
    """Frames shorter than 60 bytes leave both MACs padded with zero bytes
    to 60, with an FCS over the padded frame, whether each is alone in the
    FIFO or they come back to back."""
    env = Env(dut)
    await env.setup()
    rng = random.Random(61)
    lengths = [14, 42, 59, 1, 7, 8, 55, 56, 57, 60, 61]
    for prefix, sink, period in (("g", env.g_sink, G_TX_PS), ("x", env.x_sink, X_TX_PS)):
        # one at a time: nothing behind the short frame in the FIFO
        for length in lengths:
            stored = bytes(rng.getrandbits(8) for _ in range(length))
            await env.send_tx(prefix, beats_with_fill(stored, 0, rng))
            frame = await with_timeout(sink.recv(), 20, "us")
            assert frame_body(frame) == padded_wire(stored), f"{prefix} frame of {length} bytes"
            assert sink.empty()
        # back to back, with the minimum gap kept after each padded frame
        items = [bytes(rng.getrandbits(8) for _ in range(length)) for length in (14, 42, 59, 64, 14)]
        for stored in items:
            await env.send_tx(prefix, beats_with_fill(stored, 0, rng))
        previous_end = None
        for stored in items:
            frame = await with_timeout(sink.recv(), 20, "us")
            assert frame_body(frame) == padded_wire(stored), f"{prefix} back-to-back frame of {len(stored)} bytes"
            if previous_end is not None:
                assert frame.sim_time_start - previous_end >= min_gap_ps(prefix, period)
            previous_end = frame.sim_time_end
        dut._log.warning("%s padding: %d single and %d back-to-back frames checked", prefix, len(lengths), len(items))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_rx_drop(dut):
    """Frames dropped whole are counted once each in the core clock: starts
    while the receive FIFO is full, while it is flushed by a core reset and
    before the receive time copy has its first sample."""
    env = Env(dut)
    await env.setup()
    long = ether(400, 71)
    short = ether(100, 72)
    sources = (("g", env.g_src, GmiiFrame, dut.g_drop_count, dut.g_rx_rst_n),
               ("x", env.x_src, XgmiiFrame, dut.x_drop_count, dut.x_rx_rst_n))

    # FIFO full: the core stops reading during a long frame and three more
    for prefix, src, cls, drops, _ in sources:
        mon = env.g_mon if prefix == "g" else env.x_mon
        ready = getattr(dut, prefix + "_rxq_ready")
        base, before = len(mon.frames), int(drops.value)
        ready.value = 0
        await src.send(cls.from_payload(long))
        for _ in range(3):
            await src.send(cls.from_payload(short))
        await src.wait()
        await Timer(200, "ns")
        ready.value = 1
        await Timer(1, "us")
        await src.send(cls.from_payload(short))
        await src.wait()
        await Timer(2, "us")
        got = mon.frames[base:]
        assert [f["err"] for f in got] == [pm.RXERR_ABORT, pm.RXERR_NONE], [f["err"] for f in got]
        assert int(drops.value) - before == 3, f"{prefix} full FIFO: {int(drops.value) - before} drops counted for 3"

    # FIFO flushed: two frames arrive while the core is in reset
    before = {prefix: int(drops.value) for prefix, _, _, drops, _ in sources}
    dut.rst_n.value = 0
    await Timer(500, "ns")
    for _ in range(2):
        for _, src, cls, _, _ in sources:
            await src.send(cls.from_payload(short))
    for _, src, _, _, _ in sources:
        await src.wait()
    await Timer(200, "ns")
    dut.rst_n.value = 1
    await Timer(3, "us")
    for prefix, _, _, drops, _ in sources:
        assert int(drops.value) - before[prefix] == 2, \
            f"{prefix} core reset: {int(drops.value) - before[prefix]} drops counted for 2"
    await Timer(20, "us")

    # No first sample: the samples stop, the receive domains are reset and
    # two frames arrive; the samples then resume and a frame passes
    before = {prefix: int(drops.value) for prefix, _, _, drops, _ in sources}
    env.sampling = False
    await Timer(200, "ns")
    for _, _, _, _, rst in sources:
        rst.value = 0
    await Timer(200, "ns")
    for _, _, _, _, rst in sources:
        rst.value = 1
    await Timer(2, "us")
    for _ in range(2):
        for _, src, cls, _, _ in sources:
            await src.send(cls.from_payload(short))
    for _, src, _, _, _ in sources:
        await src.wait()
    await Timer(1, "us")
    for prefix, _, _, drops, _ in sources:
        assert int(drops.value) - before[prefix] == 2, \
            f"{prefix} no sample: {int(drops.value) - before[prefix]} drops counted for 2"
    env.sampling = True
    await Timer(5, "us")
    for prefix, src, cls, drops, _ in sources:
        mon = env.g_mon if prefix == "g" else env.x_mon
        base, count = len(mon.frames), int(drops.value)
        await src.send(cls.from_payload(short))
        await src.wait()
        await Timer(2, "us")
        assert [bytes(f["data"]) for f in mon.frames[base:]] == [short], f"{prefix} frame after the first sample"
        assert int(drops.value) == count, f"{prefix} drop counted for a received frame"
        assert not mon.violations, mon.violations


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_rx_backpressure(dut):
    """The core stops reading: a frame longer than the receive FIFO ends
    with the abort code once the core reads again, and the next frame is
    received intact."""
    env = Env(dut)
    await env.setup()
    long = ether(400, 41)
    short = ether(100, 42)
    for prefix, src, cls in (("g", env.g_src, GmiiFrame), ("x", env.x_src, XgmiiFrame)):
        mon = env.g_mon if prefix == "g" else env.x_mon
        ready = getattr(dut, prefix + "_rxq_ready")
        base = len(mon.frames)
        ready.value = 0
        await src.send(cls.from_payload(long))
        await src.wait()
        await Timer(200, "ns")
        ready.value = 1
        await Timer(500, "ns")
        await src.send(cls.from_payload(short))
        await src.wait()
        await Timer(2, "us")
        got = mon.frames[base:]
        assert not mon.violations, mon.violations
        assert [f["err"] for f in got] == [pm.RXERR_ABORT, pm.RXERR_NONE], [f["err"] for f in got]
        assert bytes(got[1]["data"]) == short


async def send_tx_slow(env, prefix, beats, fast, interval):
    """Push the first `fast` beats at the core rate and the rest one every
    `interval` core cycles, slower than the port sends them."""
    dut = env.dut
    valid = getattr(dut, prefix + "_txq_valid")
    data = getattr(dut, prefix + "_txq_data")
    ready = getattr(dut, prefix + "_txq_ready")
    for index, beat in enumerate(beats):
        await FallingEdge(dut.clk)
        if index >= fast:
            valid.value = 0
            for _ in range(interval - 1):
                await FallingEdge(dut.clk)
        valid.value = 1
        data.value = beat
        while not int(ready.value):
            await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    valid.value = 0


@cocotb.test(timeout_time=150, timeout_unit="us")
async def test_tx_underrun(dut):
    """The core feeds a frame slower than line rate, so the transmit FIFO
    runs dry inside it: the frame ends in error with one abort pulse, the
    rest of it is dropped, and the next frame goes out intact."""
    env = Env(dut)
    await env.setup()
    # beat intervals in core cycles: 8.3 ns against 6.4 ns at 10G, and
    # 83 ns against 64 ns at 1G, so the FIFO refills a cycle or two after
    # it runs dry
    for prefix, sink, interval, abort_count in (("x", env.x_sink, 3, dut.x_abort_count),
                                                ("g", env.g_sink, 30, dut.g_abort_count)):
        stored = ether(400, 51)
        after = ether(100, 52)
        aborts = int(abort_count.value)
        await send_tx_slow(env, prefix, pm.tx_beats(stored, 0), 12, interval)
        await env.send_tx(prefix, pm.tx_beats(after, 0))
        cut = await with_timeout(sink.recv(), 20, "us")
        good = await with_timeout(sink.recv(), 20, "us")
        await Timer(2, "us")
        body = frame_body(cut)
        if prefix == "g":
            assert cut.error and any(cut.error), "1G cut frame carries no error"
            sent = body[:list(cut.error).index(1) - 7]
        else:
            assert cut.ctrl and cut.ctrl[-1] == 1 and body[-1] == 0xFE, "10G cut frame ends without an error character"
            sent = body[:-1]
        assert len(sent) >= 64 and stored.startswith(sent), f"{prefix} cut frame is no prefix of the stored frame"
        assert int(abort_count.value) == aborts + 1, f"{prefix} abort pulses"
        assert frame_body(good) == pm.tx_expect(after, 0, 0), f"{prefix} frame after the underrun"
        assert sink.empty(), f"{prefix} rest of the cut frame was sent"
        dut._log.warning("%s underrun: cut frame after %d bytes", "1G" if prefix == "g" else "10G", len(sent))


# Receive reset rule of the interface page (Resets). Rising edges of the
# receive clock are numbered from the first one after the reset input
# rises, which is edge 1. The MAC samples the pins from edge 3, and a
# frame whose delimiter is sampled at edge 23 or later is received. When
# the release meets edge 1, the synchronizer may take it one edge late,
# so both edges move on by one.
RX_FIRST_SAMPLE_EDGE = 3
RX_FIRST_OPEN_EDGE = 23


def rx_reset_outcomes(words, start_edge):
    """Outcomes the rule allows for one frame after a receive reset:
    'received', 'dropped' (whole, counted RX_DROP) or 'lost' (neither).
    words holds the frame's pin values one cycle each, sampled from
    start_edge on, as (start, delimiter, data_word) flags: the start
    character (XGMII) or first byte (GMII), the delimiter, and a cycle
    the MAC can tell belongs to a frame without seeing its start (any
    byte on GMII, eight data bytes or a terminate on XGMII)."""
    start = next(i for i, w in enumerate(words) if w[0]) + start_edge
    delimiter = next(i for i, w in enumerate(words) if w[1]) + start_edge
    outcomes = set()
    for late in (0, 1):
        sample_from = RX_FIRST_SAMPLE_EDGE + late
        open_from = RX_FIRST_OPEN_EDGE + late
        if start >= sample_from:
            outcomes.add("received" if delimiter >= open_from else "dropped")
        elif any(w[2] for i, w in enumerate(words) if i + start_edge >= sample_from):
            outcomes.add("dropped")
        else:
            outcomes.add("lost")
    return outcomes


def gmii_pins(stored):
    """(rxd, rx_dv) per cycle and the rule flags of one GMII frame."""
    data = pm.PREAMBLE + wire(stored)
    pins = [(b, 1) for b in data]
    flags = [(i == 0, i == 7, True) for i in range(len(data))]
    return pins, flags


def xgmii_pins(stored, lane):
    """(rxd, rxc) words and the rule flags of one XGMII frame that starts
    in lane 0 or 4 and ends with a terminate character."""
    lanes = [(0x07, 1)] * lane + [(0xFB, 1)] + [(0x55, 0)] * 6 + [(0xD5, 0)]
    lanes += [(b, 0) for b in wire(stored)] + [(0xFD, 1)]
    lanes += [(0x07, 1)] * (-len(lanes) % 8)
    pins, flags = [], []
    for w in range(len(lanes) // 8):
        word = lanes[8 * w:8 * w + 8]
        rxd = sum(b << (8 * k) for k, (b, _) in enumerate(word))
        rxc = sum(c << k for k, (_, c) in enumerate(word))
        pins.append((rxd, rxc))
        positions = range(8 * w, 8 * w + 8)
        terminate = any(c and b == 0xFD for b, c in word)
        flags.append((lane in positions, lane + 7 in positions, rxc == 0 or terminate))
    return pins, flags


async def rx_reset_trial(dut, prefix, pins, start_edge, hold):
    """Hold the receive domain in reset for `hold` cycles, release it at
    the falling edge after edge 0 and drive `pins` so that the first is
    sampled at `start_edge` (negative: before the release). Returns the
    edge after which the receive copy was valid again."""
    if prefix == "g":
        clk, rst, data, ctrl, idle = dut.g_rx_clk, dut.g_rx_rst_n, dut.gmii_rxd, dut.gmii_rx_dv, (0, 0)
        time_valid = dut.u_p1g.u_core.rx_time_valid
    else:
        clk, rst, data, ctrl, idle = dut.x_rx_clk, dut.x_rx_rst_n, dut.xgmii_rxd, dut.xgmii_rxc, \
            (0x0707070707070707, 0xFF)
        time_valid = dut.u_p10g.u_core.rx_time_valid

    async def watch_valid():
        for edge in range(1, 200):
            await RisingEdge(clk)
            await ReadOnly()
            if int(time_valid.value):
                return edge
        return None

    await FallingEdge(clk)
    rst.value = 0
    edge = -hold
    watcher = None
    while edge < start_edge + len(pins) + 2:
        await RisingEdge(clk)
        index = edge + 1 - start_edge
        value = pins[index] if 0 <= index < len(pins) else idle
        data.value = value[0]
        ctrl.value = value[1]
        if edge == 0:
            await FallingEdge(clk)
            rst.value = 1
            watcher = cocotb.start_soon(watch_valid())
        edge += 1
    return await watcher


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_rx_reset_window(dut):
    """Frames at each offset from a receive reset release across the start
    delay, on both speeds, against the receive reset rule: received, or
    dropped whole and counted once, never lost once the MAC samples."""
    env = Env(dut)
    await env.setup()
    rng = random.Random(81)
    plans = [("g", 0, s, 40) for s in (-12, -5, -4, 0, 1, 2, 8, 12, 14, 15, 16, 17, 18, 20)]
    plans += [("x", 0, s, 40) for s in (-4, 0, 1, 2, 3, 4, 12, 20, 21, 22, 23, 24, 26)]
    plans += [("x", 4, s, 40) for s in (1, 2, 3, 21, 22, 23)]
    # a reset of one cycle, shorter than the FIFO's reset handshake
    plans += [("g", 0, s, 1) for s in (15, 16)] + [("x", 0, s, 1) for s in (22, 23)]
    summary = []
    valid_edges = {"g": [], "x": []}
    for number, (prefix, lane, start_edge, hold) in enumerate(plans):
        stored = ether(100, 900 + number)
        pins, flags = gmii_pins(stored) if prefix == "g" else xgmii_pins(stored, lane)
        allowed = rx_reset_outcomes(flags, start_edge)
        mon = env.g_mon if prefix == "g" else env.x_mon
        drops = dut.g_drop_count if prefix == "g" else dut.x_drop_count
        # the core sample phase moves from trial to trial
        await Timer(1000 + rng.randrange(200_000), "ps")
        base, before = len(mon.frames), int(drops.value)
        valid_edge = await rx_reset_trial(dut, prefix, pins, start_edge, hold)
        # the copy must be valid when the packer opens, or the start
        # delay would not decide the outcome
        assert valid_edge is not None and valid_edge < RX_FIRST_OPEN_EDGE, \
            f"{prefix}: receive copy valid only after edge {valid_edge}"
        valid_edges[prefix].append(valid_edge)
        await Timer(2, "us")
        got = mon.frames[base:]
        counted = int(drops.value) - before
        assert not mon.violations, mon.violations
        if not got and counted == 1:
            outcome = "dropped"
        elif not got and counted == 0:
            outcome = "lost"
        elif len(got) == 1 and counted == 0 and got[0]["err"] == pm.RXERR_NONE \
                and bytes(got[0]["data"]) == stored:
            outcome = "received"
        else:
            outcome = f"{len(got)} frames ({[f['err'] for f in got]}) and {counted} drops"
        delimiter = next(i for i, f in enumerate(flags) if f[1]) + start_edge
        summary.append(f"{prefix} lane {lane} reset {hold} start {start_edge} delimiter {delimiter}: {outcome}")
        assert outcome in allowed, f"{summary[-1]}, rule allows {sorted(allowed)}"
    dut._log.warning("receive reset window: %s", "; ".join(summary))
    dut._log.warning("receive copy valid after edge %d at most at 1G, %d at 10G (%d releases)",
                     max(valid_edges["g"]), max(valid_edges["x"]), len(plans))


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_rx_reset_terminate_word(dut):
    """A frame that started before a receive reset release and of which the
    XGMII MAC samples only the terminate word is dropped and counted once,
    for a terminate in several lanes after lane-0 and lane-4 starts. A
    terminate word that also starts the next frame in lane 4 counts both
    frames, because the next one's delimiter comes before the packer
    opens."""
    env = Env(dut)
    await env.setup()
    rng = random.Random(83)
    # The trials release the reset half a cycle before edge 1, away from
    # the synchronizer's window, so the MAC samples from edge 3 exactly.
    plans = [(0, 100, 1), (0, 103, 1), (0, 107, 1), (4, 101, 1), (4, 105, 1), (0, 101, 2)]
    for number, (lane, length, frames) in enumerate(plans):
        pins, _ = xgmii_pins(ether(length, 950 + number), lane)
        if frames == 2:
            # the next frame's start replaces lanes 4 to 7 of the terminate word
            following, _ = xgmii_pins(ether(96, 970 + number), 4)
            rxd = pins[-1][0] & 0xFFFFFFFF | following[0][0] & ~0xFFFFFFFF & pm.MASK64
            rxc = pins[-1][1] & 0x0F | following[0][1] & 0xF0
            pins = pins[:-1] + [(rxd, rxc)] + following[1:]
            end_word = len(pins) - len(following)
        else:
            end_word = len(pins) - 1
        terminate_lane = next(k for k in range(8) if pins[end_word][1] >> k & 1
                              and pins[end_word][0] >> (8 * k) & 0xFF == 0xFD)
        await Timer(1000 + rng.randrange(200_000), "ps")
        base, before = len(env.x_mon.frames), int(dut.x_drop_count.value)
        await rx_reset_trial(dut, "x", pins, RX_FIRST_SAMPLE_EDGE - end_word, 40)
        await Timer(2, "us")
        got = env.x_mon.frames[base:]
        counted = int(dut.x_drop_count.value) - before
        assert not env.x_mon.violations, env.x_mon.violations
        assert not got and counted == frames, (
            f"start in lane {lane}, terminate in lane {terminate_lane}, {frames} frames: "
            f"{len(got)} received and {counted} drops counted")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_tx_joint(dut):
    """Core and transmit domain reset together in mid-frame: the pair reset
    clears the MAC at once, so the wire goes idle within one cycle with no
    error code (a listed weakness) and nothing of the frame follows. No
    abort pulse is raised, the FIFO is empty afterwards and the next frame
    leaves intact."""
    env = Env(dut)
    await env.setup()
    long = ether(1500, 33)
    after = ether(100, 34)
    recorders = {"g": PinRecorder(dut, "g"), "x": PinRecorder(dut, "x")}
    for prefix, sink, clk, rst, abort_count in (("g", env.g_sink, dut.g_tx_clk, dut.g_tx_rst_n, dut.g_abort_count),
                                                ("x", env.x_sink, dut.x_tx_clk, dut.x_tx_rst_n, dut.x_abort_count)):
        aborts = int(abort_count.value)
        sender = cocotb.start_soon(env.send_tx(prefix, pm.tx_beats(long, 0)))
        await Timer(5000 if prefix == "g" else 600, "ns")
        sender.cancel()
        getattr(dut, prefix + "_txq_valid").value = 0
        await FallingEdge(clk)
        t_reset = get_sim_time("ps")
        dut.rst_n.value = 0
        rst.value = 0
        await Timer(200, "ns")
        dut.rst_n.value = 1
        rst.value = 1
        ready = getattr(dut, prefix + "_txq_ready")
        while not int(ready.value):
            await FallingEdge(dut.clk)
        await env.send_tx(prefix, pm.tx_beats(after, 0))
        cut = await with_timeout(sink.recv(), 20, "us")
        good = await with_timeout(sink.recv(), 20, "us")
        await Timer(2, "us")
        samples = recorders[prefix].since(t_reset)
        if prefix == "g":
            active = [en for en, _, _ in samples]
            error_code = any(en and er for en, er, _ in samples[:2])
        else:
            idle = (0xFF, 0x0707070707070707)
            active = [word != idle for word in samples]
            error_code = any(c == 0xFF and d == 0xFEFEFEFEFEFEFEFE for c, d in samples[:2])
        assert not any(active[:40]), f"{prefix} joint reset: wire active after the reset"
        data = frame_body(cut)
        assert pm.fcs(data[:-4]) != data[-4:], f"{prefix} joint reset: cut frame looks good"
        assert int(abort_count.value) == aborts, f"{prefix} joint reset: abort pulse raised"
        assert frame_body(good) == after + pm.fcs(after), f"{prefix} joint reset: frame after reset"
        assert sink.empty()
        dut._log.warning("%s joint core and transmit reset: wire idle within one cycle, error code %s",
                         prefix, "seen" if error_code else "not sent")
        recorders[prefix].samples.clear()
        await Timer(20, "us")


async def drive_rx_pins(dut, prefix, pins):
    """Drive receive pin values one cycle each, then idle."""
    if prefix == "g":
        clk, data, ctrl, idle = dut.g_rx_clk, dut.gmii_rxd, dut.gmii_rx_dv, (0, 0)
    else:
        clk, data, ctrl, idle = dut.x_rx_clk, dut.xgmii_rxd, dut.xgmii_rxc, (0x0707070707070707, 0xFF)
    for value in list(pins) + [idle] * 16:
        await RisingEdge(clk)
        data.value = value[0]
        ctrl.value = value[1]


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rx_broken_starts(dut):
    """Frames the MAC gives up before the delimiter are dropped whole and
    counted once each: on GMII a bad preamble byte, rx_er in the preamble
    and a burst that ends in the preamble; on XGMII a lane-0 start without
    a delimiter, a lane-4 start without one, and a start in lane 2, whose
    data words the MAC sees without a start. A good frame after each
    passes."""
    env = Env(dut)
    await env.setup()
    good = ether(96, 91)
    g_good, _ = gmii_pins(good)
    body = [(b, 1) for b in wire(ether(96, 92))]
    g_cases = {
        "bad preamble byte": [(0x55, 1)] * 3 + [(0x54, 1)] + [(0x55, 1)] * 3 + [(0xD5, 1)] + body,
        "rx_er in the preamble": [(0x55, 1)] * 7 + [(0xD5, 1)] + body,
        "burst ends in the preamble": [(0x55, 1)] * 5,
    }
    x_good, _ = xgmii_pins(good, 0)
    x_frame, _ = xgmii_pins(ether(96, 93), 0)
    x_lane4, _ = xgmii_pins(ether(96, 94), 4)
    x_cases = {
        "lane-0 start without a delimiter": [(x_frame[0][0] & ~(0xFF << 56) | (0x55 << 56), 0x01)] + x_frame[1:],
        "lane-4 start without a delimiter": [x_lane4[0], (x_lane4[1][0] & ~(0xFF << 24) | (0x55 << 24), 0x00)]
        + x_lane4[2:],
        "start in lane 2": [((x_frame[0][0] << 16) & pm.MASK64 | 0x0707, 0x07)] + x_frame[1:],
    }
    for prefix, cases, good_pins in (("g", g_cases, g_good), ("x", x_cases, x_good)):
        mon = env.g_mon if prefix == "g" else env.x_mon
        drops = dut.g_drop_count if prefix == "g" else dut.x_drop_count
        for name, pins in cases.items():
            base, before = len(mon.frames), int(drops.value)
            if name == "rx_er in the preamble":
                dut.gmii_rx_er.value = 0
                task = cocotb.start_soon(drive_rx_pins(dut, prefix, pins))
                for _ in range(4):
                    await RisingEdge(dut.g_rx_clk)
                dut.gmii_rx_er.value = 1
                await RisingEdge(dut.g_rx_clk)
                dut.gmii_rx_er.value = 0
                await task
            else:
                await drive_rx_pins(dut, prefix, pins)
            await drive_rx_pins(dut, prefix, good_pins)
            await Timer(2, "us")
            got = mon.frames[base:]
            assert not mon.violations, mon.violations
            assert [bytes(f["data"]) for f in got] == [good], f"{prefix} {name}: frames {len(got)}"
            assert int(drops.value) - before == 1, \
                f"{prefix} {name}: {int(drops.value) - before} drops counted for 1"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rx_error_block_then_start(dut):
    """An XGMII frame whose terminate word is replaced by error characters
    ends with a symbol error, and the frame that follows at once is
    received, whether it starts in lane 0 of the next word (a gap of 8
    bytes) or in lane 4 of it."""
    env = Env(dut)
    await env.setup()
    error_word = (0xFEFEFEFEFEFEFEFE, 0xFF)
    for number, lane in enumerate((4, 0)):
        # a 100-byte frame has its terminate alone in lane 0 of its last word
        first, _ = xgmii_pins(ether(100, 990 + number), 0)
        assert first[-1] == (0x07070707070707FD, 0xFF)
        good = ether(96, 995 + number)
        following, _ = xgmii_pins(good, lane)
        base, before = len(env.x_mon.frames), int(dut.x_drop_count.value)
        await drive_rx_pins(dut, "x", first[:-1] + [error_word] + following)
        await Timer(2, "us")
        got = env.x_mon.frames[base:]
        counted = int(dut.x_drop_count.value) - before
        assert not env.x_mon.violations, env.x_mon.violations
        errors = [f["err"] for f in got]
        assert errors == [pm.RXERR_SYMBOL, pm.RXERR_NONE] and counted == 0, (
            f"start in lane {lane}: errors {errors}, {counted} drops counted")
        assert bytes(got[1]["data"]) == good, f"start in lane {lane}: frame after the error differs"


def xgmii_lane_words(lanes):
    """(rxd, rxc) words of a list of (byte, control) lanes, the last word
    filled with idle characters."""
    lanes = list(lanes) + [(0x07, 1)] * (-len(lanes) % 8)
    words = []
    for w in range(0, len(lanes), 8):
        word = lanes[w:w + 8]
        words.append((sum(b << (8 * k) for k, (b, _) in enumerate(word)),
                      sum(c << k for k, (_, c) in enumerate(word))))
    return words


# lanes up to and including the delimiter of a start in lane 4
LANE4_START = [(0x07, 1)] * 4 + [(0xFB, 1)] + [(0x55, 0)] * 6 + [(0xD5, 0)]


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rx_lane4_control_characters(dut):
    """XGMII starts in lane 4 with a control character in the delimiter
    word: a terminate in the preamble drops the frame whole and counts it,
    a terminate right after the delimiter makes a runt, and an error
    character there a symbol error whose rest makes no frame. A good
    frame after each passes."""
    env = Env(dut)
    await env.setup()
    good = ether(96, 95)
    good_pins, _ = xgmii_pins(good, 0)
    body = [(b, 0) for b in wire(ether(96, 96))]
    cases = {
        "terminate in the preamble": (LANE4_START[:9] + [(0xFD, 1)], [], 1),
        "terminate after the delimiter": (LANE4_START + [(0x11, 0), (0x22, 0), (0xFD, 1)], [pm.RXERR_RUNT], 0),
        "error character after the delimiter": (LANE4_START + body[:1] + [(0xFE, 1)] + body[2:] + [(0xFD, 1)],
                                                [pm.RXERR_SYMBOL], 0),
    }
    mon, drops = env.x_mon, dut.x_drop_count
    for name, (lanes, errors, drop_count) in cases.items():
        base, before = len(mon.frames), int(drops.value)
        await drive_rx_pins(dut, "x", xgmii_lane_words(lanes))
        await drive_rx_pins(dut, "x", good_pins)
        await Timer(2, "us")
        got = mon.frames[base:]
        assert not mon.violations, mon.violations
        assert [f["err"] for f in got] == errors + [pm.RXERR_NONE], f"{name}: errors {[f['err'] for f in got]}"
        assert bytes(got[-1]["data"]) == good, f"{name}: frame after it"
        assert int(drops.value) - before == drop_count, \
            f"{name}: {int(drops.value) - before} drops counted for {drop_count}"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rx_lane4_start_in_end_word(dut):
    """XGMII frames that end in lanes 0 to 3, by a terminate or an error
    character with idles after it, and the next frame starting in lane 4
    of that same word. The next frame is received with its stamp and
    nothing is counted RX_DROP, whichever character ended the one before.
    A next frame that ends in its delimiter word is received as a runt."""
    env = Env(dut)
    await env.setup()
    mon, drops = env.x_mon, dut.x_drop_count
    tolerance = X_RX_PS / 4000 + 0.05
    runt_lanes = LANE4_START[4:] + [(0x11, 0), (0x22, 0), (0xFD, 1)]
    # (name, stored length of the first frame, its end character, runt
    # next); a wire length of 8k + n puts the end character in lane n
    cases = [
        ("error character in lane 0", 100, 0xFE, False),
        ("terminate in lane 0", 100, 0xFD, False),
        ("error character in lane 2", 102, 0xFE, False),
        ("terminate in lane 3", 103, 0xFD, False),
        ("terminate in lane 1, runt next", 101, 0xFD, True),
    ]
    for number, (name, length, end, runt) in enumerate(cases):
        first = ether(length, 1100 + number)
        good = ether(96, 1110 + number)
        lanes = LANE4_START[4:] + [(b, 0) for b in wire(first)] + [(end, 1)]
        end_lane = (len(lanes) - 1) % 8
        assert end_lane < 4, name
        lanes += [(0x07, 1)] * (3 - end_lane)
        start_word = len(lanes) // 8
        if runt:
            lanes += runt_lanes
        else:
            lanes += LANE4_START[4:] + [(b, 0) for b in wire(good)] + [(0xFD, 1)]
        words = xgmii_lane_words(lanes) + [(0x0707070707070707, 0xFF)] * 16
        base, before = len(mon.frames), int(drops.value)
        times = []
        for rxd, rxc in words:
            await RisingEdge(dut.x_rx_clk)
            times.append(get_sim_time("ps"))
            dut.xgmii_rxd.value = rxd
            dut.xgmii_rxc.value = rxc
        await Timer(2, "us")
        got = mon.frames[base:]
        counted = int(drops.value) - before
        assert not mon.violations, mon.violations
        errors = [f["err"] for f in got]
        first_error = pm.RXERR_SYMBOL if end == 0xFE else pm.RXERR_NONE
        expected = ([first_error, pm.RXERR_RUNT if runt else pm.RXERR_NONE], 0)
        assert (errors, counted) == expected, f"{name}: errors {errors}, {counted} drops counted"
        if first_error == pm.RXERR_NONE:
            assert bytes(got[0]["data"]) == first, f"{name}: first frame differs"
        if not runt:
            assert bytes(got[1]["data"]) == good, f"{name}: next frame differs"
            error = got[1]["ts"] / Q16 - env.expect_ts(times[start_word] + 4 * X_RX_PS / 8)
            assert abs(error) <= tolerance, f"{name}: next frame's stamp off by {error:.3f} ns"


# Receive FIFO depths in beats; the read register may hold one beat more
# while the core does not read
RX_FIFO_DEPTH = {"g": 8, "x": 16}


def rx_pins(prefix, stored):
    return gmii_pins(stored)[0] if prefix == "g" else xgmii_pins(stored, 0)[0]


async def receive_stalled(env, prefix, frame_pins):
    """Drive frames while the core reads nothing, then let it read. Returns
    the frames the core sees and the drops counted."""
    dut = env.dut
    mon = env.g_mon if prefix == "g" else env.x_mon
    drops = dut.g_drop_count if prefix == "g" else dut.x_drop_count
    ready = getattr(dut, prefix + "_rxq_ready")
    base, before = len(mon.frames), int(drops.value)
    ready.value = 0
    for pins in frame_pins:
        await drive_rx_pins(dut, prefix, pins)
    await Timer(200, "ns")
    ready.value = 1
    await Timer(1, "us")
    assert not mon.violations, mon.violations
    return mon.frames[base:], int(drops.value) - before


async def stalled_capacity(env, prefix):
    """Beats the receive FIFO takes while the core does not read, header
    included: the beats ahead of the abort end beat of a frame too long to
    fit."""
    stored = ether(400, 75)
    got, counted = await receive_stalled(env, prefix, [rx_pins(prefix, stored)])
    assert [f["err"] for f in got] == [pm.RXERR_ABORT] and counted == 0, \
        f"{prefix} long frame into a stalled FIFO: errors {[f['err'] for f in got]}, {counted} drops"
    capacity = got[0]["beats"] - 1
    assert bytes(got[0]["data"][:8 * (capacity - 1)]) == stored[:8 * (capacity - 1)], \
        f"{prefix} beats ahead of the abort"
    depth = RX_FIFO_DEPTH[prefix]
    assert capacity in (depth, depth + 1), f"{prefix} stalled FIFO took {capacity} beats, depth {depth}"
    return capacity


async def receive_after(env, prefix, stored):
    """A frame after a stall is received intact."""
    mon = env.g_mon if prefix == "g" else env.x_mon
    base = len(mon.frames)
    await drive_rx_pins(env.dut, prefix, rx_pins(prefix, stored))
    await Timer(2, "us")
    assert [bytes(f["data"]) for f in mon.frames[base:]] == [stored], f"{prefix} frame after the stall"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rx_lane4_start_in_end_word_fifo_full(dut):
    """10G: the core stops reading while a frame whose terminate is in
    lane 0 is followed by a start in lane 4 of the same word. When the
    first frame's end beat waits for room, or takes the last place in the
    FIFO, the next frame's header finds none. That frame is dropped whole
    and counted, and the first ends with its own code."""
    env = Env(dut)
    await env.setup()
    capacity = await stalled_capacity(env, "x")
    for number, data_beats in enumerate((capacity - 1, capacity - 2)):
        first = ether(8 * data_beats + 4, 1120 + number)
        lanes = LANE4_START[4:] + [(b, 0) for b in wire(first)] + [(0xFD, 1)] + [(0x07, 1)] * 3
        lanes += LANE4_START[4:] + [(b, 0) for b in wire(ether(96, 1125 + number))] + [(0xFD, 1)]
        got, counted = await receive_stalled(env, "x", [xgmii_lane_words(lanes)])
        errors = [f["err"] for f in got]
        assert errors == [pm.RXERR_NONE] and counted == 1, \
            f"{data_beats} data beats ahead of the end beat: errors {errors}, {counted} drops"
        assert bytes(got[0]["data"]) == first, f"{data_beats} data beats ahead of the end beat: data differ"
        await receive_after(env, "x", ether(100, 1130 + number))


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rx_fifo_full_in_last_word(dut):
    """10G: the core stops reading and the word with the terminate
    character completes a data beat that the full FIFO refuses, so the
    frame ends with the abort code. A lane-4 start that ends right after
    its delimiter while the abort beat waits is dropped whole and
    counted."""
    env = Env(dut)
    await env.setup()
    capacity = await stalled_capacity(env, "x")
    # capacity words of eight data bytes, then six and the terminate
    stored = ether(8 * capacity + 2, 77)
    tiny = xgmii_lane_words(LANE4_START + [(0xFD, 1)])
    got, counted = await receive_stalled(env, "x", [rx_pins("x", stored), tiny])
    assert [f["err"] for f in got] == [pm.RXERR_ABORT], f"errors {[f['err'] for f in got]}"
    assert bytes(got[0]["data"][:8 * (capacity - 1)]) == stored[:8 * (capacity - 1)], "beats ahead of the abort"
    assert counted == 1, f"{counted} drops counted for 1"
    await receive_after(env, "x", ether(100, 78))


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_rx_fifo_full_at_end_beat(dut):
    """The core stops reading and the receive FIFO fills with the header
    and every data beat of a good frame but its end beat. The packer holds
    the end beat until there is room, so the frame ends with its own code
    once the core reads again, and nothing is dropped, on both speeds."""
    env = Env(dut)
    await env.setup()
    outcomes = {}
    for prefix in ("g", "x"):
        capacity = await stalled_capacity(env, prefix)
        stored = ether(8 * (capacity - 1) + 4, 79)
        got, counted = await receive_stalled(env, prefix, [rx_pins(prefix, stored)])
        outcomes[prefix] = ([f["err"] for f in got], counted)
        await receive_after(env, prefix, ether(100, 80))
    dut._log.info("end beat due into a full FIFO: %s", outcomes)
    for prefix, (errors, counted) in outcomes.items():
        assert errors == [pm.RXERR_NONE] and counted == 0, \
            f"{prefix}: errors {errors} and {counted} drops for a frame whose end beat waited"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_tx_flush_in_preamble(dut):
    """1G: a core reset while the preamble is on the wire. The frame ends
    with TX_ER before its delimiter and the wire goes idle, one abort
    pulse follows the release, and the next frame leaves intact."""
    env = Env(dut)
    await env.setup()
    recorder = PinRecorder(dut, "g")
    pulse_times = []
    cocotb.start_soon(watch_pulses(dut.g_tx_abort_pulse, pulse_times))
    stored = ether(100, 85)
    after = ether(100, 86)
    for delay in (0, 2):
        aborts, pulses_before = int(dut.g_abort_count.value), len(pulse_times)
        recorder.samples.clear()
        await env.send_tx("g", pm.tx_beats(stored, 0))
        await RisingEdge(dut.gmii_tx_en)
        t_start = get_sim_time("ps")
        for _ in range(delay):
            await RisingEdge(dut.g_tx_clk)
        dut.rst_n.value = 0
        await Timer(200, "ns")
        dut.rst_n.value = 1
        t_release = get_sim_time("ps")
        while not int(dut.g_txq_ready.value):
            await FallingEdge(dut.clk)
        await env.send_tx("g", pm.tx_beats(after, 0))
        cut = await with_timeout(env.g_sink.recv(), 20, "us")
        good = await with_timeout(env.g_sink.recv(), 20, "us")
        await Timer(2, "us")
        samples = recorder.since(t_start)
        check_cut_on_wire(recorder, t_start)
        end = next(i for i, (en, er, _) in enumerate(samples) if er)
        assert all(txd == pm.PREAMBLE[0] for _, _, txd in samples[:end]), \
            f"delay {delay}: the flush reached the MAC after the preamble"
        assert cut.error and any(cut.error), f"delay {delay}: cut frame carries no error"
        assert int(dut.g_abort_count.value) == aborts + 1, f"delay {delay}: abort pulses"
        new_pulses = pulse_times[pulses_before:]
        assert len(new_pulses) == 1 and new_pulses[0] > t_release, \
            f"delay {delay}: abort pulses at {new_pulses}, release at {t_release}"
        assert frame_body(good) == after + pm.fcs(after), f"delay {delay}: frame after the reset"
        assert env.g_sink.empty()
        dut._log.warning("1G flush %d cycles into the preamble: TX_ER after %d preamble bytes", delay, end)
