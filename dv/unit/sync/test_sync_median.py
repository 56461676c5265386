"""Fault-tolerant median of the synchronization unit against its own
Python implementation of the specification's table."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

DEV_W = 32
DEV_MIN = -(1 << (DEV_W - 1))
DEV_MAX = (1 << (DEV_W - 1)) - 1
ENTRIES = 16


def dropped(k):
    """Values dropped at each end for k deviations."""
    if k <= 2:
        return 0
    if k <= 4:
        return 1
    return 2


def expected_median(values):
    """Average of the two middle extremes, halved by an arithmetic shift."""
    v = sorted(values)
    k = len(v)
    f = dropped(k)
    return (v[f] + v[k - 1 - f]) >> 1


def to_signed(x):
    x &= (1 << DEV_W) - 1
    return x - (1 << DEV_W) if x >> (DEV_W - 1) else x


class MedianTb:
    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        dut = self.dut
        dut.median_clear.value = 0
        dut.median_insert.value = 0
        dut.median_value.value = 0
        dut.median_take.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2778, unit="ps").start())
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def window(self, values, gaps=None, clear_with_first=False):
        """Clear, insert the values one per cycle (or with gaps), take the
        median and return (count, median) as read from the module."""
        dut = self.dut
        await FallingEdge(dut.clk)
        if not clear_with_first or not values:
            dut.median_clear.value = 1
            await FallingEdge(dut.clk)
            dut.median_clear.value = 0
        for n, value in enumerate(values):
            dut.median_clear.value = 1 if (clear_with_first and n == 0) else 0
            dut.median_insert.value = 1
            dut.median_value.value = value & ((1 << DEV_W) - 1)
            await FallingEdge(dut.clk)
            dut.median_insert.value = 0
            dut.median_clear.value = 0
            for _ in range(gaps[n] if gaps else 0):
                await FallingEdge(dut.clk)
        dut.median_take.value = 1
        await FallingEdge(dut.clk)
        dut.median_take.value = 0
        assert int(dut.median_valid.value) == 0, "median_valid one cycle after take"
        await FallingEdge(dut.clk)
        assert int(dut.median_valid.value) == 1, "median_valid missing two cycles after take"
        count = int(dut.median_count.value)
        result = to_signed(int(dut.median_result.value))
        await FallingEdge(dut.clk)
        assert int(dut.median_valid.value) == 0, "median_valid longer than one cycle"
        return count, result

    async def check(self, values, **kwargs):
        count, result = await self.window(values, **kwargs)
        assert count == len(values), f"count {count}, expected {len(values)} for {values}"
        if values:
            exp = expected_median(values)
            assert result == exp, f"median {result}, expected {exp} for {values}"


def edge_sets(rng):
    """Edge windows for every count: equal values, extremes, negatives."""
    sets = []
    for k in range(1, ENTRIES + 1):
        sets.append([0] * k)
        sets.append([-1] * k)
        sets.append([DEV_MAX] * k)
        sets.append([DEV_MIN] * k)
        sets.append([DEV_MIN if n % 2 else DEV_MAX for n in range(k)])
        sets.append(list(range(k)))
        sets.append(list(range(k, 0, -1)))
        sets.append([-n for n in range(k)])
        sets.append([rng.choice([DEV_MIN, DEV_MAX, -1, 0, 1]) for _ in range(k)])
        sets.append([7] * (k // 2) + [-7] * (k - k // 2))
        # two odd values that halve to a fraction, so the shift rounds down
        sets.append([-3] + [2] * (k - 1) if k > 1 else [-3])
    return sets


@cocotb.test()
async def median_every_count_edges(dut):
    """Every count 1 to 16 with equal, extreme, negative and ordered values."""
    tb = MedianTb(dut)
    await tb.start()
    rng = random.Random(11)
    for values in edge_sets(rng):
        await tb.check(values)


@cocotb.test()
async def median_every_count_random(dut):
    """Random values of every count, spread over the full range and over a
    narrow one, with and without idle cycles between inserts."""
    tb = MedianTb(dut)
    await tb.start()
    rng = random.Random(23)
    for k in range(1, ENTRIES + 1):
        for rep in range(12):
            if rep % 3 == 0:
                values = [rng.randint(DEV_MIN, DEV_MAX) for _ in range(k)]
            elif rep % 3 == 1:
                values = [rng.randint(-256 * 500, 256 * 500) for _ in range(k)]
            else:
                values = [rng.randint(-4, 4) for _ in range(k)]
            gaps = [rng.choice([0, 0, 1, 3]) for _ in range(k)] if rep % 2 else None
            await tb.check(values, gaps=gaps)


@cocotb.test()
async def median_empty_and_clear(dut):
    """A take with nothing inserted gives count zero, a clear in the cycle
    of the first insert keeps that insert, and back-to-back windows do not
    mix."""
    tb = MedianTb(dut)
    await tb.start()
    count, _ = await tb.window([])
    assert count == 0, f"count {count} after a clear with no insert"
    rng = random.Random(5)
    for k in range(1, ENTRIES + 1):
        values = [rng.randint(-1000, 1000) for _ in range(k)]
        await tb.check(values, clear_with_first=True)
    # a window full of large values, then a small window
    await tb.check([DEV_MAX - n for n in range(ENTRIES)])
    await tb.check([-5, 3])


@cocotb.test()
async def median_more_than_sixteen(dut):
    """More than sixteen inserts keep the count at 16 and drop two values
    at each end of all of them."""
    tb = MedianTb(dut)
    await tb.start()
    rng = random.Random(31)
    for extra in (1, 1, 2, 4, 8):
        values = [rng.randint(-10000, 10000) for _ in range(ENTRIES + extra)]
        count, result = await tb.window(values)
        assert count == ENTRIES, f"count {count} after {len(values)} inserts"
        v = sorted(values)
        exp = (v[2] + v[len(v) - 3]) >> 1
        assert result == exp, f"median {result}, expected {exp} for {values}"
