"""Egress tests through als_timing, with testbench models of the queues, the
buffer, the commit stage's launch requests and the transmit wire."""

import collections

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import timing_model as tm

RATE = 11930464711
CLK_PS = 2778
QE_W, TTQ_W, TXB_W, CEV_W, REL_W = 32, 77, 69, 31, 15
PCF, RACE, RC, BE = 0, 1, 2, 3
RD_LATENCY = 3
MAC_START_NS = 200


def charge_ns(length, ten_g):
    """Wire time that the guard charges a frame of stored length, from the
    timing unit page (Pick order and guard): the padded length, preamble and
    FCS and, on 10G, the longest gap that the deficit count can give after
    it, at 0.8 ns a byte held with a 16-bit fraction and rounded up."""
    padded = max(length, tm.MIN_STORED)
    if not ten_g:
        return (padded + 24) * 8
    remainder = padded % 4
    gap_bound = 12 if remainder == 0 else 16 - remainder
    return ((padded + 12 + gap_bound) * 52429 + 0xFFFF) >> 16


def qe_word(head, length, tag_set=0, kind=0, tc_add=0, vlan=0, src=0, reason=0):
    return (head | length << 11 | tag_set << 22 | kind << 23 | tc_add << 24 | vlan << 25
            | src << 26 | reason << 30)


class EgressTb:
    def __init__(self, dut, icycle_len):
        self.dut = dut
        self.len = icycle_len
        self.cycle = 0
        self.now = 0
        self.queues = collections.defaultdict(collections.deque)
        self.refill = {}
        self.frames = {}
        self.next_cell = 0
        self.pending_pop = None
        self.reads = collections.deque()
        self.rr = 0
        self.tt_waiting = collections.deque()
        self.done_waiting = collections.deque()
        self.beats = collections.defaultdict(list)
        self.sent = collections.defaultdict(list)
        self.releases = []
        self.ready = lambda port: True
        self.wire_free = collections.defaultdict(int)
        self.rfilt_frames = {}
        self.events = []

    def add_frame(self, length, fill):
        data = bytes((fill + i) & 0xFF for i in range(length))
        cells = (length + 63) // 64
        head = self.next_cell
        self.next_cell += cells
        for c in range(cells):
            chunk = data[64 * c:64 * c + 64].ljust(64, b"\0")
            link = head + c + 1 if c + 1 < cells else 0
            self.frames[head + c] = (chunk, link)
        return head, data

    def queue(self, port, qtype, length, fill, **flags):
        head, data = self.add_frame(length, fill)
        self.queues[(port, qtype)].append((qe_word(head, length, **flags), data, qtype))
        return head

    async def start(self, k=0):
        dut = self.dut
        for name in ["cfg_tb_corr_valid", "cfg_tb_corr_offset", "cfg_sc_switch_req", "table_req_valid",
                     "table_req_target", "table_req_op", "table_req_addr", "table_req_wdata", "schedule_event_ready",
                     "event_done_valid", "event_done_port", "launch_request_valid", "launch_request_data", "queue_nonempty",
                     "queue_head", "rd_gnt", "rd_valid", "rd_port", "rd_resp_half", "rd_data", "rd_next",
                     "tx_queue_flush", "tx_queue_lost_valid", "tx_queue_lost_count",
                     "cfg_port_shuffle", "pcf_win_valid", "pcf_win_start",
                     "pcf_win_end", "tx_queue_ready", "pcf_win_ports", "sync_corr_valid",
                     "sync_corr_offset", "sync_rate_adj", "sync_load_valid", "sync_load_offset",
                     "sync_load_cycle", "sync_load_start"]:
            getattr(dut, name).value = 0
        dut.cfg_tb_rate.value = RATE
        dut.cfg_icycle_len.value = self.len
        dut.cfg_cluster_k.value = k
        dut.cfg_sc_tt_en.value = 1
        dut.egress_release_ready.value = 1
        dut.schedule_event_ready.value = 1
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        # the clearing sweep takes 4,096 cycles
        for _ in range(4200):
            if int(dut.init_done.value):
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError("init_done missing")

    def drive_queues(self):
        nonempty, heads = 0, 0
        for (port, qtype), q in self.queues.items():
            index = port * 4 + qtype
            if q and self.refill.get(index, 0) <= self.cycle:
                nonempty |= 1 << index
                heads |= q[0][0] << (index * QE_W)
        self.dut.queue_nonempty.value = nonempty
        self.dut.queue_head.value = heads

    async def run(self):
        dut = self.dut
        response = collections.deque([None] * RD_LATENCY)
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.now = int(dut.tb_cluster_ns.value) & tm.MASK40

            # pop taken at the last rising edge
            if self.pending_pop is not None:
                port, qtype = divmod(self.pending_pop, 4)
                entry = self.queues[(port, qtype)].popleft()
                self.popped.append((self.cycle, port, entry))
                self.refill[self.pending_pop] = self.cycle + 2
                self.pending_pop = None
            self.drive_queues()

            # buffer reads
            resp = response.popleft()
            if resp is None:
                dut.rd_valid.value = 0
            else:
                port, cell, half = resp
                chunk, link = self.frames[cell]
                dut.rd_valid.value = 1
                dut.rd_port.value = port
                dut.rd_resp_half.value = half
                dut.rd_data.value = int.from_bytes(chunk[32 * half:32 * half + 32], "little")
                dut.rd_next.value = link
            req = int(dut.rd_req.value)
            grant = None
            for i in range(11):
                port = (self.rr + 1 + i) % 11
                if req >> port & 1:
                    grant = port
                    break
            dut.rd_gnt.value = 0 if grant is None else 1 << grant
            if grant is not None:
                self.rr = grant
                cell = (int(dut.rd_cell.value) >> (11 * grant)) & 0x7FF
                half = int(dut.rd_half.value) >> grant & 1
                response.append((grant, cell, half))
            else:
                response.append(None)

            # commit stage stand-in: events become launch requests five cycles on
            if int(dut.schedule_event_valid.value):
                ev = tm.schedule_event_fields(int(dut.schedule_event_data.value))
                self.events.append((self.cycle, ev))
                qe = self.rfilt_frames[(ev["port"], ev["flow"])]
                self.tt_waiting.append((self.cycle + 5, ev, qe))
            dut.event_done_valid.value = 0
            dut.launch_request_valid.value = 0
            if self.tt_waiting and self.tt_waiting[0][0] <= self.cycle:
                _, ev, qe = self.tt_waiting[0]
                dut.launch_request_valid.value = 1
                dut.launch_request_data.value = ev["port"] | qe << 4 | ev["launch"] << 36
            dut.tx_queue_ready.value = sum(1 << p for p in range(11) if self.ready(p))

            await Timer(1, unit="ps")
            if int(dut.queue_pop_valid.value):
                self.pending_pop = int(dut.queue_pop_index.value)
            if int(dut.launch_request_valid.value) and int(dut.launch_request_ready.value):
                _, ev, _ = self.tt_waiting.popleft()
                dut.event_done_valid.value = 1
                dut.event_done_port.value = ev["port"]
            valid = int(dut.tx_queue_valid.value)
            data = int(dut.tx_queue_data.value)
            for port in range(11):
                if valid >> port & 1 and self.ready(port):
                    self.take_beat(port, (data >> (TXB_W * port)) & ((1 << TXB_W) - 1))
            if int(dut.egress_release_valid.value) and int(dut.egress_release_ready.value):
                self.releases.append(int(dut.egress_release_data.value))

    def take_beat(self, port, beat):
        data = beat & ((1 << 64) - 1)
        nb = beat >> 64 & 7
        if beat >> 67 & 1:
            self.beats[port] = [(self.cycle, self.now, data)]
            return
        self.beats[port].append(data.to_bytes(8, "little")[:nb or 8])
        if beat >> 68 & 1:
            cycle, now, header = self.beats[port][0]
            payload = b"".join(self.beats[port][1:])
            launch_en = header >> 40 & 1
            launch = header & tm.MASK40
            wire = charge_ns(len(payload), port in (8, 9))
            if launch_en:
                start = max(self.wire_free[port], launch)
            else:
                start = max(self.wire_free[port], now + MAC_START_NS)
            self.wire_free[port] = start + wire
            self.sent[port].append({"cycle": cycle, "header": header, "payload": payload,
                                    "start": start, "launch_en": launch_en, "launch": launch})

    async def load_schedule(self, sched):
        dut = self.dut
        base = {0: 0, 1: 0}
        writes = []
        for (kind, port), entries in sorted(sched.lists.items()):
            for n, (index, offset, flow, plog2) in enumerate(entries):
                writes.append((tm.sched_addr(1, kind, base[kind] + n),
                               tm.entry_word(port, flow, index, offset, plog2)))
            writes.append((tm.sched_addr(1, tm.KIND_LIST, tm.list_index(kind, port)),
                           tm.desc_word(base[kind], len(entries))))
            base[kind] += len(entries)
        for addr, word in writes:
            await FallingEdge(dut.clk)
            dut.table_req_valid.value = 1
            dut.table_req_target.value = tm.TBL_SCHED
            dut.table_req_op.value = tm.OP_WRITE
            dut.table_req_addr.value = addr
            dut.table_req_wdata.value = word
            await FallingEdge(dut.clk)
            dut.table_req_valid.value = 0
            while not int(dut.table_done.value):
                await FallingEdge(dut.clk)
            assert int(dut.table_status.value) == tm.TBL_OK
        await FallingEdge(dut.clk)
        dut.cfg_sc_switch_req.value = 1
        await FallingEdge(dut.clk)
        dut.cfg_sc_switch_req.value = 0
        # a switch takes effect at the start of cluster cycle G + 1 or G + 2
        limit = (3 * (self.len << int(dut.cfg_cluster_k.value)) * 1000) // CLK_PS
        for _ in range(limit):
            if int(dut.schedule_bank_active.value):
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError(f"bank switch not seen within {limit} cycles")


def check_frames(tb, port, expect):
    got = tb.sent[port]
    assert len(got) == len(expect), f"port {port}: {len(got)} frames, expected {len(expect)}"
    for frame, (data, header_bits) in zip(got, expect):
        assert frame["payload"] == data, f"port {port}: payload differs"
        for bit, value in header_bits.items():
            assert frame["header"] >> bit & 1 == value, f"port {port}: header bit {bit}"


@cocotb.test()
async def test_class_order(dut):
    """Frames of every class waiting together leave in the order PCF, TT, race, RC, BE,
    with their header words, and every reference comes back once."""
    tb = EgressTb(dut, 100000)
    tb.popped = []
    await tb.start()
    port = 1
    expect = []
    head_tt, data_tt = tb.add_frame(90, 7)
    tb.rfilt_frames[(port, 5)] = qe_word(head_tt, 90, tag_set=1, kind=0, src=4)
    heads = [head_tt]
    for qtype, length, fill, flags in [(BE, 300, 1, {}), (RC, 200, 2, {}),
                                       (RACE, 100, 3, {"tag_set": 1, "kind": 1}),
                                       (PCF, 60, 4, {"tc_add": 1})]:
        heads.append(tb.queue(port, qtype, length, fill, src=3, **flags))
    launch = (tb.now + 20000) & tm.MASK40
    tb.tt_waiting.append((tb.cycle, {"port": port, "launch": launch}, qe_word(head_tt, 90,
                                                                          tag_set=1, src=4)))
    await ClockCycles(dut.clk, 2000)
    order = [len(f["payload"]) for f in tb.sent[port]]
    assert order == [60, 90, 100, 200, 300], order
    check_frames(tb, port, [
        (bytes((4 + i) & 0xFF for i in range(60)), {43: 1, 40: 0, 41: 0}),
        (data_tt, {40: 1, 41: 1, 42: 0}),
        (bytes((3 + i) & 0xFF for i in range(100)), {41: 1, 42: 1, 40: 0}),
        (bytes((2 + i) & 0xFF for i in range(200)), {41: 0, 40: 0}),
        (bytes((1 + i) & 0xFF for i in range(300)), {41: 0, 40: 0}),
    ])
    assert tb.sent[port][1]["launch"] == launch
    headers = [tm.header_word(qe_word(0, 60, tc_add=1, src=3), port),
               tm.header_word(qe_word(head_tt, 90, tag_set=1, src=4), port, tt=True, launch=launch),
               tm.header_word(qe_word(0, 100, tag_set=1, kind=1, src=3), port),
               tm.header_word(qe_word(0, 200, src=3), port),
               tm.header_word(qe_word(0, 300, src=3), port)]
    for frame, want in zip(tb.sent[port], headers):
        assert frame["header"] == want, f"header {frame['header']:#x}, expected {want:#x}"
    assert sorted(r & 0x7FF for r in tb.releases) == sorted(heads)
    assert all(r >> 11 == 1 for r in tb.releases)


@cocotb.test()
async def test_guard_edge(dut):
    """Maximum-size best-effort frames keep port 0 busy while TT launches come once per
    integration cycle: every TT frame starts on the wire at its launch time, and the
    idle time before a launch stays under one maximum frame plus the start allowance."""
    tb = EgressTb(dut, 40000)
    tb.popped = []
    await tb.start()
    sched = tm.Schedule()
    sched.add(0, 0, 0, 20000, 9)
    sched.sorted()
    head, _ = tb.add_frame(60, 9)
    tb.rfilt_frames[(0, 9)] = qe_word(head, 60, tag_set=1)
    await tb.load_schedule(sched)
    for n in range(60):
        tb.queue(0, BE, 1532, n)
    await ClockCycles(dut.clk, (3 * tb.len * 1000) // CLK_PS)
    tt = [f for f in tb.sent[0] if f["launch_en"]]
    assert len(tt) >= 2, len(tt)
    for frame in tt:
        assert frame["start"] == frame["launch"], \
            f"TT frame starts at {frame['start']}, launch {frame['launch']}"
        before = [f for f in tb.sent[0] if not f["launch_en"] and f["start"] < frame["launch"]]
        last_end = max(f["start"] + tm.wire_ns(1532, False) for f in before)
        gap = frame["launch"] - last_end
        assert 0 <= gap <= tm.wire_ns(1532, False) + 1000, f"idle gap {gap} ns before launch"
        dut._log.info("launch %d, idle gap before it %d ns", frame["launch"], gap)


@cocotb.test()
async def test_waiting_launch_protected(dut):
    """A PCF that would end after a TT launch waits while the launch request is in egress,
    so the TT frame leaves first and on time; the PCF follows."""
    tb = EgressTb(dut, 40000)
    tb.popped = []
    await tb.start()
    sched = tm.Schedule()
    sched.add(0, 2, 0, 20000, 11)
    sched.sorted()
    head, data_tt = tb.add_frame(60, 11)
    tb.rfilt_frames[(2, 11)] = qe_word(head, 60, tag_set=1)
    await tb.load_schedule(sched)
    cycle_len = tb.len
    target = ((tb.now // cycle_len) + 1) * cycle_len + 20000
    while tb.now < target - 900:
        await FallingEdge(dut.clk)
    tb.queue(2, PCF, 60, 33)
    await ClockCycles(dut.clk, 2000)
    frames = tb.sent[2]
    tt = [n for n, f in enumerate(frames) if f["launch_en"] and f["launch"] == target & tm.MASK40]
    pcf = [n for n, f in enumerate(frames) if not f["launch_en"]]
    assert len(tt) == 1 and len(pcf) == 1, frames
    assert pcf[0] == tt[0] + 1, "the PCF left ahead of the waiting TT frame"
    assert frames[tt[0]]["start"] == target & tm.MASK40
    assert frames[pcf[0]]["payload"] == bytes((33 + i) & 0xFF for i in range(60))


@cocotb.test()
async def test_shared_pop(dut):
    """Best-effort frames wait on every port at once, so the ports ask for
    the one queue pop in the same cycles. Pops go round-robin, one per
    cycle, and every port still sends its own frames in order."""
    tb = EgressTb(dut, 100000)
    tb.popped = []
    await tb.start()
    expect = {}
    for port in range(10):
        expect[port] = []
        for n in range(3):
            length = 60 + 8 * port + n
            tb.queue(port, BE, length, 16 * port + n)
            expect[port].append(bytes((16 * port + n + i) & 0xFF for i in range(length)))
    await ClockCycles(dut.clk, 3000)
    for port in range(10):
        check_frames(tb, port, [(data, {}) for data in expect[port]])
    first = sorted(tb.popped[:10])
    cycles = [cycle for cycle, _, _ in first]
    assert len(set(cycles)) == 10, f"more than one pop in a cycle: {cycles}"
    order = [port for _, port, _ in first]
    start = order.index(min(order))
    assert order[start:] + order[:start] == list(range(10)), \
        f"first pops not in round-robin order: {order}"
    assert len(tb.releases) == 30 and all(r >> 11 == 1 for r in tb.releases)
