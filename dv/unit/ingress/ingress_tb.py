"""Testbench of als_bufsys: receive FIFOs, lookup engine, commit stage and
egress are modelled here."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import ingress_model as im

PORTS = 11
RXB_W = 72
RTAG_ETYPE, PCF_ETYPE = 0x88B5, 0x88B6


def port_slice(signal, port, width):
    """Field of one port in a per-port bus; idle ports' fields may be unknown."""
    return int(signal.value[(port + 1) * width - 1:port * width])


def beat(data=0, nb=0, hdr=0, eof=0, err=0):
    return data | (nb << 64) | (hdr << 67) | (eof << 68) | (err << 69)


class Frame:
    def __init__(self, port, data, err=0, ts=0, directed=None, gap=1):
        self.port = port
        self.data = bytes(data)
        self.err = err
        self.ts = ts
        self.directed = directed
        self.gap = gap
        self.lkq = None
        self.cmq = None
        self.hdr_time = None

    def beats(self):
        if self.port == 10:
            mask, flag = (self.directed, 1) if self.directed is not None else (0, 0)
            yield beat(mask | (flag << 11), hdr=1)
        else:
            yield beat(self.ts, hdr=1)
        n = len(self.data)
        for i in range(0, n, 8):
            chunk = self.data[i:i + 8]
            last = i + 8 >= n
            yield beat(int.from_bytes(chunk, "little"), nb=len(chunk) % 8, eof=int(last),
                       err=self.err if last else 0)


class BufsysTb:
    def __init__(self, dut, quota=(2048,) * 4, rsv_tt=0, rsv_pcf=0, hold_refs=False):
        self.dut = dut
        # cycles from a lookup request to its result
        self.lookup_latency = 12
        self.quota, self.rsv_tt, self.rsv_pcf = quota, rsv_tt, rsv_pcf
        self.routes = {}
        self.lkq = {p: [] for p in range(PORTS)}
        self.cmq = {p: [] for p in range(PORTS)}
        self.cev = {p: [] for p in range(PORTS)}
        self.sent = {p: [] for p in range(PORTS)}
        self.rx_flush = 0
        self.rx_valid = 0
        self.rx_data = [0] * PORTS
        self.held = []
        self.hold_refs = hold_refs
        self.read_errors = []
        self.cycle = 0
        self.rng = random.Random(3)
        self.read_queue = []
        self.egress_busy = False

    async def start(self, sys_ready=1):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        dut.sys_ready.value = 0
        for name in ("rx_queue_valid", "rx_queue_data", "rx_queue_flush", "lookup_request_ready", "lookup_result_valid", "lookup_result_data",
                     "commit_request_ready", "reference_valid", "reference_data", "filter_release_valid", "filter_release_data",
                     "rd_req", "rd_cell", "rd_half", "rd_first", "rd_race", "egress_release_valid",
                     "egress_release_data"):
            getattr(dut, name).value = 0
        dut.cfg_port_en.value = (1 << PORTS) - 1
        dut.cfg_rtag_etype.value = RTAG_ETYPE
        dut.cfg_pcf_etype.value = PCF_ETYPE
        dut.cfg_quota.value = sum(q << (12 * i) for i, q in enumerate(self.quota))
        dut.cfg_rsv_tt.value = self.rsv_tt
        dut.cfg_rsv_pcf.value = self.rsv_pcf
        dut.tb_local.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.sys_ready.value = sys_ready
        cocotb.start_soon(self.time_base())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.lookup())
        cocotb.start_soon(self.commit())
        cocotb.start_soon(self.egress())
        for _ in range(20):
            await RisingEdge(dut.clk)

    async def time_base(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            # 2.78 ns a cycle in 48.16 fixed point, with a large start
            self.dut.tb_local.value = ((1 << 40) + self.cycle * 182190) & ((1 << 64) - 1)

    # receive FIFO per port
    async def send(self, frame, flush_after=None):
        dut = self.dut
        p = frame.port
        for index, word in enumerate(frame.beats()):
            if flush_after is not None and index == flush_after:
                self.rx_flush |= 1 << p
                dut.rx_queue_flush.value = self.rx_flush
                for _ in range(4):
                    await RisingEdge(dut.clk)
                self.rx_flush &= ~(1 << p)
                dut.rx_queue_flush.value = self.rx_flush
                return
            self.rx_valid |= 1 << p
            self.rx_data[p] = word
            dut.rx_queue_valid.value = self.rx_valid
            dut.rx_queue_data.value = sum(d << (RXB_W * i) for i, d in enumerate(self.rx_data))
            while True:
                await ReadOnly()
                if (int(dut.rx_queue_ready.value) >> p) & 1:
                    if index == 0:
                        frame.hdr_time = int(dut.tb_local.value)
                    break
                await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            self.rx_valid &= ~(1 << p)
            dut.rx_queue_valid.value = self.rx_valid
            for _ in range(frame.gap - 1):
                await RisingEdge(dut.clk)
        self.sent[p].append(frame)

    async def watch_writes(self):
        """Logs the tier of every granted buffer write, per port."""
        dut = self.dut
        self.writes = {p: [] for p in range(PORTS)}
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            granted = int(dut.wr_req.value) & int(dut.wr_gnt.value)
            if not granted:
                continue
            tiers = int(dut.wr_tier.value)
            for p in range(PORTS):
                if (granted >> p) & 1:
                    self.writes[p].append((tiers >> (2 * p)) & 3)

    def route(self, dmac, **lkr):
        self.routes[dmac] = lkr

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid = int(dut.counter_event_valid.value)
            if valid:
                data = int(dut.counter_event_data.value)
                for p in range(PORTS):
                    if (valid >> p) & 1:
                        ev = im.unpack(data >> (im.CEV_W * p), im.CEV)
                        self.cev[p].append((ev["code"], ev["index"], ev["value"]))

    async def lookup(self):
        """Answers every request lookup_latency cycles later (twelve unless
        a test sets it), one result a cycle."""
        dut = self.dut
        pending = []
        dut.lookup_request_ready.value = (1 << PORTS) - 1
        while True:
            await RisingEdge(dut.clk)
            if pending and pending[0][0] <= self.cycle:
                _, p, req = pending.pop(0)
                lkr = {"port": p, "cls": im.CLASS_BE, "mask": 0x7FF & ~(1 << p)}
                lkr.update(self.routes.get(req["dmac"], {}))
                if req["etype"] == PCF_ETYPE:
                    lkr["cls"] = im.CLASS_PCF
                dut.lookup_result_valid.value = 1
                dut.lookup_result_data.value = im.pack(lkr, im.LKR)
            else:
                dut.lookup_result_valid.value = 0
            await ReadOnly()
            valid = int(dut.lookup_request_valid.value)
            if valid:
                for p in range(PORTS):
                    if (valid >> p) & 1:
                        req = im.unpack(port_slice(dut.lookup_request_data, p, im.LKQ_W), im.LKQ)
                        self.lkq[p].append(req)
                        pending.append((self.cycle + self.lookup_latency, p, req))

    async def commit(self):
        """Takes every commit request while commit_request_ready is high, sets one
        reference and hands the frame to egress, unless references are
        held."""
        dut = self.dut
        dut.commit_request_ready.value = (1 << PORTS) - 1
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            valid = int(dut.commit_request_valid.value) & int(dut.commit_request_ready.value)
            if not valid:
                continue
            for p in range(PORTS):
                if (valid >> p) & 1:
                    c = im.unpack(port_slice(dut.commit_request_data, p, im.CMQ_W), im.CMQ)
                    c["lkr"] = im.unpack(c["lkr"], im.LKR)
                    self.cmq[p].append(c)
                    self.read_queue.append((p, c))

    async def handshake(self, valid, ready, data_sig, data):
        data_sig.value = data
        valid.value = 1
        while True:
            await ReadOnly()
            if int(ready.value):
                break
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        valid.value = 0

    async def egress(self):
        """Writes the frame's reference, reads every word and releases it."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.read_queue:
                continue
            p, c = self.read_queue.pop(0)
            self.egress_busy = True
            ref = c["head"] | (c["tail"] << 11) | (c["ncells"] << 22) | \
                (c["lkr"]["cls"] << 27) | (1 << 29)
            await self.handshake(dut.reference_valid, dut.reference_ready, dut.reference_data, ref)
            c["stored"] = await self.read_frame(c)
            if self.hold_refs and c["lkr"]["cls"] != im.CLASS_TT:
                self.held.append(c)
                self.egress_busy = False
                continue
            await self.handshake(dut.egress_release_valid, dut.egress_release_ready, dut.egress_release_data,
                                 c["head"] | (1 << 11))
            self.egress_busy = False

    async def read_frame(self, c):
        dut = self.dut
        port = 1
        words = (c["len"] + 31) // 32
        cell, data = c["head"], b""
        for w in range(words):
            half = w & 1
            dut.rd_cell.value = cell << (11 * port)
            dut.rd_half.value = half << port
            dut.rd_first.value = int(w == 0) << port
            dut.rd_req.value = 1 << port
            while True:
                await ReadOnly()
                if (int(dut.rd_gnt.value) >> port) & 1:
                    break
                await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            dut.rd_req.value = 0
            for _ in range(2):
                await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.rd_valid.value) and int(dut.rd_port.value) == port
            data += int(dut.rd_data.value).to_bytes(32, "little")
            if half and w + 1 < words:
                cell = int(dut.rd_next.value)
            await RisingEdge(dut.clk)
        return data[:c["len"]]

    async def release_held(self):
        for c in self.held:
            await self.handshake(self.dut.egress_release_valid, self.dut.egress_release_ready,
                                 self.dut.egress_release_data, c["head"] | (1 << 11))
        self.held = []

    async def idle(self, cycles=200):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        while self.read_queue or self.egress_busy:
            await RisingEdge(self.dut.clk)
        for _ in range(60):
            await RisingEdge(self.dut.clk)

    def free_cells(self):
        return int(self.dut.status_free_cells.value)
