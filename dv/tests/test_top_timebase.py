"""The integration cycle grid after a change of ICYCLE_LEN and after large
offset steps, with TT disabled."""

from cocotb.triggers import ClockCycles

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

    async def step(self, step_ns, label):
        """Request a register step in the first half of a cycle and check
        that it takes effect at that cycle's correction point, not before,
        and that the cycle number follows at once."""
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
