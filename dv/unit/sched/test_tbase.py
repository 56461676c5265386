"""Integration cycle grid of the time base after length changes, large steps
and loads, checked against n = floor(T / L) on the cluster time of each sample."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import timing_model as tm
from test_sched import CLK_PS, SchedTb, basic_schedule, bring_up

# core cycles after a length write, step or load within which the rule holds again
BOUND = 64


class GridTb(SchedTb):
    """Records every core cycle with the length in force, and the sample of each
    event after which the grid must follow cluster time again."""

    def __init__(self, dut, icycle_len):
        super().__init__(dut, icycle_len, 0)
        self.trace = []
        self.marks = []

    async def start(self, wait_init=False):
        await super().start(wait_init)
        self.dut.cfg_sc_tt_en.value = 0
        cocotb.start_soon(self.record())

    async def record(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            offset = int(dut.tb_offset.value)
            if self.trace and offset != self.trace[-1]["offset"]:
                self.marks.append(len(self.trace))
            self.trace.append({
                "cluster": int(dut.tb_cluster_ns.value),
                "local": int(dut.tb_local.value),
                "offset": offset,
                "number": int(dut.tb_cycle_num.value),
                "start": int(dut.tb_cycle_start.value),
                "pulse": int(dut.tb_cycle_pulse.value),
                "length": self.len,
            })

    async def wait_cluster(self, t, limit):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if self.trace and self.trace[-1]["cluster"] >= t:
                return
        raise AssertionError(f"cluster time {t} ns not reached within {limit} cycles")

    async def write_length(self, length):
        await FallingEdge(self.dut.clk)
        self.dut.cfg_icycle_len.value = length
        self.len = length
        self.marks.append(len(self.trace))

    async def step(self, ns):
        await FallingEdge(self.dut.clk)
        self.dut.cfg_tb_corr_offset.value = (ns << 16) & tm.MASK64
        self.dut.cfg_tb_corr_valid.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.cfg_tb_corr_valid.value = 0

    async def wait_applied(self, limit):
        count = len(self.marks)
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if len(self.marks) > count:
                return self.marks[-1]
        raise AssertionError(f"step not applied within {limit} cycles")

    def due(self, n):
        """Cycle numbers allowed at sample n: the rule on its own cluster time or,
        for the boundary crossing, on that of the sample before."""
        now = self.trace[n]
        before = self.trace[n - 1]
        return before["cluster"] // now["length"], now["cluster"] // now["length"]

    def check(self, first=1):
        """The rule at every sample outside the BOUND cycles after an event, every
        start at its number times the length, and a pulse with every move."""
        exempt = set()
        for mark in self.marks:
            exempt.update(range(mark, mark + BOUND))
        checked = 0
        for n in range(max(first, 1), len(self.trace)):
            now = self.trace[n]
            if now["number"] != self.trace[n - 1]["number"]:
                assert now["pulse"], f"sample {n}: cycle number moved without a pulse"
            if n in exempt:
                continue
            low, high = self.due(n)
            assert low <= now["number"] <= high, (
                f"sample {n}: cycle {now['number']} at cluster time {now['cluster']} ns, "
                f"length {now['length']}, due {high}")
            expect = (now["number"] * now["length"]) << 16
            assert now["start"] == expect, \
                f"sample {n}: cycle {now['number']} starts at {now['start']:#x}, due {expect:#x}"
            checked += 1
        return checked

    def settle(self):
        """Core cycles from each event to the first sample from which the rule
        holds up to the next event."""
        out = []
        ends = self.marks[1:] + [len(self.trace)]
        for mark, end in zip(self.marks, ends):
            first = mark
            for n in range(mark, end):
                low, high = self.due(n)
                if not low <= self.trace[n]["number"] <= high:
                    first = n + 1
            out.append(first - mark)
        return out

    def number_at(self, t):
        n = next(i for i, s in enumerate(self.trace) if s["cluster"] >= t)
        return self.trace[n]["number"]


def cycles_for(ns):
    return (ns * 1000) // CLK_PS + 100


@cocotb.test()
async def test_length_change(dut):
    """With TT disabled, a new length moves the grid to n x L at once: 10,000 to
    16,000 ns at 35,000 ns, then 16,000 to 17,801 and 17,801 to 20,281 ns."""
    tb = GridTb(dut, 10000)
    await tb.start()
    await tb.wait_cluster(35000, cycles_for(36000))
    await tb.write_length(16000)
    await tb.wait_cluster(52000, cycles_for(18000))
    assert tb.number_at(35300) == 2, "cycle at 35,300 ns after the change to 16,000 ns"
    assert tb.number_at(48010) == 3, "cycle 3 not begun at 48,000 ns"
    await tb.write_length(17801)
    await tb.wait_cluster(76800, cycles_for(25000))
    await tb.write_length(20281)
    await tb.wait_cluster(85000, cycles_for(9000))
    assert tb.number_at(76994) == 3, "cycle at 76,994 ns after the change to 20,281 ns"
    assert tb.number_at(81134) == 4, "cycle 4 not begun at 81,124 ns"
    checked = tb.check()
    dut._log.info("%d samples on the grid, settled after %s core cycles", checked, tb.settle())


async def forward_step(tb):
    """A step of +22,848,097 ns at 4,096 ns cycles; returns its sample."""
    cycle = cycles_for(tb.len)
    await tb.wait_for(tb.dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    await ClockCycles(tb.dut.clk, 100)
    await tb.step(22_848_097)
    mark = await tb.wait_applied(2 * cycle)
    await ClockCycles(tb.dut.clk, 2 * BOUND)
    low, high = tb.due(mark + BOUND)
    number = tb.trace[mark + BOUND]["number"]
    assert low <= number <= high, f"{BOUND} cycles after the step: cycle {number}, due {high}"
    return mark


@cocotb.test()
async def test_forward_step(dut):
    """With TT disabled, a forward step of 5,578 cycles and more: the number
    follows the rule within the bound instead of climbing one a core cycle."""
    tb = GridTb(dut, 4096)
    await tb.start()
    await forward_step(tb)
    await ClockCycles(dut.clk, cycles_for(2 * tb.len))
    checked = tb.check()
    dut._log.info("%d samples on the grid, settled after %s core cycles", checked, tb.settle())


@cocotb.test()
async def test_backward_step_then_small_step(dut):
    """After the forward step, a backward step of -7,881,674 ns: the number goes
    back to the rule within the bound, cycles go on, and a +300 ns step requested
    afterwards is applied at its own correction point."""
    tb = GridTb(dut, 4096)
    await tb.start()
    await forward_step(tb)
    cycle = cycles_for(tb.len)
    await ClockCycles(dut.clk, cycle)
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    await ClockCycles(dut.clk, 100)
    await tb.step(-7_881_674)
    back = await tb.wait_applied(2 * cycle)
    await ClockCycles(dut.clk, 2 * BOUND)
    assert tb.trace[back]["cluster"] < tb.trace[back - 1]["cluster"], "no backward step"
    await ClockCycles(dut.clk, 2 * cycle)
    pulses = sum(s["pulse"] for s in tb.trace[back + BOUND:])
    assert pulses >= 2, f"{pulses} cycle starts in two cycles after the backward step"

    await tb.step(300)
    small = await tb.wait_applied(3 * cycle)
    before, after = tb.trace[small - 1], tb.trace[small]
    assert after["offset"] - before["offset"] == 300 << 16
    start = after["number"] * tb.len
    point = start + tb.len // 2
    assert before["cluster"] < point <= after["cluster"] - 300, (
        f"step applied at cluster time {after['cluster'] - 300} ns, correction point {point} ns")
    await ClockCycles(dut.clk, cycle)
    checked = tb.check()
    dut._log.info("%d samples on the grid, settled after %s core cycles", checked, tb.settle())


@cocotb.test()
async def test_load_during_derivation(dut):
    """A time line load that arrives while a derivation runs keeps its own number
    and start, and the grid then follows cluster time from them."""
    tb = GridTb(dut, 4096)
    await tb.start()
    cycle = cycles_for(tb.len)
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    await ClockCycles(dut.clk, 100)
    await tb.step(10 * tb.len + 777)
    mark = await tb.wait_applied(2 * cycle)
    await ClockCycles(dut.clk, 10)

    # a load that puts cluster time 1,000 ns into cycle 5,000
    number = 5000
    start = number * tb.len
    await FallingEdge(dut.clk)
    offset = ((start + 1000) << 16) - tb.trace[-1]["local"]
    dut.sync_load_valid.value = 1
    dut.sync_load_offset.value = offset & tm.MASK64
    dut.sync_load_cycle.value = number
    dut.sync_load_start.value = start << 16
    await FallingEdge(dut.clk)
    dut.sync_load_valid.value = 0
    loaded = await tb.wait_applied(20)
    await ClockCycles(dut.clk, 2 * BOUND)
    for s in tb.trace[loaded + 10:loaded + BOUND]:
        assert s["number"] == number and s["start"] == start << 16, \
            f"cycle {s['number']} after the load of {number}"
    assert loaded - mark < BOUND, "load not taken while the derivation ran"
    await ClockCycles(dut.clk, cycle)
    checked = tb.check()
    dut._log.info("%d samples on the grid, settled after %s core cycles", checked, tb.settle())


class JumpSchedTb(SchedTb):
    """Schedule bench whose due times are searched only from a given sample on,
    so that cluster time may have jumped back before it."""

    def __init__(self, dut, icycle_len, k):
        super().__init__(dut, icycle_len, k)
        self.search_from = 0

    def first_cycle_at(self, t):
        top = 0
        for n in range(self.search_from, len(self.cluster)):
            top = max(top, self.cluster[n])
            if top >= t:
                return n
        return len(self.cluster)


# core cycles a list takes to pass over the entries of its cluster cycle that
# lay before the jump, one a visit (the longest list of basic_schedule has 30)
CATCH_UP = 30 * tm.SLOTS + 2 * tm.ISSUE_MAX_CYCLES


async def jump(tb, step):
    """A step of `step` ns with TT disabled, requested after a cycle pulse; returns
    once the derived cycle has had BOUND core cycles to settle."""
    dut = tb.dut
    cycle = cycles_for(tb.len)
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    dut.cfg_sc_tt_en.value = 0
    await ClockCycles(dut.clk, 100)
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_offset.value = (step << 16) & tm.MASK64
    dut.cfg_tb_corr_valid.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_valid.value = 0
    mark = len(tb.offset)
    for _ in range(2 * cycle):
        await FallingEdge(dut.clk)
        if tb.offset[-1] != tb.offset[mark - 1]:
            break
    else:
        raise AssertionError(f"step of {step} ns not applied within two cycles")
    await ClockCycles(dut.clk, BOUND)


async def enable_and_check(tb, events_of, cluster_cycles=2):
    """Enables TT once the lists have caught up, runs `cluster_cycles` cluster
    cycles and checks every event due from the enable on: each expected launch
    once and in time, and nothing else."""
    dut = tb.dut
    cc_len = tb.len << tb.k
    await ClockCycles(dut.clk, CATCH_UP)
    await FallingEdge(dut.clk)
    dut.cfg_sc_tt_en.value = 1
    tb.search_from = len(tb.cluster)
    # a backward step repeats launch times, so only events from here on count
    tb.events = []
    t_from = tb.cluster[-1] + 1
    first_cc = t_from // cc_len
    await ClockCycles(dut.clk, cycles_for(cluster_cycles * cc_len))
    expected = []
    for cc in range(first_cc, (tb.cluster[-1] // cc_len) + 1):
        expected += events_of(cc)
    return tb.check(expected, t_from, tb.cluster[-1] - 1000)


async def jump_and_check(tb, sched, step):
    """With TT disabled, a step of many cluster cycles; once TT is enabled again,
    every event due from then on leaves once and in time, with its own launch
    time and cycle, and no other event leaves."""
    await jump(tb, step)
    n = await enable_and_check(tb, lambda cc: sched.events(cc, tb.k, tb.len), 3)
    tb.dut._log.info("step %d ns: %d events checked", step, n)
    assert n >= 90, n


@cocotb.test()
async def test_schedule_after_forward_jump(dut):
    """A forward step of 53 cluster cycles and a half with TT disabled, then the
    schedule with TT enabled again."""
    tb = JumpSchedTb(dut, 20000, 1)
    sched = basic_schedule()
    await bring_up(tb, sched)
    await jump_and_check(tb, sched, 53 * (tb.len << tb.k) + 11000)


@cocotb.test()
async def test_schedule_after_backward_jump(dut):
    """A backward step of 37 cluster cycles and more with TT disabled, then the
    schedule with TT enabled again. Cluster time is first moved 100 cluster cycles
    ahead, before the schedule is loaded, so that it stays positive."""
    tb = JumpSchedTb(dut, 20000, 1)
    sched = basic_schedule()
    await tb.start()
    dut.cfg_sc_tt_en.value = 0
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycles_for(tb.len), "cycle pulse")
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_offset.value = (100 * (tb.len << tb.k)) << 16
    dut.cfg_tb_corr_valid.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_valid.value = 0
    await ClockCycles(dut.clk, 2 * cycles_for(tb.len))
    dut.cfg_sc_tt_en.value = 1
    await tb.load(1, sched)
    await tb.switch()
    await tb.wait_for(dut.schedule_bank_active, 1, tb.switch_limit(), "bank switch")
    tb.search_from = len(tb.cluster)
    await jump_and_check(tb, sched, -(37 * (tb.len << tb.k) + 3000))


@cocotb.test()
async def test_schedule_after_jumps_behind_lists(dut):
    """Forward steps of 15, 14, 13 and 12 cluster cycles and a fraction with TT
    disabled, which end 1 to 4 cluster cycles (modulo 8) behind a list that has
    moved to the next cluster cycle, and 1 to 4 behind one that has not; after
    each, the schedule with TT enabled again."""
    tb = JumpSchedTb(dut, 20000, 1)
    sched = basic_schedule()
    await bring_up(tb, sched)
    cc_len = tb.len << tb.k
    for behind in range(1, 5):
        step = (16 - behind) * cc_len + 3000 * behind
        await jump(tb, step)
        n = await enable_and_check(tb, lambda cc: sched.events(cc, tb.k, tb.len))
        dut._log.info("step of %d cluster cycles: %d events checked", 16 - behind, n)
        assert n >= 60, n


@cocotb.test()
async def test_schedule_after_backward_jumps(dut):
    """Backward steps of 1 to 4 cluster cycles and a fraction with TT disabled,
    after a forward step of 16 cluster cycles that leaves room for them, then
    the schedule with TT enabled again; launches in the repeated span are due
    again."""
    tb = JumpSchedTb(dut, 20000, 1)
    sched = basic_schedule()
    await bring_up(tb, sched)
    cc_len = tb.len << tb.k
    # room for the backward steps, so that cluster time stays positive
    await jump(tb, 16 * cc_len)
    for behind in range(1, 5):
        step = -(behind * cc_len + 2500 * behind)
        await jump(tb, step)
        n = await enable_and_check(tb, lambda cc: sched.events(cc, tb.k, tb.len))
        dut._log.info("step of -%d cluster cycles: %d events checked", behind, n)
        assert n >= 60, n


@cocotb.test()
async def test_bank_switch_across_jump(dut):
    """A bank switch pending when a forward step of 20 cluster cycles and a half
    is applied takes effect at the first cluster-cycle boundary after the jump:
    the old bank's entries up to it, the new bank's from it."""
    tb = JumpSchedTb(dut, 20000, 1)
    old = basic_schedule()
    new = tm.Schedule()
    new.add(0, 3, 0, 50, 700)
    new.add(0, 0, 0, 3000, 701)
    new.add(0, 0, 1, 12000, 703)
    new.add(1, 0, 1, 7000, 702)
    new.add(1, 9, 0, 16000, 704)
    new.sorted()
    await bring_up(tb, old)
    await tb.load(0, new)
    cc_len = tb.len << tb.k

    # the step is armed at a cluster-cycle start and applied half an integration
    # cycle into its second cycle; the switch is requested in between
    cycle = cycles_for(tb.len)
    while True:
        await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
        if int(dut.tb_cycle_num.value) % (1 << tb.k) == 0:
            break
        await FallingEdge(dut.clk)
    dut.cfg_sc_tt_en.value = 0
    await ClockCycles(dut.clk, 100)
    step = 20 * cc_len + cc_len // 2
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_offset.value = step << 16
    dut.cfg_tb_corr_valid.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_valid.value = 0
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    await ClockCycles(dut.clk, 200)
    switch_cycle = await tb.switch()
    assert int(dut.tb_offset.value) == 0, "step applied before the switch was requested"
    mark = len(tb.offset)
    while tb.offset[-1] == tb.offset[mark - 1]:
        await FallingEdge(dut.clk)
    jumped = tb.cluster[-1]
    assert jumped // cc_len > switch_cycle >> tb.k, "the step did not pass the decided boundary"
    await ClockCycles(dut.clk, BOUND)
    assert int(dut.schedule_bank_active.value) == 1, "bank switched at the jump"
    assert int(dut.schedule_switch_pending.value) == 1, "switch no longer pending after the jump"

    # first boundary of the new grid whose entries no list has reached
    boundary_cc = (tb.cluster[-1] + tb.lead) // cc_len + 1
    n = await enable_and_check(
        tb, lambda cc: (old if cc < boundary_cc else new).events(cc, tb.k, tb.len), 3)
    assert int(dut.schedule_bank_active.value) == 0, "bank not switched"
    published = int(dut.schedule_bank_switch_cycle.value)
    assert published == boundary_cc << tb.k, \
        f"switch at cycle {published}, first boundary after the jump {boundary_cc << tb.k}"
    dut._log.info("switch at cluster cycle %d after the jump, %d events checked", boundary_cc, n)


@cocotb.test()
async def test_switch_request_during_jump(dut):
    """A switch request (a one-cycle pulse, as the register block gives it) that
    comes while a jump reaches the lookahead is decided once it has, for the
    first cluster-cycle boundary after the jump."""
    tb = JumpSchedTb(dut, 20000, 1)
    old = basic_schedule()
    new = tm.Schedule()
    new.add(0, 3, 0, 50, 700)
    new.add(1, 0, 1, 7000, 702)
    new.sorted()
    await bring_up(tb, old)
    await tb.load(0, new)
    cc_len = tb.len << tb.k
    cycle = cycles_for(tb.len)
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    dut.cfg_sc_tt_en.value = 0
    await ClockCycles(dut.clk, 100)
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_offset.value = (9 * cc_len + 5000) << 16
    dut.cfg_tb_corr_valid.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_tb_corr_valid.value = 0
    await tb.wait_for(dut.u_tbase.tb_cycle_jump, 1, 3 * cycle, "cycle jump")
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.cfg_sc_switch_req.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_sc_switch_req.value = 0
    await tb.wait_for(dut.schedule_switch_pending, 1, 20, "switch decided after the jump")
    await ClockCycles(dut.clk, 20)
    boundary_cc = (tb.cluster[-1] + tb.lead) // cc_len + 1
    n = await enable_and_check(
        tb, lambda cc: (old if cc < boundary_cc else new).events(cc, tb.k, tb.len), 3)
    published = int(dut.schedule_bank_switch_cycle.value)
    assert published == boundary_cc << tb.k, \
        f"switch at cycle {published}, first boundary after the jump {boundary_cc << tb.k}"
    dut._log.info("switch at cluster cycle %d after the jump, %d events checked", boundary_cc, n)


# Grid in force during a derivation. Each event names the offset and length
# of the grid before it and after it, worked out here from the request. From
# the request until the new grid lands, the grid outputs must describe the
# old grid, and from the landing cycle on the new one.

# local ns by which the current cycle may run past its length while the
# crossings wait for a derivation, with the pipeline behind it
FROZEN_NS = 400
# cluster ns by which a crossing may follow the boundary
CROSSING_NS = 12


def sext64(value):
    return value - (1 << 64) if value >> 63 else value


class GridWindowTb(GridTb):
    """Records the grid outputs beside the cycle registers, and the events
    with the grid before and after each one."""

    def __init__(self, dut, icycle_len):
        super().__init__(dut, icycle_len)
        self.offset_now = 0
        self.events = []

    async def record(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.trace.append({
                "local": int(dut.tb_local.value),
                "offset": int(dut.tb_offset.value),
                "number": int(dut.tb_cycle_num.value),
                "start": int(dut.tb_cycle_start.value),
                "grid_offset": int(dut.tb_grid_offset.value),
                "grid_length": int(dut.tb_grid_length.value),
                "length": self.len,
            })

    def event(self, offset, length, kind):
        self.events.append({"at": len(self.trace), "old": (self.offset_now, self.len),
                            "new": (offset & tm.MASK64, length), "kind": kind})
        self.offset_now = offset & tm.MASK64

    async def request_step(self, ns, length=None):
        """A register step, and a length write at the same time if given."""
        self.event(self.offset_now + (ns << 16), length or self.len, "step")
        await self.step(ns)

    async def write_length(self, length):
        self.event(self.offset_now, length, "length")
        await FallingEdge(self.dut.clk)
        self.dut.cfg_icycle_len.value = length
        self.len = length

    async def load(self, number, cluster_ns):
        """A time line load putting cluster time `cluster_ns` into cycle `number`."""
        dut = self.dut
        start = number * self.len
        await FallingEdge(dut.clk)
        offset = ((cluster_ns << 16) - self.trace[-1]["local"]) & tm.MASK64
        self.event(offset, self.len, "load")
        dut.sync_load_valid.value = 1
        dut.sync_load_offset.value = offset
        dut.sync_load_cycle.value = number
        dut.sync_load_start.value = start << 16
        await FallingEdge(dut.clk)
        dut.sync_load_valid.value = 0

    async def wait_cluster_of_grid(self, t, limit):
        """Waits for cluster time t on the offset of the latest event."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            s = self.trace[-1]
            if ((s["local"] + self.offset_now) & tm.MASK64) >> 16 >= t:
                return
        raise AssertionError(f"cluster time {t} ns not reached within {limit} cycles")

    def consistent(self, n, offset, length):
        """The sample's grid is (offset, length), its start is its number times
        the length, and the local start of its cycle lies at most one cycle and
        the frozen span before local time now, and not after it."""
        s = self.trace[n]
        errors = []
        if (s["grid_offset"], s["grid_length"]) != (offset, length):
            errors.append(f"grid ({s['grid_offset']:#x}, {s['grid_length']}), "
                          f"due ({offset:#x}, {length})")
        if s["start"] != (s["number"] * length) << 16:
            errors.append(f"cycle {s['number']} starts at {s['start']:#x} on length {length}")
        local_start = (s["start"] - offset) & tm.MASK64
        age = sext64((s["local"] - local_start) & tm.MASK64) >> 16
        if not 0 <= age < length + FROZEN_NS:
            errors.append(f"local time {age} ns after the local start of cycle {s['number']}")
        return [f"sample {n}: {e}" for e in errors]

    def landing(self, event, end):
        """First sample from the request on whose grid is no longer the old one,
        and the sample from which the landing delay counts."""
        at = event["at"]
        if event["old"] == event["new"]:
            return at, at
        landing = next((n for n in range(at, end)
                        if (self.trace[n]["grid_offset"], self.trace[n]["grid_length"]) !=
                        event["old"]), None)
        if event["kind"] == "length":
            return landing, at
        moved = next((n for n in range(at, end) if self.trace[n]["offset"] == event["new"][0]), at)
        return landing, moved

    def check_events(self):
        """Every event: the old grid from its request to the landing, which must
        come within BOUND cycles of the offset reaching tb_offset (of the request
        for a length write), and the new grid from the landing to the next event.
        Returns the landing delays."""
        errors = []
        delays = []
        ends = [e["at"] for e in self.events[1:]] + [len(self.trace)]
        for event, end in zip(self.events, ends):
            landing, moved = self.landing(event, end)
            if landing is None:
                errors.append(f"{event['kind']} at sample {event['at']}: new grid never landed")
                continue
            delays.append(landing - moved)
            if landing - moved > BOUND:
                errors.append(f"{event['kind']} at sample {event['at']}: landed "
                              f"{landing - moved} cycles after the offset moved")
            for n in range(event["at"], landing):
                errors += self.consistent(n, *event["old"])
            new_offset, new_length = event["new"]
            for n in range(landing, end):
                errors += self.consistent(n, new_offset, new_length)
                s = self.trace[n]
                # once both have moved, the grid's offset is tb_offset
                if n >= max(landing, moved) and s["offset"] != new_offset:
                    errors.append(f"sample {n}: tb_offset {s['offset']:#x} beside the grid's "
                                  f"{new_offset:#x}")
                cluster = ((s["local"] + new_offset) & tm.MASK64) >> 16
                due = cluster // new_length
                # a crossing shows two core cycles after cluster time passed
                # the boundary, and the derived number may miss a boundary
                # passed since its snapshot until the crossings run again
                low = (cluster - CROSSING_NS) // new_length
                if n < landing + BOUND:
                    low = min(low, due - 1)
                if not low <= s["number"] <= due:
                    errors.append(f"sample {n}: cycle {s['number']} at cluster time "
                                  f"{cluster} ns, due {due}")
        assert not errors, "\n".join(errors[:12]) + f"\n({len(errors)} in all)"
        return delays


async def grid_start(dut, length):
    tb = GridWindowTb(dut, length)
    await tb.start()
    # the first derivation after reset, and a little more
    await ClockCycles(dut.clk, 4 * BOUND)
    tb.event(0, length, "reset")
    return tb


async def step_at_cycle_start(tb, ns, length=None):
    cycle = cycles_for(tb.len)
    await tb.wait_for(tb.dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    await ClockCycles(tb.dut.clk, 20)
    await tb.request_step(ns, length)
    await ClockCycles(tb.dut.clk, 2 * cycle)


@cocotb.test()
async def test_grid_large_steps(dut):
    """Forward steps of 100 and 3 cycles and backward steps of 40 cycles and
    -300 ns and of 4 cycles and +300 ns at 4,096 ns: the grid outputs keep the
    old offset until the derived cycle lands, and its offset with it."""
    tb = await grid_start(dut, 4096)
    await step_at_cycle_start(tb, 100 * 4096 + 1234)
    await step_at_cycle_start(tb, -(40 * 4096 + 300))
    await step_at_cycle_start(tb, -(4 * 4096 - 300))
    await step_at_cycle_start(tb, 3 * 4096 + 77)
    delays = tb.check_events()
    dut._log.info("landings %s core cycles after the offset moved", delays)


@cocotb.test()
async def test_grid_load(dut):
    """A time line load of the synchronization unit moves the grid outputs in
    the cycle its number and start are loaded."""
    tb = await grid_start(dut, 4096)
    await tb.load(5000, 5000 * 4096 + 1000)
    await ClockCycles(dut.clk, cycles_for(2 * tb.len))
    await tb.load(12, 12 * 4096 + 3900)
    await ClockCycles(dut.clk, cycles_for(2 * tb.len))
    delays = tb.check_events()
    dut._log.info("landings %s core cycles after the load reached tb_offset", delays)


@cocotb.test()
async def test_grid_length_write(dut):
    """Writes of ICYCLE_LEN from 10,000 to 16,000 and 4,096 ns: the old length
    stays on tb_grid_length until the cycle derived with the new one lands."""
    tb = await grid_start(dut, 10000)
    await tb.wait_cluster_of_grid(35000, cycles_for(36000))
    await tb.write_length(16000)
    await tb.wait_cluster_of_grid(52000, cycles_for(18000))
    await tb.write_length(4096)
    await ClockCycles(dut.clk, cycles_for(3 * 4096))
    delays = tb.check_events()
    dut._log.info("landings %s core cycles after the write", delays)


@cocotb.test()
async def test_grid_step_during_derivation(dut):
    """A step of -6 cycles and 300 ns applied while the derivation of a length
    write runs: the old grid stays until the derivation started by the step
    lands, with both the new offset and the new length."""
    tb = await grid_start(dut, 4096)
    await step_at_cycle_start(tb, 20 * 4096)
    cycle = cycles_for(tb.len)
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    await ClockCycles(dut.clk, 100)
    await tb.step(-(6 * 4096 + 300))
    await tb.wait_for(dut.tb_cycle_pulse, 1, cycle, "cycle pulse")
    await FallingEdge(dut.clk)
    number = int(dut.tb_cycle_num.value)
    # the correction point is half a cycle after the start; the length is
    # written about 30 core cycles ahead of it
    point = number * 4096 + 2048
    await tb.wait_cluster_of_grid(point - 85, cycle)
    tb.event(tb.offset_now - ((6 * 4096 + 300) << 16), 5000, "step during derivation")
    await FallingEdge(dut.clk)
    dut.cfg_icycle_len.value = 5000
    tb.len = 5000
    await ClockCycles(dut.clk, 4 * BOUND)
    restarted = tb.trace[tb.events[-1]["at"]:]
    moved = next(n for n, s in enumerate(restarted) if s["offset"] == tb.offset_now)
    assert 0 < moved < BOUND, f"step applied {moved} cycles after the length write"
    await ClockCycles(dut.clk, cycles_for(2 * 5000))
    delays = tb.check_events()
    dut._log.info("landings %s core cycles after the offset moved", delays)


@cocotb.test()
async def test_grid_small_steps_with_tt(dut):
    """Steps of +300, -300, +1,000 and -1,000 ns at 4,096 ns with TT enabled
    cannot move the grid, so the grid's offset takes each step in the cycle
    that tb_offset shows it."""
    tb = await grid_start(dut, 4096)
    dut.cfg_sc_tt_en.value = 1
    for ns in (300, -300, 1000, -1000):
        await step_at_cycle_start(tb, ns)
    delays = tb.check_events()
    assert all(delay == 0 for delay in delays), f"grid offset landings {delays}"
    dut._log.info("landings %s core cycles after the offset moved", delays)
