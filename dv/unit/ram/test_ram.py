"""RAM wrapper tests: random traffic and a full sweep on both wrappers at
one shape, checked every cycle against the Python RAM models."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from ram_model import SinglePortRam, TwoPortRam, macro_map


class RamTb:
    def __init__(self, dut):
        self.dut = dut
        self.width = len(dut.sp_wdata)
        self.addr_w = len(dut.sp_addr)
        self.depth = int(os.environ.get("RAM_DEPTH", 1 << self.addr_w))
        self.sp = SinglePortRam(self.depth)
        self.tp = TwoPortRam(self.depth)
        self.cycles = 0
        self.checks = 0
        self.last_wr = 0
        self.hot = self.hot_addresses()

    def hot_addresses(self):
        """Both ends, and both sides of every boundary of the macro banks."""
        hot = {0, 1, self.depth - 1, self.depth - 2}
        for kind in ("sp", "tp"):
            mapped = macro_map(kind, self.depth, self.width)
            if mapped:
                rows = -(-self.depth // mapped[1])
                rows = 1 << (rows - 1).bit_length()
                for bank in range(1, mapped[1]):
                    hot.update({bank * rows - 1, bank * rows})
        return sorted(a for a in hot if 0 <= a < self.depth)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for sig in (dut.sp_en, dut.sp_we, dut.sp_addr, dut.sp_wdata, dut.tp_rd_en,
                    dut.tp_rd_addr, dut.tp_wr_en, dut.tp_wr_addr, dut.tp_wr_data):
            sig.value = 0
        await FallingEdge(dut.clk)

    def pick_addr(self):
        if random.random() < 0.4:
            return random.choice(self.hot)
        return random.randrange(self.depth)

    def data(self):
        choice = random.random()
        if choice < 0.1:
            return 0
        if choice < 0.2:
            return (1 << self.width) - 1
        return random.getrandbits(self.width)

    def check(self, name, sig, expected):
        if expected is None:
            return
        value = sig.value
        assert value.is_resolvable, (
            f"cycle {self.cycles}: {name} is {value}, expected {expected:#x}")
        got = value.to_unsigned()
        assert got == expected, (
            f"cycle {self.cycles}: {name} is {got:#x}, expected {expected:#x}")
        self.checks += 1

    async def cycle(self, sp_op=None, tp_op=None):
        """Checks the outputs of the last edge, then drives one cycle.
        sp_op is (en, we, addr, data); tp_op is (rd_en, rd_addr, wr_en,
        wr_addr, wr_data)."""
        dut = self.dut
        self.check("sp_rdata", dut.sp_rdata, self.sp.rdata)
        self.check("tp_rd_data", dut.tp_rd_data, self.tp.rdata)
        sp_op = sp_op or (0, 0, 0, 0)
        tp_op = tp_op or (0, 0, 0, 0, 0)
        dut.sp_en.value, dut.sp_we.value, dut.sp_addr.value, dut.sp_wdata.value = sp_op
        (dut.tp_rd_en.value, dut.tp_rd_addr.value, dut.tp_wr_en.value,
         dut.tp_wr_addr.value, dut.tp_wr_data.value) = tp_op
        self.sp.cycle(*sp_op)
        self.tp.cycle(*tp_op)
        if tp_op[2]:
            self.last_wr = tp_op[3]
        self.cycles += 1
        await FallingEdge(dut.clk)

    def random_sp(self):
        choice = random.random()
        if choice < 0.45:
            return (1, 0, self.pick_addr(), self.data())
        if choice < 0.85:
            return (1, 1, self.pick_addr(), self.data())
        return (0, random.getrandbits(1), self.pick_addr(), self.data())

    def random_tp(self):
        rd_en = int(random.random() < 0.6)
        wr_en = int(random.random() < 0.6)
        wr_addr = self.pick_addr()
        choice = random.random()
        if choice < 0.2:
            rd_addr = wr_addr
        elif choice < 0.4:
            rd_addr = self.last_wr
        else:
            rd_addr = self.pick_addr()
        return (rd_en, rd_addr, wr_en, wr_addr, self.data())


async def setup(dut):
    tb = RamTb(dut)
    await tb.start()
    dut._log.info(f"shape {tb.depth} x {tb.width}, address {tb.addr_w} bits, "
                  f"single-port {macro_map('sp', tb.depth, tb.width)}, "
                  f"two-port {macro_map('tp', tb.depth, tb.width)}")
    return tb


@cocotb.test()
async def test_random(dut):
    """Random reads, writes and idle cycles on both wrappers at once, with
    many reads of the address written in the same or the previous cycle."""
    tb = await setup(dut)
    for _ in range(int(os.environ.get("RAM_CYCLES", 4000))):
        await tb.cycle(tb.random_sp(), tb.random_tp())
    for _ in range(3):
        await tb.cycle()
    dut._log.info(f"{tb.cycles} cycles, {tb.checks} checks")
    assert tb.checks > tb.cycles // 2


@cocotb.test()
async def test_sweep(dut):
    """Every word written, then read back in order, so every macro, bank
    and column is reached. The two-port wrapper reads each word in the
    cycle after its write and once more after a write to the next word."""
    tb = await setup(dut)
    words = [tb.data() for _ in range(tb.depth)]
    for addr in range(tb.depth):
        back = max(addr - 1, 0)
        await tb.cycle((1, 1, addr, words[addr]), (addr > 0, back, 1, addr, words[addr]))
    for addr in range(tb.depth):
        await tb.cycle((1, 0, addr, 0), (1, addr, 0, 0, 0))
        if addr % 7 == 3:
            await tb.cycle()
    for _ in range(3):
        await tb.cycle()
    dut._log.info(f"{tb.cycles} cycles, {tb.checks} checks")
    assert tb.checks >= 2 * tb.depth


@cocotb.test()
async def test_hold(dut):
    """Read data stays put through idle cycles, writes to the same word and
    reads of other words on the other wrapper."""
    tb = await setup(dut)
    for addr in tb.hot:
        await tb.cycle((1, 1, addr, tb.data()), (0, 0, 1, addr, tb.data()))
    for addr in tb.hot:
        await tb.cycle((1, 0, addr, 0), (1, addr, 0, 0, 0))
        for _ in range(random.randint(1, 4)):
            await tb.cycle((random.getrandbits(1), 1, addr, tb.data()),
                           (0, addr, random.getrandbits(1), addr, tb.data()))
    await tb.cycle()
    dut._log.info(f"{tb.cycles} cycles, {tb.checks} checks")
    assert tb.checks > 0


@cocotb.test()
async def test_build(dut):
    """The wrappers hold the macros of the expected mapping in the macro
    build (RAM_BUILD=macros) and flops otherwise."""
    tb = await setup(dut)
    macros = os.environ.get("RAM_BUILD", "flops") == "macros"
    for kind, wrapper in (("sp", dut.u_sp), ("tp", dut.u_tp)):
        mapped = macro_map(kind, tb.depth, tb.width) if macros else None
        if mapped is None:
            assert wrapper["g_flops"] is not None
            continue
        name, banks, cols = mapped
        scope = wrapper["g_macros"]
        count = 0
        for bank in range(banks):
            for col in range(cols):
                macro = scope.g_bank[bank].g_col[col].g_tile.u_macro
                assert macro._def_name == name, f"{kind}: {macro._def_name}, expected {name}"
                count += 1
        dut._log.info(f"{kind}: {count} x {name}")
