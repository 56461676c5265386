"""Testbench of als_bm: ingress, commit stage and egress are modelled here."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Lock, ReadOnly, RisingEdge

from bm_model import CELLS, PORTS, PRE, BmModel, OK, DENY, WAIT

ACC_STEP, ACC_CHARGE, ACC_FREE = 0, 1, 2
RES = {0: OK, 1: DENY, 2: WAIT}
TIER_NONE, TIER_LAST, TIER_URGENT = 0, 1, 2
RD_LATENCY = 3
HELD = "held"
CELL_W = 11


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (i * width)
    return word


class BmTb:
    def __init__(self, dut, quota=(CELLS,) * 4, rsv_tt=0, rsv_pcf=0, track_releases=False):
        self.dut = dut
        self.model = BmModel(quota, rsv_tt, rsv_pcf)
        # With track_releases the monitor hands every frame freed by the
        # frame table to the model, so decisions can be checked while
        # frames are released; tests then call no model.release themselves.
        self.track_releases = track_releases
        self.release_seen = None
        self.releases_seen = 0
        self.decisions = {OK: 0, DENY: 0, WAIT: 0}
        self.acc = [None] * PORTS
        self.acc_done = {}
        self.wr = [None] * PORTS
        self.rd = [None] * PORTS
        self.read_data = {}
        self.cycle = 0
        self.mismatches = []
        self.quota = quota
        self.rsv_tt = rsv_tt
        self.rsv_pcf = rsv_pcf
        self.ref_lock = Lock()

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        for name in ("acc_req", "acc_op", "acc_class", "acc_cells", "acc_head", "acc_tail",
                     "wr_req", "wr_addr", "wr_data", "wr_tier", "wr_link_en", "wr_link_prev",
                     "rd_req", "rd_cell", "rd_half", "rd_first", "rd_race",
                     "reference_valid", "reference_data", "filter_release_valid", "filter_release_data",
                     "egress_release_valid", "egress_release_data"):
            getattr(dut, name).value = 0
        self.set_config(self.quota, self.rsv_tt, self.rsv_pcf)
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(8):
            await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())

    def set_config(self, quota, rsv_tt, rsv_pcf):
        self.dut.cfg_quota.value = pack(quota, 12)
        self.dut.cfg_rsv_tt.value = rsv_tt
        self.dut.cfg_rsv_pcf.value = rsv_pcf
        self.model.quota = list(quota)
        self.model.rsv = {2: rsv_tt, 3: rsv_pcf}

    def drive(self):
        dut = self.dut
        req = [a is not None for a in self.acc]
        ops = [a or (0, 0, 0, 0, 0) for a in self.acc]
        dut.acc_req.value = pack(req, 1)
        dut.acc_op.value = pack([o[0] for o in ops], 2)
        dut.acc_class.value = pack([o[1] for o in ops], 3)
        dut.acc_cells.value = pack([o[2] for o in ops], 5)
        dut.acc_head.value = pack([o[3] for o in ops], 11)
        dut.acc_tail.value = pack([o[4] for o in ops], 11)
        w = [x or (0, 0, 0, 0, 0) for x in self.wr]
        dut.wr_req.value = pack([x is not None and x[4] != HELD for x in self.wr], 1)
        dut.wr_addr.value = pack([x[0] for x in w], 12)
        dut.wr_data.value = pack([x[1] for x in w], 256)
        dut.wr_tier.value = pack([x[2] for x in w], 2)
        dut.wr_link_en.value = pack([x[3] is not None for x in w], 1)
        dut.wr_link_prev.value = pack([x[3] or 0 for x in w], 11)
        r = [x or (0, 0, 0, 0) for x in self.rd]
        dut.rd_req.value = pack([x is not None for x in self.rd], 1)
        dut.rd_cell.value = pack([x[0] for x in r], 11)
        dut.rd_half.value = pack([x[1] for x in r], 1)
        dut.rd_first.value = pack([x[2] for x in r], 1)
        dut.rd_race.value = pack([x[3] for x in r], 1)

    async def monitor(self):
        """Decides every accounting result in the order the RTL gives them."""
        dut = self.dut
        pending_reads = []
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            done = int(dut.acc_done.value)
            if done:
                port = done.bit_length() - 1
                got = RES[int(dut.acc_result.value)]
                cell = int(dut.acc_cell.value)
                op = self.acc[port]
                self.acc_done[port] = (got, cell)
                self.check_decision(port, op, got)
            if self.track_releases:
                # a freed frame counts for the decisions of the cycles after
                # the one that frees it
                if self.release_seen is not None:
                    self.model.release(*self.release_seen)
                self.release_seen = None
                if int(dut.release_free_valid.value):
                    self.release_seen = (int(dut.release_free_class.value),
                                         int(dut.release_free_cells.value))
                    self.releases_seen += 1
            rd_gnt = int(dut.rd_gnt.value)
            if rd_gnt:
                port = rd_gnt.bit_length() - 1
                pending_reads.append((self.cycle + RD_LATENCY, port))
            if int(dut.rd_valid.value):
                due, port = pending_reads.pop(0)
                assert due == self.cycle, "read latency"
                assert int(dut.rd_port.value) == port
                half = int(dut.rd_resp_half.value)
                link = dut.rd_next.value
                link = int(link) if half and link.is_resolvable else None
                self.read_data[port] = (half, int(dut.rd_data.value), link)

    def check_decision(self, port, op, got):
        code, aclass, n, head, tail = op
        m = self.model
        if code == ACC_STEP:
            if got == WAIT and aclass != PRE:
                # the cell supply may be refilling; the model is not asked
                return
            snapshot = (m.free, list(m.used), list(m.pre))
            want = m.step(port, aclass)
            if got == WAIT and want == OK:
                m.free, m.used, m.pre = snapshot[0], snapshot[1], snapshot[2]
                return
        elif code == ACC_CHARGE:
            want = m.charge(port, aclass, n)
        else:
            if got == WAIT:
                return
            want = m.free_chain(port, aclass, n)
        self.decisions[got] += 1
        if want != got:
            self.mismatches.append((self.cycle, port, op, want, got))
        assert want == got, f"port {port} op {op}: model {want}, RTL {got}"

    async def op(self, port, code, aclass, n=0, head=0, tail=0, max_tries=50):
        """One accounting request, repeated while the RTL says retry."""
        for _ in range(max_tries):
            self.acc[port] = (code, aclass, n, head, tail)
            self.acc_done.pop(port, None)
            self.drive()
            while port not in self.acc_done:
                await RisingEdge(self.dut.clk)
            got, cell = self.acc_done[port]
            self.acc[port] = None
            self.drive()
            await RisingEdge(self.dut.clk)
            if got != WAIT:
                return got, cell
        return WAIT, None

    async def write(self, port, cell, half, data, link_prev=None, tier=TIER_NONE):
        self.wr[port] = ((cell << 1) | half, data, tier, link_prev, 0)
        self.drive()
        while True:
            await ReadOnly()
            if (int(self.dut.wr_gnt.value) >> port) & 1:
                break
            await RisingEdge(self.dut.clk)
        # the word stays on wr_data for the cycle after the grant
        await RisingEdge(self.dut.clk)
        self.wr[port] = self.wr[port][:4] + (HELD,)
        self.drive()
        await RisingEdge(self.dut.clk)
        self.wr[port] = None
        self.drive()

    async def read(self, port, cell, half, first=0, race=0):
        self.read_data.pop(port, None)
        self.rd[port] = (cell, half, first, race)
        self.drive()
        while True:
            await ReadOnly()
            if (int(self.dut.rd_gnt.value) >> port) & 1:
                break
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        self.rd[port] = None
        self.drive()
        while port not in self.read_data:
            await RisingEdge(self.dut.clk)
        return self.read_data.pop(port)

    async def handshake(self, valid, ready, data_sig, data):
        dut = self.dut
        data_sig.value = data
        valid.value = 1
        while True:
            await ReadOnly()
            if int(ready.value):
                break
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        valid.value = 0

    async def ref(self, head, tail, ncells, cls, count):
        data = head | (tail << 11) | (ncells << 22) | (cls << 27) | (count << 29)
        async with self.ref_lock:
            await self.handshake(self.dut.reference_valid, self.dut.reference_ready, self.dut.reference_data, data)

    async def release(self, head, count, egress=True):
        data = head | (count << 11)
        if egress:
            await self.handshake(self.dut.egress_release_valid, self.dut.egress_release_ready,
                                 self.dut.egress_release_data, data)
        else:
            await self.handshake(self.dut.filter_release_valid, self.dut.filter_release_ready,
                                 self.dut.filter_release_data, data)

    async def settle(self, cycles=20):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def status(self):
        free = int(self.dut.status_free_cells.value)
        cls = int(self.dut.status_class_cells.value)
        return free, [(cls >> (12 * i)) & 0xFFF for i in range(4)]

    def check_status(self):
        free, used = self.status()
        assert free == self.model.free, f"free cells {free}, model {self.model.free}"
        assert used == self.model.used, f"class cells {used}, model {self.model.used}"


class IngressAgent:
    """Takes cells as an ingress port does: one spare always held."""

    def __init__(self, tb, port):
        self.tb = tb
        self.port = port
        self.spare = None
        self.chain = []
        self.aclass = PRE

    async def refill(self):
        while self.spare is None:
            got, cell = await self.tb.op(self.port, ACC_STEP, PRE)
            if got == OK:
                self.spare = cell

    async def start(self):
        await self.refill()
        self.chain = [self.spare]
        self.spare = None
        self.aclass = PRE
        await self.refill()

    async def step(self, max_tries=50):
        """Move into the spare; returns ok, deny or wait."""
        got, cell = await self.tb.op(self.port, ACC_STEP, self.aclass, max_tries=max_tries)
        if got == OK:
            prev = self.chain[-1]
            self.chain.append(self.spare)
            self.spare = cell
            # the first word of a cell carries the link to it
            await self.tb.write(self.port, self.chain[-1], 0, len(self.chain), prev)
        return got

    async def charge(self, cls):
        got, _ = await self.tb.op(self.port, ACC_CHARGE, cls, len(self.chain))
        if got == OK:
            self.aclass = cls
        return got

    async def write_chain(self, payload_seed=0, last_tier=TIER_LAST):
        """Writes both words of every cell with the links; returns the data."""
        rng = random.Random(payload_seed)
        data = {}
        for i, cell in enumerate(self.chain):
            for half in (0, 1):
                word = rng.getrandbits(256)
                # links were written when the cells were taken
                prev = None
                last = (i == len(self.chain) - 1 and half == 1)
                await self.tb.write(self.port, cell, half, word, prev,
                                    last_tier if last else TIER_NONE)
                data[(cell, half)] = word
        return data

    async def free(self):
        got, _ = await self.tb.op(self.port, ACC_FREE, self.aclass, len(self.chain),
                                  self.chain[0], self.chain[-1])
        assert got == OK
        self.chain = []
