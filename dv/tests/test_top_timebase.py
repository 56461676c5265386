"""The integration cycle grid, and frames received across it, after
changes of ICYCLE_LEN, offset steps and loads, with TT disabled."""

import copy

from cocotb.triggers import ClockCycles

from als_env import XgmiiLanes
from sync_common import bring_up_sync, pcf_wire, sync_config
from sync_masters import SyncAccess
import sync_model as sm
from top_common import (add_tt_flow, add_unicast, am, bring_up, cocotb, cycle_now, env_bit,
                        frames, load_schedule, settle, station, tt_frame, wait_cycle_offset)

E = am.SchedEntry
CORE_NS = am.CORE_NS
# ICYCLE_NUM and the cycle start follow the grid within this many core
# cycles of a length write or a step
SETTLE_CYCLES = 64
# A read takes ICYCLE_NUM a cycle or two after the edge that accepts its
# address, and the number moves a cycle after cluster time crosses the
# boundary, so a read this close to a boundary may give either number.
EDGE_NS = 10 * CORE_NS


class Grid:
    """Cluster time as the testbench's clock plus the steps applied so far,
    and the cycle number that the grid gives for it. The model keeps the
    testbench's clock, which is never stepped."""

    def __init__(self, env, length):
        self.env = env
        self.length = length
        self.offset = 0
        self.checked = 0

    def cluster(self, sim_ps=None):
        return self.env.cluster_ns(sim_ps) + self.offset

    def local(self, cluster_ns):
        """The testbench's clock when cluster time reaches cluster_ns."""
        return cluster_ns - self.offset

    async def wait_cluster(self, cluster_ns):
        await self.env.wait_until(self.local(cluster_ns))

    async def check_number(self, label):
        env = self.env
        number, sample_ps = await env.read_sampled("REG_ICYCLE_NUM")
        t = self.cluster(sample_ps)
        allowed = {int((t - EDGE_NS) // self.length), int((t + EDGE_NS) // self.length)}
        self.checked += 1
        env.check(number in allowed,
                  f"{label}: ICYCLE_NUM {number} at cluster time {t:.0f} ns, expected "
                  f"{int(t // self.length)} (ICYCLE_LEN {self.length})")
        return number

    async def sweep(self, label, span_ns, stride_ns=1_700):
        """ICYCLE_NUM read every stride_ns over span_ns, and 50 ns either side
        of every boundary of the grid in that span."""
        start = self.cluster()
        points = [start + k * stride_ns for k in range(int(span_ns // stride_ns) + 1)]
        first = int(start // self.length) + 1
        last = int((start + span_ns) // self.length)
        for n in range(first, last + 1):
            points += [n * self.length - 50, n * self.length + 50]
        for t in sorted(points):
            if t > self.cluster():
                await self.wait_cluster(t)
            await self.check_number(label)

    async def offset_seen(self):
        """The offset steps applied so far as cluster time shows them, in ns,
        to within the 1 ns of the register."""
        env = self.env
        low, sample_ps = await env.read_sampled("REG_CLUSTER_NS_LO")
        high = await env.read("REG_CLUSTER_NS_HI")
        return ((high << 32) | low) - env.cluster_ns(sample_ps)

    async def step(self, step_ns, label, around=None):
        """Request a register step in the first quarter of a cycle and check
        that it takes effect at the next cycle's correction point, not
        before, and that the cycle number follows at once. around(point),
        when given, is called once the request is written, with the
        correction point in cluster time before the step."""
        env = self.env
        t = self.cluster()
        n = int(t // self.length)
        if t - n * self.length > self.length // 4:
            n += 1
            await self.wait_cluster(n * self.length + 300)
        word = (step_ns << 16) & ((1 << 64) - 1)
        await env.write("REG_TB_CORR_LO", word & 0xFFFFFFFF)
        await env.write("REG_TB_CORR_HI", word >> 32)
        await env.write("REG_TB_CORR_CTRL", 1 << env_bit("TB_CORR_APPLY_BIT"))
        point = (n + 1) * self.length + self.length // 2
        env.model.step_offset(self.local(point), step_ns)
        if around is not None:
            around(point)
        await self.wait_cluster(point - 200)
        seen = await self.offset_seen()
        env.check(abs(seen - self.offset) <= 1.5,
                  f"{label}: offset {seen:.1f} ns 200 ns before the correction point at "
                  f"{point} ns, expected {self.offset} ns")
        await self.wait_cluster(point + (SETTLE_CYCLES + 4) * CORE_NS)
        seen = await self.offset_seen()
        applied = abs(seen - (self.offset + step_ns)) <= 1.5
        env.check(applied, f"{label}: offset {seen:.1f} ns after the correction point at "
                           f"{point} ns, expected {self.offset + step_ns} ns")
        if applied:
            self.offset += step_ns
        else:
            self.offset = round(seen)
        await self.check_number(f"{label}, {SETTLE_CYCLES} cycles after the correction point")


async def write_length(env, grid, length):
    await env.configure(icycle_len=length)
    grid.length = length
    await ClockCycles(env.dut.clk, SETTLE_CYCLES + 4)


@cocotb.test()
async def icycle_length_change_restarts_the_grid(dut):
    env = await bring_up(dut, seed=71, budget=60_000, icycle=10_000)
    grid = Grid(env, 10_000)
    # 10,000 to 16,000 ns in the middle of cycle 3 or later: the cycle
    # number goes back (35,000 ns lies in cycle 2 of 16,000 ns)
    c = max(3, int(grid.cluster() // 10_000) + 1)
    await grid.wait_cluster(c * 10_000 + 5_000)
    await write_length(env, grid, 16_000)
    await grid.sweep("after 10,000 -> 16,000 ns", 36_000)
    # 17,801 ns, then 20,281 ns in the middle of a cycle of 17,801 ns
    await write_length(env, grid, 17_801)
    await grid.sweep("after 16,000 -> 17,801 ns", 8_000)
    n = int(grid.cluster() // 17_801) + 1
    await grid.wait_cluster(n * 17_801 + 5_790)
    await write_length(env, grid, 20_281)
    await grid.sweep("after 17,801 -> 20,281 ns", 26_000)
    env.log.info("%d reads of ICYCLE_NUM checked", grid.checked)
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def tt_launches_on_the_grid_after_a_length_change(dut):
    env = await bring_up(dut, seed=72, budget=70_000, icycle=10_000)
    grid = Grid(env, 10_000)
    c = max(3, int(grid.cluster() // 10_000) + 1)
    await grid.wait_cluster(c * 10_000 + 5_000)
    await write_length(env, grid, 16_000)
    await add_tt_flow(env, 20, station(0x120), hold=(1 << 8) | (1 << 3), win=(0, 15_999))
    await load_schedule(env, [E(8, 20, 0, 9_000), E(3, 20, 0, 12_500)])
    c = cycle_now(env) + 1
    for i in range(3):
        await wait_cycle_offset(env, c + i, 2_000)
        env.send(0, tt_frame(station(0x120), 60 + i, (c + i) & 0xFF, length=90))
    await wait_cycle_offset(env, c + 3, 0)
    await settle(env, 16_000)
    env.scoreboard()
    launches = [s for s in env.seen[8] if s.data[:6] == frames.mac(station(0x120))]
    env.check(len(launches) == 3, f"{len(launches)} launches on port 8, expected 3")
    await env.check_counters([("CEV_FLOW_ACCEPT", 20), ("CEV_FLOW_LATE", 20),
                              ("CEV_TT_MISS", 8), ("CEV_TT_MISS", 3),
                              ("CEV_TX_OK", 8), ("CEV_TX_OK", 3)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def large_steps_keep_the_grid_and_forwarding(dut):
    env = await bring_up(dut, seed=73, budget=50_000, icycle=4_096)
    grid = Grid(env, 4_096)
    await add_unicast(env, station(0x230), 1 << 3)
    # forward by 5,578 cycles and a little, then back by 1,924 cycles and a little
    await grid.step(22_848_097, "step +22,848,097 ns")
    await grid.sweep("after the forward step", 20_000)
    await grid.step(-7_881_674, "step -7,881,674 ns")
    await grid.sweep("after the backward step", 6_000)
    # best-effort frames from port 1 are forwarded and counted
    for i in range(4):
        env.send(1, frames.build(station(0x230), station(0x31), payload=frames.filler(i, 80),
                                 length=80 + 20 * i))
        await ClockCycles(env.dut.clk, 700)
    await settle(env, 5_000)
    env.scoreboard()
    await env.check_counters([("CEV_RX_OK", 1), ("CEV_TX_OK", 3), ("CEV_RX_DROP", 1)])
    # a small step after them is applied at its own correction point
    await grid.step(300, "step +300 ns")
    await grid.sweep("after the +300 ns step", 5_000)
    env.log.info("%d reads of ICYCLE_NUM checked", grid.checked)
    await env.check_all_counters(env.loose_slack())
    env.finish()


# Bursts across grid changes

BURST_FRAMES = 40
BURST_LEAD_NS = 1_800
IDLE_WORDS = 5


class Bursts:
    """Bursts of 60-byte frames driven word by word on port 8 to a station
    behind port 9, each frame numbered in its first two payload bytes."""

    def __init__(self, env, dst):
        self.env = env
        self.dst = dst
        self.labels = []
        self.marks = []
        self.sent = 0
        self.tasks = []

    def words(self):
        lanes = XgmiiLanes()
        for _ in range(BURST_FRAMES):
            payload = self.sent.to_bytes(2, "big") + frames.filler(self.sent, 44)
            lanes.frame(frames.build(self.dst, station(0x81), payload=payload, length=60))
            self.sent += 1
            lanes.idle(-lanes.position % 8 + 8 * IDLE_WORDS)
        return lanes.words()

    def start(self, label, mark):
        """Start a burst now; mark is the time of the change it crosses,
        in the testbench's clock."""
        self.labels.append(label)
        self.marks.append(mark)
        self.env.drive_xgmii(8, self.words())
        self.tasks.append(self.env.word_tasks[-1])

    def start_at(self, local_ns, label, mark):
        async def later():
            await self.env.wait_until(local_ns)
            self.start(label, mark)
        self.tasks.append(cocotb.start_soon(later()))

    async def wait(self):
        while self.tasks:
            await self.tasks.pop(0)

    def report(self):
        """Frames of each burst seen on port 9, and a check that none is
        missing."""
        def number(data):
            return int.from_bytes(data[14:16], "big")

        seen = {number(f.data) for f in self.env.seen[9] if f.data[:6] == frames.mac(self.dst)}
        starts = {number(r["data"]): r["t_sof"] for r in self.env.sent
                  if r["port"] == 8 and "t_sof" in r}
        for i, label in enumerate(self.labels):
            burst = set(range(i * BURST_FRAMES, (i + 1) * BURST_FRAMES))
            got = len(seen & burst)
            missing = [f"{starts[n] - self.marks[i]:+.0f}" for n in sorted(burst - seen)
                       if n in starts]
            self.env.log.info("burst across %s: %d of %d frames on port 9%s", label, got,
                              BURST_FRAMES, f", missing frames started at {missing} ns from "
                                            f"the change" if missing else "")
            self.env.check(got == BURST_FRAMES, f"burst across {label}: {got} of "
                                                f"{BURST_FRAMES} frames forwarded to port 9")


async def check_counts(env, bursts):
    """RX_OK[8], TX_OK[9] and RX_DROP[8] against the model and against every
    frame sent, no lost counter event and an empty error log."""
    await env.check_counters([("CEV_RX_OK", 8), ("CEV_TX_OK", 9), ("CEV_RX_DROP", 8)])
    for name, port, want in (("CEV_RX_OK", 8, bursts.sent), ("CEV_TX_OK", 9, bursts.sent),
                             ("CEV_RX_DROP", 8, 0)):
        count, _ = await env.read_counter(am.P[name], port)
        env.check(count == want, f"{name[4:]}[{port}] = {count}, {want} frames sent")
    lost = await env.read("REG_CNT_LOST")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(lost == 0 and not (irq >> env_bit("IRQ_CNT_LOST_BIT")) & 1,
              f"CNT_LOST {lost}, IRQ_STATUS {irq:#x}")
    entries = await SyncAccess(env).log()
    want = [(code, port, flow) for code, port, flow in env.model.errors]
    env.check([e[1:] for e in entries] == want, f"error log {entries}, model {want}")


# Back and forth in steps of 4 to 40 cycles, a few hundred ns off the grid
STEPS = [-(4 * 4_096 + 137), 4 * 4_096 + 137, -(17 * 4_096 - 251), 17 * 4_096 - 251,
         -(40 * 4_096 + 288), 40 * 4_096 + 288]


@cocotb.test()
async def frames_across_backward_and_forward_steps(dut):
    env = await bring_up(dut, seed=74, budget=110_000, icycle=4_096)
    grid = Grid(env, 4_096)
    await add_unicast(env, station(0x890), 1 << 9)
    bursts = Bursts(env, station(0x890))

    # Frames start every 96 ns. The bursts start 0, 32 or 64 ns later
    # against their points in turn, so each backward step meets the frames
    # in another phase.
    def around(label, lead):
        return lambda point: bursts.start_at(grid.local(point - lead), label,
                                             grid.local(point))

    # forward by 1,100 cycles first, so the backward steps stay above zero
    for i, step in enumerate([1_100 * 4_096 + 173] + STEPS):
        label = f"step {step:+,} ns"
        await grid.step(step, label, around=around(label, BURST_LEAD_NS - 32 * (i % 3)))
        await bursts.wait()
    await settle(env, 5_000)
    env.scoreboard()
    bursts.report()
    await check_counts(env, bursts)
    await env.check_all_counters()
    env.finish()


@cocotb.test()
async def frames_across_icycle_length_writes(dut):
    env = await bring_up(dut, seed=75, budget=110_000, icycle=4_096)
    grid = Grid(env, 4_096)
    await add_unicast(env, station(0x891), 1 << 9)
    bursts = Bursts(env, station(0x891))
    await grid.step(1_100 * 4_096 + 173, "step +4,505,773 ns")
    length = 4_096
    for new in (1_000_000, 4_096, 1_000_000, 4_096, 6_151, 4_096):
        label = f"ICYCLE_LEN {length:,} -> {new:,} ns"
        bursts.start(label, env.cluster_ns() + BURST_LEAD_NS)
        await ClockCycles(dut.clk, int(BURST_LEAD_NS / CORE_NS))
        await env.configure(icycle_len=new)
        grid.length = length = new
        await bursts.wait()
        await grid.check_number(f"after {label}")
    await settle(env, 5_000)
    env.scoreboard()
    bursts.report()
    await check_counts(env, bursts)
    await env.check_all_counters()
    env.finish()


@cocotb.test()
async def frames_across_coldstart_loads(dut):
    # With CS_EN and no master sending, the unit loads cluster time 0 in
    # cycle 0 whenever its listen timeout ends, here every fourth cycle. Its
    # coldstart frames leave on port 0 only.
    cfg = sync_config(masters=0x7, ports=0x1, cs_en=True, listen=2)
    length = cfg.icycle_len
    env, run = await bring_up_sync(dut, seed=76, budget=130_000, cfg=cfg)
    grid = Grid(env, length)
    await add_unicast(env, station(0x892), 1 << 9)
    bursts = Bursts(env, station(0x892))
    step = 1_100 * length + 173
    await grid.step(step, f"step {step:+,} ns")
    run.model_to_now()
    run.switch.tb.off += step
    await run.enable()

    # the sync model, run ahead on a copy, gives the time of each load
    ahead = copy.deepcopy(run.net)
    ahead.run_until(env.cluster_ns() + 14 * length)
    loads = [t for t, state in ahead.switches["dut"].states if state == sm.CS_SENT][:3]
    env.check(len(loads) == 3, f"the model loads at {loads}, expected three loads")
    for i, t_load in enumerate(loads):
        label = f"load {i + 1} at {t_load:,.0f} ns"
        env.model.load_offset(t_load, -t_load)
        await env.wait_until(t_load - BURST_LEAD_NS)
        bursts.start(label, t_load)
        await env.wait_until(t_load + 2_000)
        number = await env.read("REG_ICYCLE_NUM")
        env.check(number == 0, f"ICYCLE_NUM {number} 2,000 ns after {label}, expected 0")
        await bursts.wait()
    run.model_to_now()

    await settle(env, 5_000)
    env.scoreboard(ports=[9])
    bursts.report()
    coldstarts = [x for _, x, _ in pcf_wire(env, 0) if x.ptype == sm.CS]
    env.log.info("%d coldstart frames on port 0", len(coldstarts))
    await check_counts(env, bursts)
    run.model_to_now()
    env.check(not run.switch.log, f"sync model log {run.switch.log}, expected none")
    await run.check_counters(names=("SYNC_STATE",))
    # the unit's own frames enter through port 10
    sent = len(env.seen[0])
    await env.check_all_counters({("CEV_TX_OK", 0): (sent, sent),
                                  ("CEV_RX_OK", 10): (sent, sent)})
    env.finish()


# Old frames

FAST_RATE_NS = 255
RATE_SETTLE_CYCLES = 4_000


@cocotb.test()
async def frames_older_than_three_cycles_are_dropped(dut):
    # Nothing at the pins holds a receive FIFO back for three cycles of
    # 4,096 ns, so the test raises TB_RATE to 255 ns per core cycle instead.
    # A 1G frame's key then ends over five cycles after its start, and every
    # frame is older than the switch tells at its lookup. The model keeps
    # the nominal rate, so the frames are counted here.
    env = await bring_up(dut, seed=77, budget=60_000, icycle=4_096)
    await add_unicast(env, station(0x893), 1 << 2)
    key_ns = (8 + am.P["KEY_BYTES"]) * 8.0 / CORE_NS * FAST_RATE_NS
    age = int(key_ns // 4_096)
    env.check(age > 3, f"the key ends {key_ns:.0f} ns after the start, only {age} cycles")

    def send(numbers):
        for n in numbers:
            payload = n.to_bytes(2, "big") + frames.filler(n, 44)
            env.send(1, frames.build(station(0x893), station(0x11), payload=payload, length=60),
                     model=False)

    # The port time copies follow a new rate through their frequency loop,
    # so each rate is given time to settle before the frames that need it.
    send(range(0, 4))
    await env.idle_sources()
    await env.write("REG_TB_RATE_LO", 0)
    await env.write("REG_TB_RATE_HI", FAST_RATE_NS)
    await ClockCycles(dut.clk, RATE_SETTLE_CYCLES)
    send(range(4, 12))
    await env.idle_sources()
    await ClockCycles(dut.clk, 200)
    await env.set_rate()
    await ClockCycles(dut.clk, RATE_SETTLE_CYCLES)
    send(range(12, 16))
    await env.idle_sources()
    await ClockCycles(dut.clk, 1_000)

    numbers = sorted(int.from_bytes(s.data[14:16], "big") for s in env.seen[2])
    want = list(range(0, 4)) + list(range(12, 16))
    env.check(numbers == want, f"frames {numbers} on port 2, expected {want}")
    for name, port, count in (("CEV_RX_OK", 1, 8), ("CEV_TX_OK", 2, 8), ("CEV_RX_DROP", 1, 8),
                              ("CEV_RX_ABORT", 1, 0)):
        got, _ = await env.read_counter(am.P[name], port)
        env.check(got == count, f"{name[4:]}[{port}] = {got}, expected {count}")
    lost = await env.read("REG_CNT_LOST")
    env.check(lost == 0, f"CNT_LOST {lost}, expected 0")
    entries = await SyncAccess(env).log()
    env.check(not entries, f"error log {entries}, expected empty")
    env.finish()
