"""Schedule engine and time base cases through als_timing: TT dispatch disabled,
event backpressure, table range and error answers, local time across an
offset step, and the integration cycle number across large steps. Expected
values come from the schedule model."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import timing_model as tm
from test_sched import CLK_PS, RATE, SchedTb, basic_schedule

MASK64 = tm.MASK64


def record_cycles(dut):
    """Cluster time, cycle number, cycle start and cycle pulse, sampled at
    every falling clock edge from now on."""
    trace = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            trace.append((int(dut.tb_cluster_ns.value), int(dut.tb_cycle_num.value),
                          int(dut.tb_cycle_start.value), int(dut.tb_cycle_pulse.value)))

    cocotb.start_soon(watch())
    return trace


async def wait_cluster(tb, t):
    while not tb.cluster or tb.cluster[-1] < t:
        await FallingEdge(tb.dut.clk)


async def request(tb, op, addr, wdata=0, target=tm.TBL_SCHED, wait=40):
    """One table command; returns (status, rdata, cycles to table_done) or None."""
    dut = tb.dut
    await FallingEdge(dut.clk)
    dut.table_req_valid.value = 1
    dut.table_req_target.value = target
    dut.table_req_op.value = op
    dut.table_req_addr.value = addr
    dut.table_req_wdata.value = wdata
    await FallingEdge(dut.clk)
    dut.table_req_valid.value = 0
    for n in range(1, wait + 1):
        if int(dut.table_done.value):
            return int(dut.table_status.value), int(dut.table_rdata.value), n
        await FallingEdge(dut.clk)
    return None


@cocotb.test()
async def test_tt_disabled(dut):
    """With cfg_sc_tt_en low the lists pass over due heads without events and no
    protected launch is shown; after the bit rises, exactly the entries whose
    trigger point lies after the rise are issued, each in time."""
    tb = SchedTb(dut, 20000, 1)
    sched = basic_schedule()
    await tb.start()
    dut.cfg_sc_tt_en.value = 0
    await tb.load(1, sched)
    await tb.switch()
    await tb.wait_for(dut.schedule_bank_active, 1, tb.switch_limit(), "bank switch")
    cc_len = tb.len << tb.k
    start_cc = tb.cluster[-1] // cc_len + 1

    # a cluster cycle and a half with dispatch disabled
    rise = (start_cc + 1) * cc_len + 10000
    while tb.cluster[-1] < rise:
        await FallingEdge(dut.clk)
        assert int(dut.u_sched.protected_valid.value) == 0, "protected launch while TT is disabled"
    assert not tb.events, f"events while TT is disabled: {tb.events[:3]}"
    dut.cfg_sc_tt_en.value = 1
    rise = tb.cluster[-1]
    await ClockCycles(dut.clk, (2 * cc_len * 1000) // CLK_PS)

    expected = []
    for cc in range(start_cc, start_cc + 5):
        expected += [ev for ev in sched.events(cc, tb.k, tb.len) if ev["launch"] - tb.lead > rise]
    for _, ev in tb.events:
        trig = ev["launch"] - tb.lead
        assert trig > rise - 10, f"entry passed over while disabled was issued: {ev}"
    n = tb.check(expected, rise, tb.cluster[-1] - 1000)
    assert n >= 60, n
    dut._log.info("%d events after the rise, none before", n)


@cocotb.test()
async def test_event_backpressure(dut):
    """schedule_event_ready low half of the time and then for a long stall across port 8's
    burst: every event leaves once, never before it is due, each port's events
    in launch order, and the bound holds again once schedule_event_ready stays high."""
    tb = SchedTb(dut, 20000, 1)
    sched = basic_schedule()
    rng = random.Random(11)
    stall = [0, 0]
    tb.schedule_event_ready_fn = lambda cycle: (rng.random() < 0.5 if cycle < stall[0] else
                                     not (stall[0] <= cycle < stall[1]))
    stall[0] = 1 << 40
    await tb.start()
    await tb.load(1, sched)
    await tb.switch()
    await tb.wait_for(dut.schedule_bank_active, 1, tb.switch_limit(), "bank switch")
    cc_len = tb.len << tb.k
    first_cc = tb.cluster[-1] // cc_len + 1
    await wait_cluster(tb, first_cc * cc_len)

    # random readiness for one cluster cycle, then a stall over the port 8 burst
    burst = (first_cc + 1) * cc_len + tb.len + 1500
    await wait_cluster(tb, burst)
    stall[0] = tb.cycle
    stall[1] = tb.cycle + 3000
    await ClockCycles(dut.clk, 3000)
    stall_end = tb.cluster[-1]
    await ClockCycles(dut.clk, (2 * cc_len * 1000) // CLK_PS)

    expected = {}
    for cc in range(first_cc, first_cc + 5):
        for ev in sched.events(cc, tb.k, tb.len):
            if first_cc * cc_len <= ev["launch"] - tb.lead <= tb.cluster[-1] - 2000:
                expected[(ev["port"], ev["kind"], ev["flow"], ev["launch"] & tm.MASK40)] = ev
    seen = {}
    last_launch = {}
    for cycle, ev in tb.events:
        key = (ev["port"], ev["kind"], ev["flow"], ev["launch"])
        assert key not in seen, f"event issued twice: {key}"
        seen[key] = cycle
        assert ev["launch"] >= last_launch.get(ev["port"], 0), f"port order broken at {ev}"
        last_launch[ev["port"]] = ev["launch"]
        if key in expected:
            assert ev["cycle"] == expected[key]["cycle"]
            due = tb.first_cycle_at(ev["launch"] - tb.lead)
            assert cycle >= due, f"{key} issued before it was due"
            if ev["launch"] - tb.lead > stall_end + 2000:
                assert cycle <= due + tm.ISSUE_MAX_CYCLES, f"{key} late after the stall"
    missing = [k for k in expected if k not in seen]
    assert not missing, f"{len(missing)} events missing, first {missing[:3]}"
    held = sum(1 for k, c in seen.items() if stall[0] <= c - 1 <= stall[1] + 200 and k[0] == 8)
    dut._log.info("%d events checked, %d of port 8 released after the stall", len(expected), held)


@cocotb.test()
async def test_table_answers(dut):
    """Range, bank, pending-switch and region checks of the schedule table,
    read-back, ignored targets, and a command during the clearing sweep."""
    tb = SchedTb(dut, 20000, 1)
    await tb.start(wait_init=False)
    await ClockCycles(dut.clk, 20)
    assert not int(dut.init_done.value)
    got = await request(tb, tm.OP_READ, tm.sched_addr(1, tm.KIND_DISPATCH, 5), wait=5000)
    assert got is not None and got[0] == tm.TBL_OK and got[1] == 0, got
    assert int(dut.init_done.value), "command answered before the sweep ended"

    worst = 0

    async def expect(op, addr, wdata=0, active=0, pending=False):
        nonlocal worst
        want = tm.table_status(op, addr, wdata, active, pending)
        got = await request(tb, op, addr, wdata)
        assert got is not None, f"no answer to op {op} addr {addr:#x}"
        assert got[0] == want, f"op {op} addr {addr:#x} data {wdata:#x}: {got[0]} != {want}"
        worst = max(worst, got[2])
        return got[1]

    entry = tm.entry_word(3, 517, 5, 12345, plog2=2)
    cases = [
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_DISPATCH, 2047), entry),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_DISPATCH, 2048), entry),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_RELEASE, 1023), entry ^ 1),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_RELEASE, 1024), entry),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(1, 10)), tm.desc_word(1000, 24)),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(1, 9)), tm.desc_word(1000, 25)),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(0, 2)), tm.desc_word(2000, 48)),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(0, 3)), tm.desc_word(2000, 49)),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(0, 11)), tm.desc_word(0, 1)),
        (tm.OP_WRITE, tm.sched_addr(1, tm.KIND_LIST, 0x20), tm.desc_word(0, 1)),
        (tm.OP_READ, tm.sched_addr(1, 3, 0), 0),
        (tm.OP_READ, tm.sched_addr(0, tm.KIND_DISPATCH, 0) | 1 << 15, 0),
        (tm.OP_WRITE, tm.sched_addr(0, tm.KIND_DISPATCH, 7), entry),
        (tm.OP_READ, tm.sched_addr(0, tm.KIND_DISPATCH, 7), 0),
        (2, tm.sched_addr(1, tm.KIND_DISPATCH, 7), entry),
        (7, tm.sched_addr(1, tm.KIND_DISPATCH, 7), entry),
    ]
    for op, addr, wdata in cases:
        await expect(op, addr, wdata)

    # read-back, with the bits above each format read as zero
    assert await expect(tm.OP_READ, tm.sched_addr(1, tm.KIND_DISPATCH, 2047)) == entry
    assert await expect(tm.OP_READ, tm.sched_addr(1, tm.KIND_RELEASE, 1023)) == entry ^ 1
    desc = await expect(tm.OP_READ, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(1, 10)))
    assert desc == tm.desc_word(1000, 24), hex(desc)
    desc = await expect(tm.OP_READ, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(1, 9)))
    assert desc == 0, "a refused descriptor write changed the descriptor"
    await expect(tm.OP_WRITE, tm.sched_addr(1, tm.KIND_DISPATCH, 4), entry | 0xFF << 60)
    assert await expect(tm.OP_READ, tm.sched_addr(1, tm.KIND_DISPATCH, 4)) == entry

    # other targets are not answered
    assert await request(tb, tm.OP_READ, 0, target=1, wait=40) is None

    # every write is refused while a switch is pending, reads still answer
    for kind, port in ((1, 10), (0, 2)):
        await expect(tm.OP_WRITE, tm.sched_addr(1, tm.KIND_LIST, tm.list_index(kind, port)), 0)
    await tb.switch()
    for bank in (0, 1):
        await expect(tm.OP_WRITE, tm.sched_addr(bank, tm.KIND_DISPATCH, 9), entry, pending=True)
        await expect(tm.OP_WRITE, tm.sched_addr(bank, tm.KIND_LIST, 1), tm.desc_word(0, 1),
                     pending=True)
    await expect(tm.OP_READ, tm.sched_addr(1, tm.KIND_DISPATCH, 9), pending=True)
    await tb.wait_for(dut.schedule_switch_pending, 0, tb.switch_limit(), "bank switch")
    await ClockCycles(dut.clk, 200)
    await expect(tm.OP_WRITE, tm.sched_addr(1, tm.KIND_DISPATCH, 9), entry, active=1)
    await expect(tm.OP_WRITE, tm.sched_addr(0, tm.KIND_DISPATCH, 9), entry, active=1)
    assert worst <= 16, f"table_done after {worst} cycles"
    dut._log.info("slowest answer %d cycles", worst)


@cocotb.test()
async def test_local_time_across_step(dut):
    """At the minimum integration cycle, forward and backward steps change only the
    offset: local time advances by the rate in every cycle, cluster time equals
    local time plus the offset in every cycle, and the samples announce the new
    offset and its effective local time at least 21 samples before it applies."""
    tb = SchedTb(dut, 4096, 0)
    await tb.start()
    steps = {}
    samples = []

    async def watch():
        last = int(dut.tb_sample_toggle.value)
        while True:
            await FallingEdge(dut.clk)
            cluster = int(dut.tb_cluster.value)
            local = int(dut.tb_local.value)
            offset = int(dut.tb_offset.value)
            assert cluster == (local + offset) & MASK64, "cluster, local and offset disagree"
            toggle = int(dut.tb_sample_toggle.value)
            if toggle != last:
                samples.append((local, int(dut.tb_sample_offset_next.value),
                                int(dut.tb_sample_offset_eff.value)))
                last = toggle

    cocotb.start_soon(watch())
    for step in (700, -900):
        step_q16 = (step << 16) & MASK64
        while not int(dut.tb_cycle_pulse.value):
            await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, 100)
        await FallingEdge(dut.clk)
        dut.cfg_tb_corr_offset.value = step_q16
        dut.cfg_tb_corr_valid.value = 1
        await FallingEdge(dut.clk)
        dut.cfg_tb_corr_valid.value = 0
        off_before = tb.offset[-1]
        while not int(dut.tb_cycle_pulse.value):
            await FallingEdge(dut.clk)
        start_ns = int(dut.tb_cycle_start.value) >> 16
        eff = tm.correction_point_local(start_ns, tb.len, off_before)
        steps[step] = (eff, (off_before + step_q16) & MASK64)
        await ClockCycles(dut.clk, (tb.len * 1000) // CLK_PS + 100)

    allowed = tm.local_step_q16(RATE)
    for a, b in zip(tb.local, tb.local[1:]):
        assert b - a in allowed or a == 0, f"local time moved by {b - a}"
    for step, (eff, new_offset) in steps.items():
        c = next(i for i, v in enumerate(tb.local) if v >= eff)
        assert tb.offset[c] == new_offset and tb.offset[c - 1] != new_offset
        ahead = [s for s in samples if s[0] < eff and s[1] == new_offset and s[2] == eff]
        assert len(ahead) >= 21, f"step {step}: announced in {len(ahead)} samples before it applied"
        dut._log.info("step %d ns announced %d samples ahead", step, len(ahead))


@cocotb.test()
async def test_cycle_tracking(dut):
    """At the minimum integration cycle with TT disabled, a forward step of three
    cycles and more and a backward step of more than one: outside the 64 core
    cycles after each step tb_cycle_num is floor(T / L) of cluster time with one
    fixed latency, every move comes with tb_cycle_pulse, and tb_cycle_start is
    always the start of cycle tb_cycle_num with a zero fraction."""
    tb = SchedTb(dut, 4096, 0)
    await tb.start(wait_init=False)
    dut.cfg_sc_tt_en.value = 0
    cycle_cycles = (tb.len * 1000) // CLK_PS
    trace = record_cycles(dut)
    for step in (3 * tb.len + 1000, -(tb.len + 1000)):
        await tb.wait_for(dut.tb_cycle_pulse, 1, cycle_cycles + 50, "cycle pulse")
        await ClockCycles(dut.clk, 100)
        await FallingEdge(dut.clk)
        dut.cfg_tb_corr_offset.value = (step << 16) & MASK64
        dut.cfg_tb_corr_valid.value = 1
        await FallingEdge(dut.clk)
        dut.cfg_tb_corr_valid.value = 0
        await ClockCycles(dut.clk, 2 * cycle_cycles)
    await ClockCycles(dut.clk, 2 * cycle_cycles)

    moves = []
    for n, (cluster, number, start, pulse) in enumerate(trace):
        assert start == (number * tb.len) << 16, \
            f"sample {n}: cycle {number} starts at {start:#x}, expected {(number * tb.len) << 16:#x}"
        if n and number != trace[n - 1][1]:
            assert pulse, f"sample {n}: cycle number moved without a pulse"
            moves.append(number - trace[n - 1][1])

    # floor(T / L) on the same cluster time, allowing a fixed pipeline latency,
    # except in the 64 core cycles after each step
    jumps = [n for n in range(1, len(trace)) if abs(trace[n][0] - trace[n - 1][0]) > tb.len]
    assert len(jumps) == 2, f"{len(jumps)} steps seen"
    model = [t[0] // tb.len for t in trace]
    numbers = [t[1] for t in trace]
    kept = [n for n in range(4, len(trace)) if not any(j <= n < j + 64 for j in jumps)]
    lags = [d for d in range(4) if all(numbers[n] == model[n - d] for n in kept)]
    if not lags:
        first = next(n for n in kept if numbers[n] != model[n - 1])
        raise AssertionError(f"sample {first}: cycle {numbers[first]}, model {model[first - 1]} "
                             f"one cycle earlier at cluster time {trace[first - 1][0]} ns")

    # both steps really happened: a jump ahead, one back, and time behind the cycle start
    assert any(m > 1 for m in moves) and any(m < 0 for m in moves), moves
    assert any(t[0] < t[2] >> 16 for t in trace), "cluster time never went back"
    assert numbers[-1] == model[-1 - lags[0]] and numbers[-1] >= 8, numbers[-1]
    dut._log.info("%d cycles tracked, latency %d core cycle(s)", numbers[-1], lags[0])


@cocotb.test()
async def test_step_past_four_seconds(dut):
    """A forward step of 5 s with TT disabled, longer than a 32-bit position
    in the integration cycle can hold: the offset moves by exactly the step,
    and within 64 core cycles the cycle number is floor(T / L) of cluster
    time, with every cycle start at its number times the cycle length."""
    tb = SchedTb(dut, 4096, 0)
    await tb.start(wait_init=False)
    dut.cfg_sc_tt_en.value = 0
    cycle_cycles = (tb.len * 1000) // CLK_PS
    step = 5_000_000_000
    trace = record_cycles(dut)
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle_cycles + 50, "cycle pulse")
    await ClockCycles(dut.clk, 100)
    await FallingEdge(dut.clk)
    off_before = tb.offset[-1]
    dut.cfg_tb_corr_offset.value = step << 16
    dut.cfg_tb_corr_valid.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_valid.value = 0
    await ClockCycles(dut.clk, 3 * cycle_cycles)

    assert (off_before + (step << 16)) & MASK64 in tb.offset, "step never applied"
    jump = next(n for n in range(1, len(trace)) if trace[n][0] - trace[n - 1][0] > step // 2)
    after = trace[jump + 8:]
    assert len(after) > 1000, "too few samples after the step"
    for n, (cluster, number, start, pulse) in enumerate(trace):
        assert start == (number * tb.len) << 16, \
            f"sample {n}: cycle {number} starts at {start:#x}, expected {(number * tb.len) << 16:#x}"
    for n in range(jump + 64, len(trace)):
        due = (trace[n - 1][0] // tb.len, trace[n][0] // tb.len)
        assert due[0] <= trace[n][1] <= due[1], \
            f"sample {n}: cycle {trace[n][1]} at cluster time {trace[n][0]} ns, due {due[1]}"
    assert trace[-1][1] * tb.len > step, "the cycle did not follow the step"


class StepTb(SchedTb):
    """Steps from both sources, with a log of refusals; expected offsets come from
    the correction-point rule of the time base model."""

    def __init__(self, dut, icycle_len):
        super().__init__(dut, icycle_len, 0)
        self.refusals = []
        self.expected = []

    async def start(self, wait_init=True):
        await super().start(wait_init)
        cocotb.start_soon(self.watch_refusals())

    async def watch_refusals(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.tb_corr_refused_valid.value):
                self.refusals.append((self.cycle, int(dut.tb_corr_refused_source.value)))

    async def next_cycle(self):
        """Waits for tb_cycle_pulse; returns the new cycle's start in ns."""
        await self.wait_for(self.dut.tb_cycle_pulse, 1, (self.len * 1000) // CLK_PS + 50,
                            "cycle pulse")
        start_ns = int(self.dut.tb_cycle_start.value) >> 16
        await FallingEdge(self.dut.clk)
        return start_ns

    async def request(self, register_ns=None, sync_ns=None):
        """Steps on the register and the synchronization inputs in one cycle."""
        await self.requests([(register_ns, sync_ns)])

    async def requests(self, steps):
        """(register, synchronization) steps in consecutive cycles, None for none."""
        dut = self.dut
        await FallingEdge(dut.clk)
        for register_ns, sync_ns in steps:
            dut.cfg_tb_corr_valid.value = 0 if register_ns is None else 1
            dut.cfg_tb_corr_offset.value = to_q16(register_ns or 0)
            dut.sync_corr_valid.value = 0 if sync_ns is None else 1
            dut.sync_corr_offset.value = to_q16(sync_ns or 0)
            await FallingEdge(dut.clk)
        dut.cfg_tb_corr_valid.value = 0
        dut.sync_corr_valid.value = 0

    def expect(self, start_ns, step_q16):
        """The offset in force now moves by step_q16 at this cycle's correction point."""
        before = self.offset[-1]
        eff = tm.correction_point_local(start_ns, self.len, before)
        self.expected.append((eff, (before + step_q16) & MASK64))

    def check_changes(self):
        changes = [i for i in range(1, len(self.offset)) if self.offset[i] != self.offset[i - 1]]
        got = [(self.local[i], self.offset[i], self.local[i - 1]) for i in changes]
        assert len(got) == len(self.expected), \
            f"{len(got)} offset changes, expected {len(self.expected)}: {got}"
        for (local, offset, local_before), (eff, want) in zip(got, self.expected):
            assert offset == want, f"offset {offset:#x}, expected {want:#x}"
            assert local >= eff > local_before, f"step at local {local:#x}, eff {eff:#x}"


def to_q16(ns):
    return (round(ns * 65536)) & MASK64


@cocotb.test()
async def test_sync_step_quarter(dut):
    """A synchronization step in the first quarter of a cycle is applied at that
    cycle's correction point, one after the quarter at the next cycle's, and a
    register step waiting for a cycle adds up with a synchronization step of its
    first quarter into one change."""
    tb = StepTb(dut, 4096)
    await tb.start()
    cycle_cycles = (tb.len * 1000) // CLK_PS

    # first quarter (1,024 ns): 100 cycles in
    start = await tb.next_cycle()
    await ClockCycles(dut.clk, 100)
    await tb.request(sync_ns=300)
    tb.expect(start, to_q16(300))

    # after the quarter: 500 cycles in, applied in the next cycle
    start = await tb.next_cycle()
    await ClockCycles(dut.clk, 500)
    await tb.request(sync_ns=-200)
    start = await tb.next_cycle()
    tb.expect(start, to_q16(-200))

    # a register step waits for the next cycle and meets a synchronization step there
    await ClockCycles(dut.clk, cycle_cycles // 2)
    await tb.next_cycle()
    await ClockCycles(dut.clk, 200)
    await tb.request(register_ns=150.5)
    start = await tb.next_cycle()
    await ClockCycles(dut.clk, 50)
    await tb.request(sync_ns=250)
    tb.expect(start, to_q16(400.5))

    await ClockCycles(dut.clk, 2 * cycle_cycles)
    tb.check_changes()
    assert not tb.refusals, f"refused: {tb.refusals}"


@cocotb.test()
async def test_sync_steps_around_cycle_start(dut):
    """Synchronization steps every other core cycle from a few cycles before a
    cycle start to a few after, in both phases, so one is requested in the
    cycle of tb_cycle_pulse. Those before the pulse wait for it, those after
    it are in the first quarter, so all of them add up into one change at
    that cycle's correction point."""
    tb = StepTb(dut, 4096)
    await tb.start()
    cycle_cycles = (tb.len * 1000) // CLK_PS
    for phase in (0, 1):
        start = await tb.next_cycle()
        await ClockCycles(dut.clk, cycle_cycles - 8 + phase)
        tb.expect(start + tb.len, to_q16(6 * 10.25))
        await tb.requests([(None, 10.25), (None, None)] * 6)
    await ClockCycles(dut.clk, 2 * cycle_cycles)
    tb.check_changes()
    assert not tb.refusals, f"refused: {tb.refusals}"


@cocotb.test()
async def test_samples_while_step_settles(dut):
    """A small register step in each of 16 cycles. The cycle length is not a
    whole number of sample periods, so the sample toggles fall at another
    distance from the arming in every cycle, some while the step is still
    being settled. Each sample announces either no step or the armed one,
    and every step is announced at least 21 samples before it applies."""
    tb = StepTb(dut, 4096)
    await tb.start()
    samples = []

    async def watch():
        last = int(dut.tb_sample_toggle.value)
        while True:
            await FallingEdge(dut.clk)
            toggle = int(dut.tb_sample_toggle.value)
            if toggle != last:
                samples.append((int(dut.tb_local.value), int(dut.tb_sample_offset.value),
                                int(dut.tb_sample_offset_next.value), int(dut.tb_sample_offset_eff.value)))
                last = toggle

    cocotb.start_soon(watch())
    offset = tb.offset[-1]
    for n in range(16):
        start = await tb.next_cycle()
        await ClockCycles(dut.clk, 100)
        step_ns = 1.5 if n % 2 == 0 else -1.25
        eff = tm.correction_point_local(start + tb.len, tb.len, offset)
        offset = (offset + to_q16(step_ns)) & MASK64
        tb.expected.append((eff, offset))
        await tb.request(register_ns=step_ns)
    await ClockCycles(dut.clk, 2 * (tb.len * 1000) // CLK_PS)
    tb.check_changes()
    assert not tb.refusals, f"refused: {tb.refusals}"
    announced = {offset for _, offset in tb.expected}
    for local, now, following, _ in samples:
        assert following == now or following in announced, \
            f"sample at {local:#x} announces {following:#x} with {now:#x} in force"
    for eff, new_offset in tb.expected:
        ahead = [x for x in samples if x[0] < eff and x[2] == new_offset and x[3] == eff]
        assert len(ahead) >= 21, f"step at {eff:#x} announced in {len(ahead)} samples"


@cocotb.test()
async def test_rate_adjust(dut):
    """sync_rate_adj is added to cfg_tb_rate: local time advances by the sum in every
    cycle, and the port time samples publish the sum, for a faster and a slower
    adjustment."""
    tb = StepTb(dut, 4096)
    await tb.start()
    for adjust in (RATE >> 13, -(RATE >> 12), 0):
        dut.sync_rate_adj.value = adjust & ((1 << 40) - 1)
        await ClockCycles(dut.clk, 10)
        mark = len(tb.local)
        rates = set()
        last = int(dut.tb_sample_toggle.value)
        for _ in range(200):
            await FallingEdge(dut.clk)
            if int(dut.tb_sample_toggle.value) != last:
                last = int(dut.tb_sample_toggle.value)
                rates.add(int(dut.tb_sample_rate.value))
        allowed = tm.local_step_q16(RATE + adjust)
        moves = {b - a for a, b in zip(tb.local[mark:], tb.local[mark + 1:])}
        assert moves <= allowed, f"adjust {adjust}: local time moved by {moves}, not {allowed}"
        assert rates == {RATE + adjust}, f"adjust {adjust}: samples carry {rates}"


@cocotb.test()
async def test_step_limits(dut):
    """With TT enabled a step of a quarter cycle or more is refused, also when it is
    the sum with a step already waiting, and so is a request less than two cycles
    after the previous one (of the two sources in one cycle, the register's); a
    refused request changes nothing and is reported once with its source. With TT
    disabled a large step is taken."""
    tb = StepTb(dut, 4096)
    await tb.start()
    quarter = tb.len / 4
    refusals = []

    # exactly a quarter, both signs, refused; just below it taken
    start = await tb.next_cycle()
    await ClockCycles(dut.clk, 600)
    await tb.request(register_ns=quarter)
    refusals.append(0)
    await ClockCycles(dut.clk, 5)
    await tb.request(register_ns=-quarter)
    refusals.append(0)
    await ClockCycles(dut.clk, 5)
    await tb.request(register_ns=quarter - 1 / 65536)
    start = await tb.next_cycle()
    tb.expect(start, to_q16(quarter - 1 / 65536))

    # a register step of 600 ns waits; a synchronization step of 500 ns in the next
    # cycle's first quarter would make 1,100 ns and is refused
    await ClockCycles(dut.clk, 600)
    await tb.request(register_ns=600)
    start = await tb.next_cycle()
    await ClockCycles(dut.clk, 50)
    await tb.request(sync_ns=500)
    refusals.append(1)
    tb.expect(start, to_q16(600))

    # two register requests in consecutive cycles: the second is refused, and a
    # third two cycles after the second is taken
    await ClockCycles(dut.clk, 600)
    await tb.requests([(100, None), (200, None), (None, None), (-20, None)])
    refusals.append(0)
    start = await tb.next_cycle()
    tb.expect(start, to_q16(80))

    # both sources in one cycle of the next cycle's first quarter: the register's
    # is refused
    await ClockCycles(dut.clk, (tb.len * 1000) // CLK_PS // 2)
    start = await tb.next_cycle()
    await ClockCycles(dut.clk, 50)
    await tb.request(register_ns=70, sync_ns=-50)
    refusals.append(0)
    tb.expect(start, to_q16(-50))

    # TT disabled: a step of three quarters is taken
    dut.cfg_sc_tt_en.value = 0
    await ClockCycles(dut.clk, 600)
    await tb.request(register_ns=3 * quarter)
    start = await tb.next_cycle()
    tb.expect(start, to_q16(3 * quarter))

    await ClockCycles(dut.clk, 2 * (tb.len * 1000) // CLK_PS)
    tb.check_changes()
    assert [source for _, source in tb.refusals] == refusals, \
        f"refusals {tb.refusals}, expected sources {refusals}"


@cocotb.test()
async def test_time_line_load(dut):
    """A load of the synchronization unit replaces offset, cycle number and cycle
    start at once while TT is disabled, backwards as well as forwards, and is
    refused (source 1) with nothing changed while TT is enabled."""
    tb = StepTb(dut, 4096)
    await tb.start()
    dut.cfg_sc_tt_en.value = 0

    async def load(offset_ns, cycle):
        await FallingEdge(dut.clk)
        dut.sync_load_valid.value = 1
        dut.sync_load_offset.value = to_q16(offset_ns)
        dut.sync_load_cycle.value = cycle
        dut.sync_load_start.value = (cycle * tb.len) << 16
        await FallingEdge(dut.clk)
        dut.sync_load_valid.value = 0
        await ClockCycles(dut.clk, 20)

    def check(cycle):
        num = int(dut.tb_cycle_num.value)
        start = int(dut.tb_cycle_start.value) >> 16
        cluster = int(dut.tb_cluster.value) >> 16
        assert num in (cycle, cycle + 1), f"cycle {num}, loaded {cycle}"
        assert start == num * tb.len, f"cycle start {start} in cycle {num}"
        assert start <= cluster < start + tb.len, f"cluster {cluster} outside cycle {num}"

    await tb.next_cycle()
    # forwards by many cycles: the cluster time lands 100 ns into cycle 5,000
    local = int(dut.tb_local.value) >> 16
    await load(5000 * tb.len + 100 - local, 5000)
    check(5000)
    # backwards to cycle 3
    local = int(dut.tb_local.value) >> 16
    await load(3 * tb.len + 700 - local, 3)
    check(3)
    # two cycles on, the boundaries still follow the loaded time line
    await tb.next_cycle()
    await tb.next_cycle()
    check(5)

    # refused while TT is enabled
    dut.cfg_sc_tt_en.value = 1
    await ClockCycles(dut.clk, 4)
    before = (int(dut.tb_offset.value), int(dut.tb_cycle_num.value))
    await load(123456, 77)
    assert (int(dut.tb_offset.value), int(dut.tb_cycle_num.value)) in (
        before, (before[0], before[1] + 1)), "refused load changed the time base"
    assert (tb.cycle, 1) in tb.refusals or any(src == 1 for _, src in tb.refusals), \
        f"no refusal of source 1: {tb.refusals}"
