"""Bring-up tests of the frame side of the synchronization unit: the filter,
the permanence slots, the relay builder, TBL_SYNC reads and the registers.
Expected values come from the specification's rules, written out below."""

import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, FallingEdge, Timer

INCLUDE = Path(__file__).resolve().parents[3] / "rtl" / "include"


def load_params():
    names = {}
    pattern = re.compile(r"^\s*localparam\s+(\w+)\s*=\s*(.+?);")
    for name in ["als_params.vh", "als_frame.vh", "als_if.vh", "als_events.vh", "als_sync.vh"]:
        for line in (INCLUDE / name).read_text().splitlines():
            m = pattern.match(line.split("//")[0])
            if not m:
                continue
            expr = m.group(2)
            expr = re.sub(r"(\d+)'[dD](\d+)", r"\2", expr)
            expr = re.sub(r"(\d+)'[hH]([0-9a-fA-F_]+)", r"0x\2", expr)
            expr = re.sub(r"(\d+)'[bB]([01]+)", r"0b\2", expr)
            try:
                names[m.group(1)] = eval(expr, {}, dict(names))
            except Exception:
                pass
    return names


P = load_params()
RATE = 0x2_C71C71C7          # ns per core cycle, 32 fraction bits
MASK64 = (1 << 64) - 1
SWITCH_MAC = 0x02_00_00_00_00_AA
PCF_ETYPE = 0x88B6
CM_ID = 0x20
D_NS = 24_000                # SYNC_MAX_DELAY after reset


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


class Pcf:
    def __init__(self, port=2, ts=0, ptype=3, sender=1, icycle=5, membership=None,
                 priority=0, domain=0, tc=0, length=60, vlan=False):
        self.port, self.ts, self.ptype, self.sender = port, ts, ptype, sender
        self.icycle, self.priority, self.domain, self.tc = icycle, priority, domain, tc
        self.membership = (1 << sender) if membership is None and sender < 16 else (membership or 0)
        self.length, self.vlan = length, vlan

    def word(self):
        w = 0
        for name, value in [("PCFC_PORT_LSB", self.port), ("PCFC_TS_LSB", self.ts),
                            ("PCFC_TYPE_LSB", self.ptype), ("PCFC_SENDER_LSB", self.sender),
                            ("PCFC_ICYCLE_LSB", self.icycle),
                            ("PCFC_MEMBERSHIP_LSB", self.membership),
                            ("PCFC_PRIORITY_LSB", self.priority), ("PCFC_DOMAIN_LSB", self.domain),
                            ("PCFC_TC_LSB", self.tc), ("PCFC_LEN_LSB", self.length),
                            ("PCFC_VLAN_BIT", int(self.vlan))]:
            w |= value << P[name]
        return w


class Tb:
    def __init__(self, dut, start_ns=0):
        self.dut = dut
        self.acc = start_ns << 32    # local time, 32 fraction bits of ns
        self.cev = []
        self.counter_event_values = []
        self.cap_burst = []
        self.eev = []
        self.perm = []
        self.frames = []
        self.beats = []
        self.cap = None
        self.idle_data = 0
        self.pcf_frame_ready = 1
        self.wr = None
        self.rd = None
        self.rd_result = None
        self.tbl = None
        self.table_result = None
        self.table_sent = False
        self.now = 0

    def local(self):
        return (self.acc >> 16) & MASK64

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 2, unit="ns").start())
        d.rst_n.value = 0
        d.sys_ready.value = 1
        d.pcf_capture_valid.value = 0
        d.pcf_capture_data.value = 0
        d.pcf_frame_ready.value = 1
        for name in ["tb_local", "tb_cluster", "tb_offset", "tb_grid_offset", "tb_cycle_start",
                     "tb_cycle_num"]:
            getattr(d, name).value = 0
        d.tb_cycle_pulse.value = 0
        d.cfg_icycle_len.value = 1_000_000
        d.cfg_tb_rate.value = RATE
        d.cfg_switch_mac.value = SWITCH_MAC
        d.cfg_pcf_etype.value = PCF_ETYPE
        d.reg_wr_valid.value = 0
        d.reg_wr_addr.value = 0
        d.reg_wr_data.value = 0
        d.reg_wr_strb.value = 0
        d.reg_rd_valid.value = 0
        d.reg_rd_addr.value = 0
        d.table_req_valid.value = 0
        d.table_req_target.value = 0
        d.table_req_op.value = 0
        d.table_req_addr.value = 0
        d.table_req_wdata.value = 0
        for _ in range(3):
            await RisingEdge(d.clk)
        d.rst_n.value = 1
        cocotb.start_soon(self.loop())
        await self.cycles(80)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def loop(self):
        d = self.dut
        rd_wait = False
        while True:
            await FallingEdge(d.clk)
            self.now += 1
            self.acc += RATE
            d.tb_local.value = self.local()
            d.tb_cluster.value = self.local()
            d.pcf_frame_ready.value = self.pcf_frame_ready
            if self.cap is None and self.cap_burst:
                self.cap = self.cap_burst.pop(0)
            d.pcf_capture_valid.value = int(self.cap is not None)
            d.pcf_capture_data.value = self.cap.word() if self.cap else self.idle_data
            self.cap = None
            d.reg_wr_valid.value = int(self.wr is not None)
            if self.wr:
                d.reg_wr_addr.value, d.reg_wr_data.value, d.reg_wr_strb.value = self.wr
            d.reg_rd_valid.value = int(self.rd is not None and not rd_wait)
            if self.rd is not None and not rd_wait:
                d.reg_rd_addr.value = self.rd
            table_go = self.tbl is not None and self.table_result is None and not self.table_sent
            d.table_req_valid.value = int(table_go)
            if table_go:
                d.table_req_target.value, d.table_req_op.value, d.table_req_addr.value = self.tbl
                self.table_sent = True
            await ReadOnly()
            if self.wr:
                self.wr_error = int(d.reg_wr_error.value)
                self.wr = None
            if rd_wait:
                self.rd_result = (int(d.reg_rd_data.value), int(d.reg_rd_error.value))
                self.rd = None
                rd_wait = False
            elif self.rd is not None:
                rd_wait = True
            assert d.counter_event_valid.value.is_resolvable, f"counter_event_valid unknown at cycle {self.now}"
            cv = int(d.counter_event_valid.value)
            if cv & 1:
                v = int(d.counter_event_data.value) & ((1 << P["CEV_W"]) - 1)
                self.cev.append((field(v, P["CEV_CODE_LSB"], P["CEV_CODE_W"]),
                                 field(v, P["CEV_INDEX_LSB"], P["CEV_INDEX_W"])))
                self.counter_event_values.append(self.cev[-1] + (field(v, P["CEV_VALUE_LSB"], P["CEV_VALUE_W"]),))
            if d.error_event_valid.value == 1:
                v = int(d.error_event_data.value)
                self.eev.append((field(v, P["EEV_CODE_LSB"], 4), field(v, P["EEV_PORT_LSB"], 4),
                                 field(v, P["EEV_FLOW_LSB"], P["FLOW_W"])))
            if d.u_perm.permanent_valid.value == 1:
                self.perm.append((self.now, self.local(), int(d.u_perm.permanent_slot.value),
                                  int(d.u_perm.permanent_point.value), int(d.u_perm.permanent_icycle.value)))
            if d.pcf_frame_valid.value == 1 and self.pcf_frame_ready:
                beat = int(d.pcf_frame_data.value)
                self.beats.append(beat)
                if field(beat, P["RXB_EOF_BIT"], 1):
                    self.frames.append((self.now, self.beats))
                    self.beats = []
            if d.table_done.value == 1:
                self.table_result = (int(d.table_status.value), int(d.table_rdata.value))
                self.table_sent = False

    async def write(self, offset, data, strb=0xF):
        # Requests are posted after a rising edge, never in a read-only phase
        # where the per-cycle loop could take them before driving them
        await RisingEdge(self.dut.clk)
        self.wr = (offset, data, strb)
        while self.wr is not None:
            await RisingEdge(self.dut.clk)
        return self.wr_error

    async def read(self, offset):
        await RisingEdge(self.dut.clk)
        self.rd = offset
        self.rd_result = None
        while self.rd_result is None:
            await RisingEdge(self.dut.clk)
        return self.rd_result

    async def table(self, address, op=0, target=None):
        await RisingEdge(self.dut.clk)
        self.tbl = (P["TBL_SYNC"] if target is None else target, op, address)
        self.table_result = None
        for _ in range(200):
            await RisingEdge(self.dut.clk)
            if self.table_result is not None:
                break
        result, self.tbl = self.table_result, None
        return result

    async def send(self, pcf):
        await FallingEdge(self.dut.clk)
        self.cap = pcf
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    async def enable(self, members=0x000F, cm=False):
        await self.write(P["SYNC_REG_MEMBERS"], members)
        await self.write(P["SYNC_REG_PORTS"], 0x3FF)
        await self.write(P["SYNC_REG_ID"], (CM_ID << 24) | 0x10)
        await self.write(P["SYNC_REG_CTRL"], 1 | (int(cm) << 1))
        await self.cycles(4)


def frame_bytes(beats):
    data = b""
    for b in beats[1:]:
        n = field(b, P["RXB_NB_LSB"], 3) or 8
        data += field(b, 0, 64).to_bytes(8, "little")[:n]
    return data


@cocotb.test()
async def test_filter_reasons(dut):
    """Each rule in turn rejects a PCF with its reason, in the order of the
    reasons; a good PCF is accepted and a second one from its sender is a
    duplicate."""
    tb = Tb(dut)
    await tb.start()
    await tb.enable()
    delay = D_NS << 16
    base = dict(ts=tb.local() + (1 << 16), tc=0)
    cases = [
        (Pcf(length=64, **base), 0, 1),
        (Pcf(vlan=True, **base), 0, 1),
        (Pcf(ptype=4, **base), 1, 1),
        (Pcf(domain=1, **base), 2, 1),
        (Pcf(priority=9, **base), 3, 1),
        (Pcf(sender=7, **base), 4, 7),
        (Pcf(sender=CM_ID + 1, membership=1, **base), 4, 31),
        (Pcf(sender=2, membership=3, **base), 6, 2),
        (Pcf(sender=CM_ID, membership=0x10, **base), 6, 16),
        (Pcf(sender=3, ts=base["ts"], tc=delay + 1), 7, 3),
        (Pcf(sender=3, ts=base["ts"], tc=MASK64), 7, 3),
    ]
    await tb.write(P["SYNC_REG_SENDER_PORTS"] + 4 * 1, 0x3FF & ~(1 << 5))
    cases.append((Pcf(sender=1, port=5, **base), 5, 1))
    for pcf, _, _ in cases:
        await tb.send(pcf)
    good = Pcf(sender=0, port=4, **base)
    await tb.send(good)
    await tb.send(Pcf(sender=0, port=4, **base))
    await tb.cycles(20)
    want_cev = [(P["CEV_SYNC_REJECT"], reason) for _, reason, _ in cases]
    want_cev += [(P["CEV_SYNC_ACCEPT"], 0), (P["CEV_SYNC_REJECT"], 9)]
    assert tb.cev[:len(want_cev)] == want_cev, tb.cev
    want_eev = [(P["EEV_PCF_REJECT"], pcf.port, (slot << 4) | reason) for pcf, reason, slot in cases]
    want_eev.append((P["EEV_PCF_REJECT"], 4, (0 << 4) | 9))
    assert tb.eev == want_eev, tb.eev


@cocotb.test()
async def test_permanence_and_relay(dut):
    """An integration frame is held until local time reaches R + D - TC, then
    handed to the control side, and relayed with the prepared transparent
    clock to every synchronization port but its own."""
    tb = Tb(dut)
    await tb.start()
    await tb.enable()
    await tb.cycles(200)
    r = tb.local() - (300 << 16) + 0x1234
    tc = (4_000 << 16) + 0x0777
    pcf = Pcf(sender=2, port=3, ts=r, tc=tc, icycle=0x01020304)
    await tb.send(pcf)
    point = (r + (D_NS << 16) - tc) & MASK64
    for _ in range(10_000):
        await RisingEdge(dut.clk)
        if tb.perm:
            break
    assert tb.perm, f"the PCF never became permanent; counter events {tb.cev}"
    cycle, local, slot, got_point, icycle = tb.perm[0]
    assert (slot, got_point, icycle) == (2, point, 0x01020304)
    assert local >= point, "released before its permanence point"
    assert local - point < 8 * (RATE >> 16), "released late"
    assert len(tb.frames) == 1, tb.frames
    _, beats = tb.frames[0]
    hdr = beats[0]
    assert field(hdr, P["RXB_HDR_BIT"], 1) == 1
    assert field(hdr, P["HRX_MASK_LSB"], 11) == 0x3FF & ~(1 << 3)
    assert field(hdr, P["HRX_DIRECTED_BIT"], 1) == 1
    assert field(hdr, P["HRX_TC_READY_BIT"], 1) == 1
    data = frame_bytes(beats)
    assert len(data) == 60
    assert data[0:6] == (0x0300_00000001).to_bytes(6, "big")
    assert data[6:12] == SWITCH_MAC.to_bytes(6, "big")
    assert data[12:14] == PCF_ETYPE.to_bytes(2, "big")
    assert data[14:18] == (0x01020304).to_bytes(4, "big")
    assert data[18:22] == (1 << 2).to_bytes(4, "big")
    assert data[22:28] == bytes([0, 0, 3, 2, 0, 0])
    assert int.from_bytes(data[28:36], "big") == (tc - r) & MASK64
    assert data[36:60] == bytes(24)


@cocotb.test()
async def test_relay_late_and_table(dut):
    """A relay that cannot start before the permanence point is dropped and
    counted RELAY_LATE with its port and slot; TBL_SYNC then reads the slot."""
    tb = Tb(dut)
    await tb.start()
    await tb.enable()
    tb.pcf_frame_ready = 0
    await tb.cycles(2)
    r = tb.local()
    await tb.send(Pcf(sender=0, port=2, ts=r, tc=0))
    pcf = Pcf(sender=1, port=6, ts=r, tc=(D_NS - 200) << 16, icycle=77, ptype=2)
    await tb.send(pcf)
    status, rdata = await tb.table(1)
    assert status == 0 and field(rdata, 73, 1) == 1, hex(rdata)
    await tb.cycles(200)
    tb.pcf_frame_ready = 1
    await tb.cycles(40)
    assert len(tb.frames) == 1, "a late relay was sent"
    assert tb.cev == [(P["CEV_SYNC_ACCEPT"], 0), (P["CEV_SYNC_ACCEPT"], 1),
                      (P["CEV_SYNC_REJECT"], 10)], tb.cev
    assert tb.eev == [(P["EEV_PCF_REJECT"], 6, (1 << 4) | 10)], tb.eev
    status, rdata = await tb.table(1)
    assert status == 0
    assert field(rdata, 32, 32) == 77
    assert field(rdata, 64, 4) == 2
    assert field(rdata, 68, 4) == 6
    assert field(rdata, 73, 1) == 0
    assert field(rdata, 96, 16) == 1 << 1
    status, rdata = await tb.table(5)
    assert (status, rdata) == (0, 0)
    status, _ = await tb.table(17)
    assert status == P["TBL_ERROR"]
    status, _ = await tb.table(1, op=1)
    assert status == P["TBL_ERROR"]


@cocotb.test()
async def test_registers(dut):
    """Reset values, byte lanes, read-only and unlisted addresses."""
    tb = Tb(dut)
    await tb.start()
    resets = {"ID": 0x10000010, "MAX_DELAY": 0x5DC0, "ACCEPT": 0x3E8, "COMP_DELAY": 0x100,
              "THRESH": 0x202, "TIMERS": 0x20302, "RATE": 0x14, "DMAC_LO": 1, "DMAC_HI": 0x300,
              "CM_PORTS": 0x3FF, "SENDER_PORTS": 0x3FF, "CTRL": 0, "PORTS": 0, "MEMBERS": 0}
    for name, value in resets.items():
        assert await tb.read(P["SYNC_REG_" + name]) == (value, 0), name
    assert await tb.read(P["SYNC_REG_SENDER_PORTS"] + 60) == (0x3FF, 0)
    assert await tb.write(P["SYNC_REG_ID"], 0xAABBCCDD, strb=0x5) == 0
    assert await tb.read(P["SYNC_REG_ID"]) == (0x10BB00DD, 0)
    assert await tb.write(P["SYNC_REG_CTRL"], 0xFF) == 0
    assert await tb.read(P["SYNC_REG_CTRL"]) == (0x1F, 0)
    assert await tb.write(P["SYNC_REG_STATUS"], 0xFF) == 0
    for bad in (0x34, 0x3C, 0x90, 0xFC, 0x02):
        assert await tb.write(bad, 1) == 1, hex(bad)
        assert await tb.read(bad) == (0, 1), hex(bad)


@cocotb.test()
async def test_filter_arithmetic(dut):
    """The split adds and compares of the filter against plain arithmetic:
    the AGE rule and the CYCLE comparison on the capture bus, and bits 40:0
    of the permanence point of every PCF with a transparent clock below 2^40, on
    random and boundary values. The PCFs carry a wrong domain, so none of
    them takes a slot."""
    import random
    rng = random.Random(7)
    tb = Tb(dut)
    await tb.start()
    await tb.enable()
    f = dut.u_filter
    delays = [1, 0xFFFFFF, 24_000, 0x8000, 0xFF00FF]
    cycles = [0, 1, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFF, 0x12345678]
    for i in range(600):
        d = rng.choice(delays) if i % 3 else rng.randrange(1, 1 << 24)
        r = rng.getrandbits(64) if i % 4 else rng.choice([0, MASK64, 0xFFFFFFFF, 1 << 32])
        edge = rng.choice([d << 16, (d << 16) + 1, (d << 16) - 1, 0, (1 << 40) - 1])
        tc = edge if i % 5 == 0 else rng.getrandbits(40)
        if i % 7 == 0:
            tc = rng.getrandbits(64)
        c = rng.choice(cycles) if i % 2 else rng.getrandbits(32)
        n = (c + rng.choice([0, 1, -1, 1 << 31, (1 << 31) + 1, (1 << 31) - 1])) & 0xFFFFFFFF
        if i % 6 == 0:
            n = rng.getrandbits(32)
        await tb.write(P["SYNC_REG_MAX_DELAY"], d)
        pcf = Pcf(ts=r, tc=tc, icycle=c, domain=1)
        tb.idle_data = pcf.word()
        await FallingEdge(dut.clk)
        dut.tb_cycle_num.value = n
        await FallingEdge(dut.clk)
        await ReadOnly()
        signed_tc = tc - (1 << 64) if tc >> 63 else tc
        assert int(f.bad_age.value) == int(signed_tc < 0 or tc > (d << 16)), f"age TC={tc:#x} D={d}"
        age = (n - c) & 0xFFFFFFFF
        assert int(f.cycle_old.value) == int(1 <= age <= (1 << 31)), f"cycle n={n:#x} c={c:#x}"
        if tc < (1 << 40):
            await tb.send(pcf)
            await ReadOnly()
            want = (r + (d << 16) - tc) & ((1 << 41) - 1)
            # the fraction comes from the first stage, which still sees the
            # same capture data, and the key from the second
            got = (int(f.key_value.value) << 16) | (int(f.point_fraction.value) & 0xFFFF)
            assert got == want, f"point R={r:#x} TC={tc:#x} D={d}: {got:#x}, expected {want:#x}"


@cocotb.test()
async def test_relay_queue_order_and_full(dut):
    """Relays leave in arrival order. While the builder is held, relays whose
    permanence point passes are dropped as RELAY_LATE but keep their place
    until the head reaches it, so the 33rd relay queued finds the queue of
    32 full."""
    tb = Tb(dut)
    await tb.start()
    await tb.enable(members=0x0007)
    tb.pcf_frame_ready = 0
    await tb.cycles(2)
    far = 100 << 16
    await tb.send(Pcf(sender=0, port=1, ts=tb.local(), tc=far, icycle=10))
    await tb.cycles(10)
    await tb.send(Pcf(sender=1, port=1, ts=tb.local(), tc=far, icycle=11))
    for k in range(32):
        await tb.send(Pcf(sender=2, port=1, ts=tb.local(), tc=D_NS << 16, icycle=100 + k))
        await tb.cycles(12)
    accept, reject = P["CEV_SYNC_ACCEPT"], P["CEV_SYNC_REJECT"]
    assert tb.cev.count((accept, 2)) == 32, tb.cev
    assert tb.cev.count((reject, 10)) == 31, tb.cev
    assert tb.cev.count((reject, 11)) == 1, tb.cev
    full_at = tb.cev.index((reject, 11))
    assert tb.cev[:full_at].count((accept, 2)) == 32, "RELAY_FULL before the 33rd relay"
    tb.pcf_frame_ready = 1
    await tb.cycles(100)
    cycles = [field(b[3], 0, 64).to_bytes(8, "little")[1] for _, b in tb.frames]
    assert cycles == [10, 11], cycles
    assert int(dut.u_relay.count.value) == 0


@cocotb.test()
async def test_relay_loss_burst(dut):
    """Relay losses on consecutive cycles, while every cycle also has a filter
    event, overflow the two-place loss queue. Every loss is still counted:
    the ones the queue could not take go to SYNC_REJECT as one event with
    their number."""
    tb = Tb(dut)
    await tb.start()
    await tb.enable(members=0x00FF)
    tb.pcf_frame_ready = 0
    await tb.cycles(2)
    far = 100 << 16
    await tb.send(Pcf(sender=0, port=1, ts=tb.local(), tc=far, icycle=10))
    await tb.cycles(10)
    await tb.send(Pcf(sender=1, port=1, ts=tb.local(), tc=far, icycle=11))
    for k in range(31):
        await tb.send(Pcf(sender=2, port=1, ts=tb.local(), tc=D_NS << 16, icycle=100 + k))
        await tb.cycles(12)
    assert int(dut.u_relay.full.value) == 1
    # five captures on consecutive cycles, each accepted and each a RELAY_FULL
    tb.cap_burst = [Pcf(sender=sender, port=1, ts=tb.local(), tc=D_NS << 16, icycle=200 + sender)
                    for sender in range(3, 8)]
    await tb.cycles(40)
    reject, accept = P["CEV_SYNC_REJECT"], P["CEV_SYNC_ACCEPT"]
    full = sum(v for c, i, v in tb.counter_event_values if (c, i) == (reject, 11))
    tail = tb.counter_event_values[-12:]
    assert full == 5, f"{tail} {tb.eev[-6:]}"
    assert sum(v for c, i, v in tb.counter_event_values if c == accept and 3 <= i <= 7) == 5, tail
    logged = [e for e in tb.eev if e[2] & 0xF == 11]
    assert 2 <= len(logged) <= 5, tb.eev
    # every loss is either logged or counted as a lost log entry
    lost = sum(v for c, i, v in tb.counter_event_values if (c, i) == (reject, P["SYNC_REJ_LOG_LOST"]))
    assert len(logged) + lost == 5, (logged, lost)


@cocotb.test()
async def test_relay_lead(dut):
    """A relay starts only while its permanence point is at least the relay
    lead away, which covers the longest wait behind a host frame. A relay
    that is still queued when less is left is dropped as RELAY_LATE at its
    point and never offered, and one with more left is sent."""
    tb = Tb(dut)
    await tb.start()
    await tb.enable()
    lead = P["SYNC_RELAY_LEAD_NS"]
    offered = []

    async def watch():
        was = 0
        while True:
            await RisingEdge(dut.clk)
            now = int(dut.pcf_frame_valid.value)
            if now and not was:
                offered.append(tb.local() >> 16)
            was = now

    cocotb.start_soon(watch())
    # the builder is held by a first relay while the host does not take it
    tb.pcf_frame_ready = 0
    await tb.cycles(2)
    await tb.send(Pcf(sender=0, port=2, ts=tb.local(), tc=0, icycle=1))
    await tb.cycles(4)
    # 2,000 ns to its point: still queued when less than the lead is left
    r = tb.local()
    await tb.send(Pcf(sender=1, port=4, ts=r, tc=(D_NS - 2_000) << 16, icycle=2))
    point1 = (r >> 16) + 2_000
    while (tb.local() >> 16) < point1 - lead + 100:
        await RisingEdge(dut.clk)
    tb.pcf_frame_ready = 1
    await tb.cycles(40)
    tb.pcf_frame_ready = 0
    # 3,000 ns to its point, the builder free 1,500 ns before it
    r = tb.local()
    await tb.send(Pcf(sender=2, port=5, ts=r, tc=(D_NS - 3_000) << 16, icycle=3))
    point2 = (r >> 16) + 3_000
    while (tb.local() >> 16) < point2 - 1_500:
        await RisingEdge(dut.clk)
    tb.pcf_frame_ready = 1
    while (tb.local() >> 16) < point2 + 200:
        await RisingEdge(dut.clk)
    await tb.cycles(40)
    senders = [frame_bytes(b)[25] for _, b in tb.frames]
    assert senders == [0, 2], f"relays sent of senders {senders}"
    assert len(offered) == 2 and point2 - offered[1] >= lead - 20, (offered, point2)
    reject = P["CEV_SYNC_REJECT"]
    assert tb.cev.count((reject, 10)) == 1, tb.cev
    assert tb.eev == [(P["EEV_PCF_REJECT"], 4, (1 << 4) | 10)], tb.eev


@cocotb.test()
async def test_table_read_during_release(dut):
    """TBL_SYNC reads run back to back while four slots reach their
    permanence points on consecutive core cycles, so reads meet releases and
    relay reads of the slot RAM. Every read answers with the slot's frame,
    and every frame is still released at its point."""
    tb = Tb(dut)
    await tb.start()
    await tb.enable(members=0x000F)
    r = tb.local()
    step = RATE >> 16
    base = r + ((D_NS - 2_000) << 16)
    sent = {}
    for sender in range(4):
        point = base + sender * step
        tc = (r + (D_NS << 16) - point) & MASK64
        sent[sender] = (point, 40 + sender, 2 + sender)
        tb.cap_burst.append(Pcf(sender=sender, port=2 + sender, ts=r, tc=tc, icycle=40 + sender))
    reads = 0
    for _ in range(4_000):
        sender = reads % 4
        status, rdata = await tb.table(sender)
        reads += 1
        assert status == 0, f"read {reads} of slot {sender}: status {status}"
        assert field(rdata, 32, 32) == sent[sender][1], hex(rdata)
        assert field(rdata, 68, 4) == sent[sender][2], hex(rdata)
        if len(tb.perm) == 4:
            break
    for _ in range(20):
        status, rdata = await tb.table(reads % 4)
        assert status == 0
        reads += 1
    assert sorted((slot, point) for _, _, slot, point, _ in tb.perm) == \
        [(sender, sent[sender][0]) for sender in range(4)]
    assert all(local >= point for _, local, _, point, _ in tb.perm)
    assert len(tb.frames) == 4, f"{len(tb.frames)} relays"


@cocotb.test()
async def test_point_across_key_boundary(dut):
    """The slots keep the permanence point's bits 40:0; the bits above come
    from local time. Points just before and after a 2^25 ns boundary, read
    for the relay before it and for the release after it, come out whole."""
    boundary = 3 << 25
    tb = Tb(dut, start_ns=boundary - 12_000)
    await tb.start()
    await tb.enable()
    sent = []
    for sender, offset in ((0, -(1 << 16) + 0x123), (1, (3_000 << 16) + 0x8000)):
        r = tb.local()
        point = (boundary << 16) + offset
        tc = (r + (D_NS << 16) - point) & MASK64
        assert 0 < tc < (D_NS << 16)
        await tb.send(Pcf(sender=sender, port=2, ts=r, tc=tc, icycle=sender))
        sent.append((sender, point, tc - r))
    for _ in range(8_000):
        await RisingEdge(dut.clk)
        if len(tb.perm) == 2:
            break
    assert [(slot, point) for _, _, slot, point, _ in tb.perm] == [(s_, p) for s_, p, _ in sent]
    assert all(local >= point for _, local, _, point, _ in tb.perm)
    fields = [int.from_bytes(frame_bytes(b)[28:36], "big") for _, b in tb.frames]
    assert fields == [field_ & MASK64 for _, _, field_ in sent], [hex(f) for f in fields]


@cocotb.test()
async def test_register_fields(dut):
    """Every writable register takes all ones and zeros in its fields only,
    and a write of one byte lane changes only that lane."""
    tb = Tb(dut)
    await tb.start()
    fields = {"PORTS": 0x3FF, "MEMBERS": 0xFFFF, "MAX_DELAY": 0xFFFFFF, "ACCEPT": 0xFFFFFF,
              "COMP_DELAY": 0xFFFF, "THRESH": 0x1F1F, "TIMERS": 0xFFFFFF, "RATE": 0x3F,
              "DMAC_LO": 0xFFFFFFFF, "DMAC_HI": 0xFFFF, "CM_PORTS": 0x3FF, "ID": 0xFFFFFFFF}
    for name, mask in fields.items():
        offset = P["SYNC_REG_" + name]
        assert await tb.write(offset, 0xFFFFFFFF) == 0, name
        assert await tb.read(offset) == (mask, 0), name
        assert await tb.write(offset, 0) == 0, name
        assert await tb.read(offset) == (0, 0), name
        assert await tb.write(offset, 0xFFFFFFFF, strb=0x2) == 0, name
        assert await tb.read(offset) == (mask & 0xFF00, 0), name
    for master in (0, 15):
        offset = P["SYNC_REG_SENDER_PORTS"] + 4 * master
        assert await tb.write(offset, 0x155) == 0
        assert await tb.read(offset) == (0x155, 0)


class FollowerTime:
    """Cycle number, cycle start and cycle pulse of a time base whose
    cluster time is the bench's local time, and a record of the unit's
    counter events on both streams, loads and steps."""

    def __init__(self, tb, length):
        self.tb = tb
        self.length = length
        self.number = None
        self.events = []
        self.loads = []
        self.steps = []

    async def run(self):
        d = self.tb.dut
        width = P["CEV_W"]
        while True:
            await FallingEdge(d.clk)
            await ReadOnly()
            valid = int(d.counter_event_valid.value)
            for stream in range(2):
                if valid >> stream & 1:
                    # the other stream's half may be unknown while it is idle
                    v = int(d.counter_event_data.value[stream * width + width - 1:stream * width])
                    self.events.append((field(v, P["CEV_CODE_LSB"], P["CEV_CODE_W"]),
                                        field(v, P["CEV_INDEX_LSB"], P["CEV_INDEX_W"])))
            if int(d.sync_load_valid.value):
                self.loads.append((int(d.sync_load_offset.value), int(d.sync_load_cycle.value),
                                   int(d.sync_load_start.value)))
            if int(d.sync_corr_valid.value):
                self.steps.append(int(d.sync_corr_offset.value))

            # drive after the bench's own loop has moved local time on
            await Timer(1, "ps")
            number = (self.tb.local() >> 16) // self.length
            d.tb_cycle_pulse.value = int(self.number is not None and number != self.number)
            d.tb_cycle_num.value = number & 0xFFFFFFFF
            d.tb_cycle_start.value = (number * self.length) << 16
            self.number = number

    def codes(self, code):
        return [index for c, index in self.events if c == code]


@cocotb.test()
async def test_compression_master_out_of_schedule(dut):
    """A switch that is not a compression master integrates on a compressed
    frame in schedule and is stable. The compressed frame of the next cycle
    comes 400 ns early, outside the window of AW = 400 ns, so it counts in
    SYNC_WINDOW and is logged in slot 16, and with none in schedule the
    close finds an asynchronous clique and the unit listens again."""
    length, delay, accept, comp = 16_000, 1_200, 400, 100
    tb = Tb(dut, start_ns=3 * length - 4_000)
    await tb.start()
    dut.cfg_icycle_len.value = length
    # Tb leaves the refusal inputs undriven, and a load waits on them
    dut.tb_corr_refused_valid.value = 0
    dut.tb_corr_refused_source.value = 0
    follower = FollowerTime(tb, length)
    cocotb.start_soon(follower.run())
    await tb.write(P["SYNC_REG_MEMBERS"], 0x000F)
    await tb.write(P["SYNC_REG_PORTS"], 0x3FF)
    await tb.write(P["SYNC_REG_ID"], (CM_ID << 24) | 0x10)
    await tb.write(P["SYNC_REG_MAX_DELAY"], delay)
    await tb.write(P["SYNC_REG_ACCEPT"], accept)
    await tb.write(P["SYNC_REG_COMP_DELAY"], comp)
    # EN and CORR_EN, not a compression master
    await tb.write(P["SYNC_REG_CTRL"], 0x9)

    # scheduled receive point of cycle n at a switch that follows
    def scheduled(n):
        return n * length + 2 * delay + accept // 2 + comp

    for n, shift in ((3, 0), (4, -400)):
        point = scheduled(n) + shift
        while (tb.local() >> 16) < point - delay + 50:
            await RisingEdge(dut.clk)
        await tb.send(Pcf(sender=CM_ID, port=6, ts=(point - delay) << 16, tc=0, icycle=n,
                          membership=0x7))
    while (tb.local() >> 16) < scheduled(4) + accept + 500:
        await RisingEdge(dut.clk)

    reject, state = P["CEV_SYNC_REJECT"], P["CEV_SYNC_STATE"]
    slot = P["SYNC_SLOT_CM"]
    assert follower.codes(P["CEV_SYNC_ACCEPT"]) == [slot, slot], follower.events
    assert follower.codes(reject) == [], follower.events
    assert follower.codes(P["CEV_SYNC_WINDOW"]) == [slot], follower.events
    assert follower.codes(P["CEV_SYNC_CLIQUE"]) == [P["SYNC_CLIQUE_ASYNCHRONOUS"]], \
        follower.events
    # listening, stable on the first frame, listening after the clique
    assert follower.codes(state) == [1, 6, 1], follower.events
    # the frame's point is its scheduled point in cluster time, so the load
    # keeps the offset and takes cycle 3
    assert follower.loads == [(0, 3, (3 * length) << 16)], follower.loads
    assert all(step == 0 for step in follower.steps), follower.steps
    assert tb.eev == [(P["EEV_SYNC_WINDOW"], 0, slot),
                      (P["EEV_SYNC_CLIQUE"], 0, P["SYNC_CLIQUE_ASYNCHRONOUS"])], tb.eev
