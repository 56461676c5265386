"""Ingress tests through als_bufsys: frames in as receive beats, lookup and
commit requests, buffer contents and counters out."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import ingress_model as im
import ingress_tb
from ingress_tb import PORTS, BufsysTb, Frame, PCF_ETYPE, RTAG_ETYPE, port_slice

SMAC = bytes.fromhex("020000000001")


def eth(dmac, payload_len, etype=0x0800, vlan=None, rtag=None, seed=0):
    rng = random.Random(seed)
    head = dmac.to_bytes(6, "big") + SMAC
    if vlan is not None:
        head += (0x8100).to_bytes(2, "big") + vlan.to_bytes(2, "big")
    if rtag is not None:
        kind, period, seq = rtag
        seq &= 0xFFFF
        ctrl = (kind << 15) | period
        head += RTAG_ETYPE.to_bytes(2, "big") + ctrl.to_bytes(2, "big") + seq.to_bytes(2, "big")
    head += etype.to_bytes(2, "big")
    return head + bytes(rng.getrandbits(8) for _ in range(payload_len - len(head)))


def pcf(dmac, tc, sender=3, ptype=3):
    data = bytearray(eth(dmac, 60, etype=PCF_ETYPE, seed=tc & 0xFF))
    data[14:18] = (0x01020304).to_bytes(4, "big")
    data[18:22] = (0x00008005).to_bytes(4, "big")
    data[22], data[23], data[24], data[25] = 7, 1, ptype, sender
    data[26:28] = b"\0\0"
    data[28:36] = tc.to_bytes(8, "big")
    data[36:] = bytes(24)
    return bytes(data)


def frame_ts(frame):
    return frame.hdr_time if frame.port == 10 else frame.ts


def check_good(tb, frame, lkq, cmq):
    exp = im.header(frame.data, RTAG_ETYPE, PCF_ETYPE)
    ts = frame_ts(frame)
    if frame.directed is None:
        for key in ("dmac", "vid", "vlan", "etype", "rtag", "kind"):
            assert lkq[key] == exp[key], f"lookup {key}: {lkq[key]:#x} != {exp[key]:#x}"
        assert lkq["ts"] == ts and lkq["port"] == frame.port
    n = len(frame.data)
    assert cmq["len"] == n and cmq["ncells"] == im.cells_of(n)
    for key in ("vlan", "rtag", "kind", "seq", "period"):
        assert cmq[key] == exp[key], f"commit {key}"
    assert cmq["ts"] == ts
    if exp["pcf"]:
        for key, value in im.pcf_fields(frame.data).items():
            assert cmq[key] == value, f"commit {key}"
        assert cmq["lkr"]["cls"] == im.CLASS_PCF
    if frame.directed is not None:
        assert cmq["lkr"]["mask"] == frame.directed
        assert cmq["lkr"]["cls"] == (im.CLASS_PCF if exp["pcf"] else im.CLASS_BE)
    want = im.stored(frame.data, ts, PCF_ETYPE)
    assert cmq["stored"] == want, "buffer contents"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_frames_stored(dut):
    tb = BufsysTb(dut)
    await tb.start()
    start_free = tb.free_cells()
    rng = random.Random(11)
    plans = {}
    for port, gap in ((0, 3), (5, 3), (8, 1), (9, 2), (10, 1)):
        frames = []
        for i, length in enumerate((60, 61, 64, 65, 127, 128, 129, 300, 1532)):
            dmac = 0x0A0000000000 + port * 256 + i
            kind = rng.choice(["plain", "vlan", "rtag", "rtag_vlan", "pcf"])
            if kind == "plain":
                data = eth(dmac, length, seed=i)
            elif kind == "vlan":
                data = eth(dmac, length, vlan=0x2000 | (i * 37), seed=i)
            elif kind == "rtag":
                data = eth(dmac, length, rtag=(i & 1, 0x40 + i, 65530 + i), seed=i)
            elif kind == "rtag_vlan":
                data = eth(dmac, length, vlan=0x0123, rtag=(1, 0xFE, i), seed=i)
            else:
                data = pcf(dmac, rng.getrandbits(64))
            ts = rng.getrandbits(64)
            directed = 0x155 if (port == 10 and i % 3 == 0) else None
            frames.append(Frame(port, data, ts=ts, directed=directed, gap=gap))
        plans[port] = frames

    async def run(frames):
        for f in frames:
            await tb.send(f)

    tasks = [cocotb.start_soon(run(f)) for f in plans.values()]
    for t in tasks:
        await t
    await tb.idle()

    for port, frames in plans.items():
        looked_up = [f for f in frames if f.directed is None]
        assert len(tb.lkq[port]) == len(looked_up), f"port {port} lookups"
        assert len(tb.cmq[port]) == len(frames), f"port {port} commits"
        lkqs = iter(tb.lkq[port])
        for frame, cmq in zip(frames, tb.cmq[port]):
            lkq = next(lkqs) if frame.directed is None else None
            check_good(tb, frame, lkq, cmq)
        assert tb.cev[port] == [(im.RX_OK, port, len(f.data)) for f in frames]
    assert tb.free_cells() == start_free
    assert int(dut.status_class_cells.value) == 0


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_bad_frames_counted(dut):
    tb = BufsysTb(dut)
    await tb.start()
    start_free = tb.free_cells()
    tb.route(0xB1, drop=1, why=1, flow=77)
    tb.route(0xB2, drop=1, why=2, flow=78)
    tb.route(0xB3, drop=1, why=3)
    tb.route(0xB4, flow_valid=1, flow=5, max_len=100, cls=im.CLASS_RC)

    for port, gap in ((2, 3), (9, 1), (10, 1)):
        expect = []

        async def one(data, err=0, flush_after=None, code=None):
            f = Frame(port, data, err=err, ts=0x1234, gap=gap)
            await tb.send(f, flush_after=flush_after)
            expect.append(code)

        await one(eth(0xA1, 200), err=1, code=(im.RX_FCS, port, 1))
        await one(eth(0xA1, 200), err=2, code=(im.RX_SYMBOL, port, 1))
        await one(eth(0xA1, 70), err=3, code=(im.RX_RUNT, port, 1))
        await one(eth(0xA1, 100), err=5, code=(im.RX_ABORT, port, 1))
        # the host may send frames down to a header of 14 bytes
        short = (50, 20) if port != 10 else (13, 8)
        await one(eth(0xA1, 60)[:short[0]], code=(im.RX_RUNT, port, 1))
        await one(eth(0xA1, 60)[:short[1]], code=(im.RX_RUNT, port, 1))
        await one(eth(0xA1, 1533), code=(im.RX_GIANT, port, 1))
        await one(eth(0xA1, 1600), code=(im.RX_GIANT, port, 1))
        # window and policer drops are counted by the lookup engine
        await one(eth(0xB1, 100), code=None)
        await one(eth(0xB2, 100), code=None)
        await one(eth(0xB3, 100), code=(im.RX_DISABLED, port, 1))
        await one(eth(0xB4, 101), code=(im.FLOW_MAXLEN, 5, 1))
        await one(eth(0xB4, 100), code=(im.RX_OK, port, 100))
        await one(eth(0xA1, 400), flush_after=20, code=(im.RX_ABORT, port, 1))
        await one(eth(0xA1, 64), code=(im.RX_OK, port, 64))

        # a disabled port drops at the start of frame, without a lookup
        await tb.idle(20)
        dut.cfg_port_en.value = 0x7FF & ~(1 << port)
        lookups = len(tb.lkq[port])
        await one(eth(0xA1, 300), code=(im.RX_DISABLED, port, 1))
        dut.cfg_port_en.value = 0x7FF
        # before the core is ready nothing is taken or counted
        dut.sys_ready.value = 0
        await one(eth(0xA1, 300), code=None)
        dut.sys_ready.value = 1
        await one(eth(0xA1, 61), code=(im.RX_OK, port, 61))
        await tb.idle()
        assert len(tb.lkq[port]) == lookups + 1
        want = [c for c in expect if c is not None]
        assert tb.cev[port] == want, f"port {port}: {tb.cev[port]} != {want}"
        assert [c["len"] for c in tb.cmq[port]] == [100, 64, 61]
    assert tb.free_cells() == start_free
    assert int(dut.status_class_cells.value) == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_drop_without_reason_counted(dut):
    """A lookup drop whose reason is none frees the frame and counts RX_DROP."""
    tb = BufsysTb(dut)
    await tb.start()
    start_free = tb.free_cells()
    tb.route(0xB5, drop=1, why=0)
    for port, gap in ((3, 3), (8, 1), (10, 1)):
        await tb.send(Frame(port, eth(0xB5, 200), ts=0x99, gap=gap))
        await tb.send(Frame(port, eth(0xA1, 80), ts=0x9A, gap=gap))
        await tb.idle()
        code, index = im.verdict(200, 0, dict(drop=1, why=0, flow=0))
        want = [(code, port if index is None else index, 1), (im.RX_OK, port, 80)]
        assert tb.cev[port] == want, f"port {port}: {tb.cev[port]} != {want}"
        assert [c["len"] for c in tb.cmq[port]] == [80]
    assert tb.free_cells() == start_free


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_full_of_best_effort_tt_still_stored(dut):
    """The buffer fills with best effort on every port while TT cells are
    reserved; TT frames on a 10G and a 1G port are still stored whole."""
    tb = BufsysTb(dut, rsv_tt=64, rsv_pcf=16, hold_refs=True)
    await tb.start()
    start_free = tb.free_cells()
    tb.route(0xCC, cls=im.CLASS_TT, mask=0x001)
    be_ports = [1, 2, 3, 4, 5, 6, 7, 9, 10]

    async def be_traffic(port, count):
        for i in range(count):
            await tb.send(Frame(port, eth(0xBE00 + port, 1000, seed=i), ts=i,
                                gap=3 if port < 8 else 1))

    async def tt_traffic(port, count, delay):
        for _ in range(delay):
            await RisingEdge(dut.clk)
        for i in range(count):
            await tb.send(Frame(port, eth(0xCC, 600, seed=100 + i), ts=5000 + i,
                                gap=3 if port < 8 else 1))

    tasks = [cocotb.start_soon(be_traffic(p, 16)) for p in be_ports]
    tasks.append(cocotb.start_soon(tt_traffic(8, 3, 3000)))
    tasks.append(cocotb.start_soon(tt_traffic(0, 1, 3000)))
    for t in tasks:
        await t
    await tb.idle(400)

    nocell = sum(1 for p in be_ports for c in tb.cev[p] if c[0] == im.RX_NOCELL)
    assert nocell > 0, "the buffer never filled"
    for p in be_ports:
        for c in tb.cev[p]:
            assert c[0] in (im.RX_OK, im.RX_NOCELL) and (c[0] != im.RX_NOCELL or c[1] == 0)
    for port, count in ((8, 3), (0, 1)):
        tt = [c for c in tb.cmq[port] if c["lkr"]["cls"] == im.CLASS_TT]
        assert len(tt) == count, f"TT frames on port {port}"
        assert tb.cev[port] == [(im.RX_OK, port, 600)] * count
        for frame, c in zip(tb.sent[port], tt):
            assert c["stored"] == frame.data

    await tb.release_held()
    await tb.idle()
    assert tb.free_cells() == start_free
    assert int(dut.status_class_cells.value) == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_write_tiers(dut):
    """Every port writes at once. Only the last write of a frame asks for
    the latency tier, the top one for TT and PCF. Each lookup result
    arrives well before the frame ends, so the class is known by then."""
    tb = BufsysTb(dut)
    await tb.start()
    cocotb.start_soon(tb.watch_writes())
    tb.route(0xC1, cls=im.CLASS_TT, mask=0x001)
    tb.route(0xC2, cls=im.CLASS_RC, mask=0x002)
    rng = random.Random(12)
    classes = {"be": im.CLASS_BE, "tt": im.CLASS_TT, "rc": im.CLASS_RC, "pcf": im.CLASS_PCF}
    plans, kinds = {}, {}
    for port, gap in ((0, 3), (3, 3), (8, 1), (9, 1), (10, 1)):
        frames = []
        kinds[port] = [rng.choice(list(classes)) for _ in range(8)]
        for i, kind in enumerate(kinds[port]):
            if kind == "pcf":
                # slow enough for the lookup result to come before the end
                frames.append(Frame(port, pcf(0xC3, rng.getrandbits(64)), ts=i, gap=8))
                continue
            dmac = {"be": 0xC0, "tt": 0xC1, "rc": 0xC2}[kind]
            length = rng.randrange(200, 700)
            frames.append(Frame(port, eth(dmac, length, seed=i), ts=i, gap=gap))
        plans[port] = frames

    async def run(frames):
        for f in frames:
            await tb.send(f)

    tasks = [cocotb.start_soon(run(f)) for f in plans.values()]
    for t in tasks:
        await t
    await tb.idle()

    tiers_seen = set()
    for port, frames in plans.items():
        assert len(tb.cmq[port]) == len(frames), f"port {port} commits"
        want = []
        for frame, kind in zip(frames, kinds[port]):
            want += im.write_tiers(len(frame.data), classes[kind])
        got = tb.writes[port]
        assert len(got) == len(want), f"port {port}: {len(got)} writes, expected {len(want)}"
        bad = [i for i, (g, w) in enumerate(zip(got, want)) if g != w]
        assert not bad, f"port {port}: write {bad[0]} tier {got[bad[0]]}, expected {want[bad[0]]}"
        tiers_seen.update(want)
    assert tiers_seen == {im.TIER_NONE, im.TIER_LAST, im.TIER_URGENT}


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_class_quota_refuses_charge(dut):
    """With a best-effort quota of zero every best-effort charge is refused:
    a frame that ended before its lookup result is refused at commit, a long
    one while it still arrives. Both are freed and counted RX_NOCELL by
    class, and RC frames still pass."""
    tb = BufsysTb(dut, quota=(0, 2048, 2048, 2048))
    await tb.start()
    start_free = tb.free_cells()
    tb.route(0xD2, cls=im.CLASS_RC, mask=0x002)
    refused = im.verdict(80, 0, dict(drop=0, flow_valid=0), truncated_class=im.CLASS_BE)
    for port, gap in ((8, 1), (10, 1), (2, 3)):
        await tb.send(Frame(port, eth(0xD1, 80, seed=1), ts=0x30, gap=gap))
        await tb.send(Frame(port, eth(0xD1, 1000, seed=2), ts=0x31, gap=gap))
        rc = Frame(port, eth(0xD2, 300, seed=3), ts=0x32, gap=gap)
        await tb.send(rc)
        await tb.idle()
        got = [(code, index) for code, index, _ in tb.cev[port]]
        assert got == [refused, refused, (im.RX_OK, port)], f"port {port}: {tb.cev[port]}"
        assert len(tb.cmq[port]) == 1, f"port {port}: {len(tb.cmq[port])} commits"
        check_good(tb, rc, tb.lkq[port][-1], tb.cmq[port][0])
    assert tb.free_cells() == start_free
    assert int(dut.status_class_cells.value) == 0


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_charge_refused_after_end(dut):
    """With a best-effort quota of zero, frames a few bytes into their
    second cell arrive back to back while the lookup answers after 0 to 14
    cycles, so the refused charge comes before, with and after the last
    beat while the last word waits for its cell step. Each frame is
    counted RX_NOCELL once, the port takes its next frame and every cell
    comes back."""
    tb = BufsysTb(dut, quota=(0, 2048, 2048, 2048))
    await tb.start()
    start_free = tb.free_cells()
    ports = (8, 9, 2)
    expect = {port: [] for port in ports}

    async def run(port, latency):
        for extra in range(1, 17):
            length = 64 + extra
            await tb.send(Frame(port, eth(0xD1, length, seed=latency * 32 + extra), ts=extra, gap=1))
            code, index = im.verdict(length, 0, dict(drop=0, flow_valid=0),
                                     truncated_class=im.CLASS_BE)
            expect[port].append((code, index, 1))

    for latency in range(15):
        tb.lookup_latency = latency
        tasks = [cocotb.start_soon(run(port, latency)) for port in ports]
        for t in tasks:
            await t
        await tb.idle()

    for port in ports:
        assert tb.cev[port] == expect[port], f"port {port}: {tb.cev[port]} != {expect[port]}"
        assert not tb.cmq[port], f"port {port}: {len(tb.cmq[port])} commits"
    assert tb.free_cells() == start_free
    assert int(dut.status_class_cells.value) == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_commit_waits_for_ready(dut):
    """While the commit stage holds commit_request_ready low, a port's commit request
    stays valid and unchanged and the port goes on receiving its next
    frame; both frames are committed in order once the stage takes them."""
    tb = BufsysTb(dut)
    await tb.start()
    start_free = tb.free_cells()
    for port, gap in ((8, 1), (4, 3)):
        dut.commit_request_ready.value = ((1 << PORTS) - 1) & ~(1 << port)
        frames = [Frame(port, eth(0xE1, 200, seed=10 + k), ts=0x40 + k, gap=gap) for k in range(2)]
        for frame in frames:
            await tb.send(frame)
        held = None
        for _ in range(200):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert (int(dut.commit_request_valid.value) >> port) & 1, f"port {port}: commit request dropped"
            data = port_slice(dut.commit_request_data, port, im.CMQ_W)
            assert held is None or data == held, f"port {port}: commit request changed"
            held = data
        await RisingEdge(dut.clk)
        dut.commit_request_ready.value = (1 << PORTS) - 1
        await tb.idle()
        assert [c["len"] for c in tb.cmq[port]] == [200, 200], f"port {port}: {tb.cmq[port]}"
        for frame, c, lkq in zip(frames, tb.cmq[port], tb.lkq[port]):
            check_good(tb, frame, lkq, c)
        assert [code for code, _, _ in tb.cev[port]] == [im.RX_OK, im.RX_OK]
    assert tb.free_cells() == start_free


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_stop_meets_cell_step(dut):
    """Every port sends back to back, and frames end with an FCS error or
    are flushed a few beats into a new cell, so a stop lands on the cycles
    in which the next cell is asked for or answered. Each frame is counted
    once, good frames are stored whole and every cell comes back."""
    tb = BufsysTb(dut)
    await tb.start()
    start_free = tb.free_cells()
    rng = random.Random(cocotb.RANDOM_SEED + 21)
    plans, expect = {}, {}

    async def run(port):
        for frame, flush_after in plans[port]:
            await tb.send(frame, flush_after=flush_after)

    for port in range(PORTS):
        plans[port], expect[port] = [], []
        for i in range(24):
            cell = rng.choice((64, 128, 192))
            length = cell + rng.randrange(1, 33)
            data = eth(0xA1, length, seed=port * 100 + i)
            how = rng.choice(("fcs", "flush", "good"))
            if how == "fcs":
                plans[port].append((Frame(port, data, err=1, ts=i, gap=1), None))
                expect[port].append((im.RX_FCS, port, 1))
            elif how == "flush":
                flush_after = min(cell // 8 + rng.randrange(1, 4), (length + 7) // 8)
                plans[port].append((Frame(port, data, ts=i, gap=1), flush_after))
                expect[port].append((im.RX_ABORT, port, 1))
            else:
                plans[port].append((Frame(port, data, ts=i, gap=1), None))
                expect[port].append((im.RX_OK, port, length))

    tasks = [cocotb.start_soon(run(port)) for port in range(PORTS)]
    for t in tasks:
        await t
    await tb.idle()

    for port in range(PORTS):
        assert tb.cev[port] == expect[port], f"port {port}: {tb.cev[port]} != {expect[port]}"
        good = [f for (f, _), (code, _, _) in zip(plans[port], expect[port]) if code == im.RX_OK]
        assert len(tb.cmq[port]) == len(good), f"port {port} commits"
        for frame, cmq in zip(good, tb.cmq[port]):
            assert cmq["stored"] == im.stored(frame.data, frame_ts(frame), PCF_ETYPE), \
                f"port {port}: buffer contents"
    assert tb.free_cells() == start_free
    assert int(dut.status_class_cells.value) == 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stop_while_step_waits(dut):
    """With the TT reserve raised until no shared cell is left, a 1G port
    that receives back to back has its second cell step answered with a
    retry until the lookup result comes. Frames that end with an FCS error
    or are flushed at every beat of that wait are counted once, and every
    cell comes back."""
    tb = BufsysTb(dut, rsv_tt=2020)
    await tb.start()
    start_free = tb.free_cells()
    expect = {}

    async def run(port):
        expect[port] = []
        for stop in range(9, 21):
            for how in ("fcs", "flush"):
                data = eth(0xA1, 8 * stop + (port % 3) + 1, seed=stop)
                if how == "fcs":
                    await tb.send(Frame(port, data, err=1, ts=stop, gap=1))
                    expect[port].append((im.RX_FCS, port, 1))
                else:
                    await tb.send(Frame(port, data, ts=stop, gap=1), flush_after=stop - port % 3)
                    expect[port].append((im.RX_ABORT, port, 1))
        # with no shared cell left, even a one-cell frame is refused its charge
        await tb.send(Frame(port, eth(0xA1, 60, seed=port), ts=99, gap=1))
        code, index = im.verdict(60, 0, dict(drop=0, flow_valid=0), truncated_class=im.CLASS_BE)
        expect[port].append((code, index, 1))

    tasks = [cocotb.start_soon(run(port)) for port in range(8)]
    for t in tasks:
        await t
    await tb.idle()

    for port in range(8):
        assert tb.cev[port] == expect[port], f"port {port}: {tb.cev[port]} != {expect[port]}"
        assert not tb.cmq[port], f"port {port}: {len(tb.cmq[port])} commits"
    assert tb.free_cells() == start_free
    assert int(dut.status_class_cells.value) == 0


# Core cycles a wire byte takes at 10G and at 1G
BYTE_CYCLES = {8: 0.288, 9: 0.288}
BYTE_CYCLES.update({p: 2.88 for p in range(8)})
# Receive FIFO depth in beats, and the beats in its clock crossing
FIFO_BEATS = {8: 16, 9: 16}
FIFO_BEATS.update({p: 8 for p in range(8)})
CROSSING_BEATS = 2


async def line_rate_source(tb, port, frames, worst):
    """Offers each beat of the frames from the cycle the receive MAC would
    write it at line rate (header after the preamble, a data beat once its
    bytes and the packer's five held bytes are in, the end beat after the
    FCS, and the minimum gap between frames), and records in worst[port]
    the most beats due and not yet taken by the ingress."""
    dut = tb.dut
    pace = BYTE_CYCLES[port]
    due = []
    start = 0.0
    for frame in frames:
        beats = list(frame.beats())
        length = len(frame.data)
        due.append((start + 8 * pace, beats[0]))
        for k, word in enumerate(beats[1:]):
            if k == len(beats) - 2:
                wire_bytes = length + 4
            else:
                wire_bytes = 8 * (k + 1) + 5
            due.append((start + (8 + wire_bytes) * pace, word))
        start += (length + 24) * pace
    taken = 0
    cycle = 0
    bit = 1 << port
    while taken < len(due):
        await RisingEdge(dut.clk)
        cycle += 1
        waiting = sum(1 for t, _ in due[taken:] if t <= cycle)
        worst[port] = max(worst[port], waiting)
        if waiting:
            tb.rx_valid |= bit
            tb.rx_data[port] = due[taken][1]
        else:
            tb.rx_valid &= ~bit
        dut.rx_queue_valid.value = tb.rx_valid
        dut.rx_queue_data.value = sum(d << (ingress_tb.RXB_W * i) for i, d in enumerate(tb.rx_data))
        await ReadOnly()
        if waiting and (int(dut.rx_queue_ready.value) >> port) & 1:
            taken += 1
    await RisingEdge(dut.clk)
    tb.rx_valid &= ~bit
    dut.rx_queue_valid.value = tb.rx_valid
    tb.sent[port] += frames


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_line_rate_receive_under_top_tier(dut):
    """Every network port receives TT frames at line rate (lengths that fill
    the most words per time, minimum and maximum frames) while the host
    sends minimum TT frames as fast as they are taken, so TT last writes
    ask at the top of the tier all the time. No ingress falls so far behind
    that its receive FIFO, less the beats in the clock crossing, would
    overflow."""
    tb = BufsysTb(dut)
    await tb.start()
    tb.route(0xC1, cls=im.CLASS_TT, mask=0x002)
    rng = random.Random(21)
    fast = [65, 60, 65, 97, 65, 1532, 65, 129, 60, 65] * 8
    slow = [65, 60, 65, 97, 1532, 65]
    plans = {p: [Frame(p, eth(0xC1, n, seed=rng.getrandbits(16)), ts=i)
                 for i, n in enumerate(fast if p >= 8 else slow)] for p in range(10)}
    worst = {p: 0 for p in range(10)}
    tasks = [cocotb.start_soon(line_rate_source(tb, p, frames, worst))
             for p, frames in plans.items()]
    host_stop = []

    async def host():
        i = 0
        while not host_stop:
            await tb.send(Frame(10, eth(0xC1, 60, seed=i), gap=1))
            i += 1

    host_task = cocotb.start_soon(host())
    for t in tasks:
        await t
    host_stop.append(True)
    await host_task
    await tb.idle()

    dut._log.info("most beats waiting at line rate, by port: %s", worst)
    for p in range(10):
        room = FIFO_BEATS[p] - CROSSING_BEATS
        assert worst[p] <= room, f"port {p}: {worst[p]} beats waiting, the FIFO holds {room}"
        codes = [c[0] for c in tb.cev[p]]
        assert len(codes) == len(plans[p]), f"port {p}: {len(codes)} events, {len(plans[p])} frames"
        assert set(codes) <= {im.RX_OK, im.RX_NOCELL}, f"port {p}: events {set(codes)}"
