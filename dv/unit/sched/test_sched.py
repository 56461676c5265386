"""Schedule engine and time base tests through als_timing, with expected
events from the schedule model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import timing_model as tm

RATE = 11930464711  # 2.7777... ns per core cycle
CLK_PS = 2778


class SchedTb:
    def __init__(self, dut, icycle_len, k):
        self.dut = dut
        self.len = icycle_len
        self.k = k
        self.lead = tm.lead_ns(RATE)
        self.cycle = 0
        self.cluster = []
        self.local = []
        self.offset = []
        self.events = []
        self.done_queue = []
        self.done_delay = lambda ev: 6
        self.schedule_event_ready_fn = lambda cycle: True

    async def start(self, wait_init=True):
        dut = self.dut
        for name in ["cfg_tb_corr_valid", "cfg_sc_switch_req", "cfg_sc_tt_en", "table_req_valid",
                     "table_req_target", "table_req_op", "table_req_addr", "table_req_wdata",
                     "schedule_event_ready", "event_done_valid", "event_done_port", "launch_request_valid", "launch_request_data",
                     "queue_nonempty", "queue_head", "rd_gnt", "rd_valid", "rd_port", "rd_resp_half",
                     "rd_data", "rd_next", "egress_release_ready", "tx_queue_ready", "tx_queue_flush",
                     "tx_queue_lost_valid", "tx_queue_lost_count",
                     "cfg_port_shuffle", "pcf_win_valid", "pcf_win_start", "pcf_win_end",
                     "cfg_tb_corr_offset", "pcf_win_ports", "sync_corr_valid",
                     "sync_corr_offset", "sync_rate_adj", "sync_load_valid", "sync_load_offset",
                     "sync_load_cycle", "sync_load_start"]:
            getattr(dut, name).value = 0
        dut.cfg_tb_rate.value = RATE
        dut.cfg_icycle_len.value = self.len
        dut.cfg_cluster_k.value = self.k
        dut.cfg_sc_tt_en.value = 1
        dut.egress_release_ready.value = 1
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        # the clearing sweep takes 4,096 cycles
        for _ in range(4200):
            if not wait_init or int(dut.init_done.value):
                break
            await RisingEdge(dut.clk)
        else:
            raise AssertionError("init_done missing")

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.cluster.append(int(dut.tb_cluster_ns.value))
            self.local.append(int(dut.tb_local.value))
            self.offset.append(int(dut.tb_offset.value))
            ready = 1 if self.schedule_event_ready_fn(self.cycle) else 0
            dut.schedule_event_ready.value = ready
            if ready and int(dut.schedule_event_valid.value):
                ev = tm.schedule_event_fields(int(dut.schedule_event_data.value))
                self.events.append((self.cycle, ev))
                self.done_queue.append((self.cycle + self.done_delay(ev), ev["port"]))
                self.done_queue.sort()
            done_port = None
            if self.done_queue and self.done_queue[0][0] <= self.cycle:
                done_port = self.done_queue.pop(0)[1]
            dut.event_done_valid.value = 1 if done_port is not None else 0
            dut.event_done_port.value = done_port or 0

    async def table(self, op, addr, wdata=0, expect=tm.TBL_OK):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.table_req_valid.value = 1
        dut.table_req_target.value = tm.TBL_SCHED
        dut.table_req_op.value = op
        dut.table_req_addr.value = addr
        dut.table_req_wdata.value = wdata
        await FallingEdge(dut.clk)
        dut.table_req_valid.value = 0
        for _ in range(40):
            if int(dut.table_done.value):
                status = int(dut.table_status.value)
                assert status == expect, f"table op {op} addr {addr:#x}: status {status}"
                return int(dut.table_rdata.value)
            await FallingEdge(dut.clk)
        raise AssertionError("table_done missing")

    async def wait_for(self, signal, value, cycles, what):
        """Cycle watchdog: wait at most `cycles` core cycles for a signal value."""
        for _ in range(cycles):
            if int(signal.value) == value:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{what} not seen within {cycles} cycles")

    def switch_limit(self):
        # a switch takes effect at the start of cluster cycle G + 1 or G + 2
        return (3 * (self.len << self.k) * 1000) // CLK_PS

    async def load(self, bank, sched):
        base = {0: 0, 1: 0}
        for (kind, port), entries in sorted(sched.lists.items()):
            for n, (index, offset, flow, plog2) in enumerate(entries):
                word = tm.entry_word(port, flow, index, offset, plog2)
                await self.table(tm.OP_WRITE, tm.sched_addr(bank, kind, base[kind] + n), word)
            await self.table(tm.OP_WRITE, tm.sched_addr(bank, tm.KIND_LIST, tm.list_index(kind, port)),
                             tm.desc_word(base[kind], len(entries)))
            base[kind] += len(entries)

    async def switch(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.cfg_sc_switch_req.value = 1
        await FallingEdge(dut.clk)
        dut.cfg_sc_switch_req.value = 0
        await FallingEdge(dut.clk)
        assert int(dut.schedule_switch_pending.value) == 1
        # the decided boundary; schedule_bank_switch_cycle shows it once it is reached
        return int(dut.u_sched.switch_cycle_pending.value)

    def lookahead_cluster_cycle(self, cycle_index):
        return (self.cluster[cycle_index] + self.lead) // (self.len << self.k)

    def first_cycle_at(self, t):
        # first cycle at which cluster time had reached t; a backward step makes
        # cluster time repeat, so search the running maximum
        if len(getattr(self, "_peak", [])) != len(self.cluster):
            self._peak, top = [], 0
            for value in self.cluster:
                top = max(top, value)
                self._peak.append(top)
        lo, hi = 0, len(self.cluster)
        while lo < hi:
            mid = (lo + hi) // 2
            if self._peak[mid] >= t:
                hi = mid
            else:
                lo = mid + 1
        return lo

    def check(self, expected, t_from, t_to):
        """Every expected event with trigger point in [t_from, t_to] appears once and in
        time; no other event appears in that span."""
        want = {}
        for ev in expected:
            trig = ev["launch"] - self.lead
            if t_from <= trig <= t_to:
                key = (ev["port"], ev["kind"], ev["flow"], ev["launch"] & tm.MASK40)
                assert key not in want
                want[key] = ev
        seen = {}
        c_from = self.first_cycle_at(t_from)
        c_to = self.first_cycle_at(t_to) + tm.ISSUE_MAX_CYCLES
        for cycle, ev in self.events:
            key = (ev["port"], ev["kind"], ev["flow"], ev["launch"])
            if key in want:
                assert key not in seen, f"event issued twice: {key}"
                seen[key] = (cycle, ev)
            elif c_from + tm.ISSUE_MAX_CYCLES <= cycle <= c_to - tm.ISSUE_MAX_CYCLES:
                raise AssertionError(f"unexpected event {ev} at cycle {cycle}")
        missing = [k for k in want if k not in seen]
        assert not missing, f"{len(missing)} events missing, first {missing[:3]}"
        for key, (cycle, ev) in seen.items():
            exp = want[key]
            assert ev["cycle"] == exp["cycle"], f"{key}: cycle {ev['cycle']} != {exp['cycle']}"
            due = self.first_cycle_at(exp["launch"] - self.lead)
            assert due <= cycle <= due + tm.ISSUE_MAX_CYCLES, \
                f"{key}: issued at {cycle}, due at {due}"
        return len(seen)


def basic_schedule(flow_base=0):
    s = tm.Schedule()
    s.add(0, 0, 0, 1000, flow_base + 1)
    s.add(0, 0, 0, 15000, flow_base + 2)
    s.add(0, 0, 1, 500, flow_base + 3, plog2=1)
    s.add(1, 0, 0, 5000, flow_base + 4)
    for j in range(30):
        s.add(0, 8, 1, 2000 + 70 * j, flow_base + 100 + j)
    s.add(0, 10, 1, 9000, flow_base + 200)
    s.add(1, 3, 1, 19900, flow_base + 300)
    return s.sorted()


async def bring_up(tb, sched):
    await tb.start()
    await tb.load(1, sched)
    switch_cycle = await tb.switch()
    g = tb.lookahead_cluster_cycle(len(tb.cluster) - 1)
    assert switch_cycle == (g + 1) << tb.k, f"switch at {switch_cycle}, lookahead cycle {g}"
    await tb.wait_for(tb.dut.schedule_bank_active, 1, tb.switch_limit(), "bank switch")
    published = int(tb.dut.schedule_bank_switch_cycle.value)
    assert published == switch_cycle, f"published switch cycle {published}, decided {switch_cycle}"
    return switch_cycle >> tb.k


@cocotb.test()
async def test_events_and_10g_back_to_back(dut):
    """Events of one bank over three cluster cycles, with 30 back-to-back minimum frames
    on a 10G port, checked against the model."""
    tb = SchedTb(dut, 20000, 1)
    sched = basic_schedule()
    first_cc = await bring_up(tb, sched)
    cc_len = tb.len << tb.k
    await ClockCycles(dut.clk, (3 * cc_len * 1000) // CLK_PS)
    expected = []
    for cc in range(first_cc, first_cc + 4):
        expected += sched.events(cc, tb.k, tb.len)
    n = tb.check(expected, first_cc * cc_len, tb.cluster[-1] - 1000)
    assert n >= 100
    gaps = [b[0] - a[0] for a, b in zip(tb.events, tb.events[1:])
            if a[1]["port"] == 8 and b[1]["port"] == 8]
    dut._log.info("events %d, smallest gap on port 8: %d cycles", n, min(gaps))


@cocotb.test()
async def test_bank_switch_pending(dut):
    """A switch decided mid cycle takes effect two cluster cycles on, because port 0 has
    already prefetched the next one; an event latched before the boundary stays pending
    across it; the new bank's entries appear from the boundary on."""
    tb = SchedTb(dut, 20000, 1)
    old = basic_schedule()
    new = tm.Schedule()
    new.add(0, 3, 0, 50, 700)
    new.add(0, 0, 0, 3000, 701)
    new.add(1, 0, 1, 7000, 702)
    new.sorted()
    tb.done_delay = lambda ev: 300 if ev["port"] == 3 else 6
    first_cc = await bring_up(tb, old)
    cc_len = tb.len << tb.k

    # writes to the active bank are refused
    await tb.table(tm.OP_WRITE, tm.sched_addr(1, 0, 0), 0, expect=tm.TBL_ERROR)
    await tb.load(0, new)
    await tb.table(tm.OP_READ, tm.sched_addr(0, tm.KIND_LIST, tm.list_index(1, 0)))

    # request at 10,000 ns into integration cycle 1 of the next cluster cycle
    target = (first_cc + 1) * cc_len + tb.len + 10000
    while tb.cluster[-1] < target:
        await FallingEdge(dut.clk)
    switch_cycle = await tb.switch()
    g = tb.lookahead_cluster_cycle(len(tb.cluster) - 1)
    assert switch_cycle == (g + 2) << tb.k, f"switch at {switch_cycle}, lookahead cycle {g}"
    await tb.table(tm.OP_WRITE, tm.sched_addr(0, 0, 0), 0, expect=tm.TBL_ERROR)
    s_cc = switch_cycle >> tb.k

    # port 3's release at 19,900 ns of the last old cycle stays pending across the boundary
    boundary = s_cc * cc_len
    while tb.cluster[-1] < boundary + 200:
        await FallingEdge(dut.clk)
    assert int(dut.u_sched.protected_valid.value) >> 3 & 1, "pending launch of port 3 lost"
    prot3 = (int(dut.u_sched.protected_time.value) >> (3 * 40)) & tm.MASK40
    assert prot3 == boundary - 100, f"protected launch {prot3}, expected {boundary - 100}"
    await ClockCycles(dut.clk, (2 * cc_len * 1000) // CLK_PS)
    assert int(dut.schedule_bank_active.value) == 0

    expected = []
    for cc in range(first_cc, s_cc):
        expected += old.events(cc, tb.k, tb.len)
    for cc in range(s_cc, s_cc + 3):
        expected += new.events(cc, tb.k, tb.len)
    tb.check(expected, first_cc * cc_len, tb.cluster[-1] - 1000)


@cocotb.test()
async def test_full_banks(dut):
    """Bank 1 holds 2,048 dispatch and 1,024 release entries spread over all ports;
    every one is issued once per cluster cycle, in time."""
    tb = SchedTb(dut, 40000, 0)
    sched = tm.Schedule()
    total = {0: 2048, 1: 1024}
    slots = []
    for j in range(280):
        for port in range(11):
            slots.append((port, 1000 + 70 * j + 3 * port))
    random.Random(5).shuffle(slots)
    kinds = [0] * 2048 + [1] * 1024
    for (port, offset), kind in zip(slots, kinds):
        sched.add(kind, port, 0, offset, (port * 64 + offset) & 0x3FF)
    sched.sorted()
    assert sum(len(v) for (k, _), v in sched.lists.items() if k == 0) == total[0]
    first_cc = await bring_up(tb, sched)
    cc_len = tb.len
    await ClockCycles(dut.clk, (2 * cc_len * 1000) // CLK_PS)
    expected = []
    for cc in range(first_cc, first_cc + 3):
        expected += sched.events(cc, tb.k, tb.len)
    n = tb.check(expected, first_cc * cc_len, tb.cluster[-1] - 1000)
    assert n >= 3072, n


@cocotb.test()
async def test_offset_step(dut):
    """A forward and a backward step during operation: the offset changes once, at the
    correction point in local time, the samples announce it, and no event fires twice or
    goes missing."""
    tb = SchedTb(dut, 20000, 1)
    sched = basic_schedule()
    first_cc = await bring_up(tb, sched)
    cc_len = tb.len << tb.k
    for step in (3000, -3000):
        step_q16 = (step << 16) & tm.MASK64
        pulses = 0
        while pulses == 0:
            await FallingEdge(dut.clk)
            pulses = int(dut.tb_cycle_pulse.value)
        await ClockCycles(dut.clk, 50)
        await FallingEdge(dut.clk)
        dut.cfg_tb_corr_offset.value = step_q16
        dut.cfg_tb_corr_valid.value = 1
        await FallingEdge(dut.clk)
        dut.cfg_tb_corr_valid.value = 0
        off_before = tb.offset[-1]
        while True:
            await FallingEdge(dut.clk)
            if int(dut.tb_cycle_pulse.value):
                break
        start_ns = int(dut.tb_cycle_start.value) >> 16
        eff = tm.correction_point_local(start_ns, tb.len, off_before)
        await ClockCycles(dut.clk, 300)
        await FallingEdge(dut.clk)
        assert int(dut.tb_sample_offset_eff.value) == eff
        assert int(dut.tb_sample_offset_next.value) == (off_before + step_q16) & tm.MASK64
        mark = len(tb.offset)
        await ClockCycles(dut.clk, (tb.len * 1000) // CLK_PS)
        changes = [i for i in range(mark, len(tb.offset)) if tb.offset[i] != tb.offset[i - 1]]
        assert len(changes) == 1, f"offset changed {len(changes)} times"
        c = changes[0]
        assert tb.offset[c] == (off_before + step_q16) & tm.MASK64
        assert tb.local[c] >= eff > tb.local[c - 1], "step not at the correction point"
    await ClockCycles(dut.clk, (cc_len * 1000) // CLK_PS)
    expected = []
    for cc in range(first_cc, first_cc + 8):
        expected += sched.events(cc, tb.k, tb.len)
    tb.check(expected, first_cc * cc_len, tb.cluster[-1] - 1000)
