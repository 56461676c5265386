"""Reference models of the two RAM wrappers and of their macro mapping.

Read data appears one cycle after the address and is held until the next
read. A word never written reads as unknown (None).
"""

import math


class SinglePortRam:
    """One read or one write per cycle."""

    def __init__(self, depth):
        self.depth = depth
        self.mem = {}
        self.rdata = None

    def cycle(self, en, we, addr, wdata):
        if not en or addr >= self.depth:
            return
        if we:
            self.mem[addr] = wdata
        else:
            self.rdata = self.mem.get(addr)


class TwoPortRam:
    """One read and one write per cycle; a read of the address written in
    the same cycle returns the old contents."""

    def __init__(self, depth):
        self.depth = depth
        self.mem = {}
        self.rdata = None

    def cycle(self, rd_en, rd_addr, wr_en, wr_addr, wr_data):
        if rd_en:
            self.rdata = self.mem.get(rd_addr) if rd_addr < self.depth else None
        if wr_en and wr_addr < self.depth:
            self.mem[wr_addr] = wr_data


# ASAP7 macro shapes the wrappers may use: depth, width and the LEF size in
# micrometres. A tiling costs its footprint with a 2 um halo on every side,
# rounded to the square micrometre; the first shape listed wins a tie.
SP_MACROS = {
    "fakeram7_256x256": (256, 256, 33.25, 84.0),
    "fakeram_256x128": (256, 128, 16.72, 84.0),
    "fakeram_256x64": (256, 64, 16.72, 42.0),
    "fakeram7_256x32": (256, 32, 8.36, 42.0),
    "fakeram7_2048x39": (2048, 39, 20.33, 166.6),
}
TP_MACROS = {
    "fakeregfile_128x64": (128, 64, 8.36, 33.6),
    "fakeregfile_64x64": (64, 64, 8.36, 28.0),
    "fakeregfile_32x46": (32, 46, 6.08, 16.8),
}
HALO = 2.0
FLOP_LIMIT = 4096


def macro_map(kind, depth, width):
    """(macro name, banks, columns) for a RAM, or None when it stays flops."""
    if depth * width <= FLOP_LIMIT:
        return None
    best = None
    for name, (mdepth, mwidth, x, y) in (SP_MACROS if kind == "sp" else TP_MACROS).items():
        banks = math.ceil(depth / mdepth)
        cols = math.ceil(width / mwidth)
        cost = banks * cols * round((x + 2 * HALO) * (y + 2 * HALO))
        if best is None or cost < best[0]:
            best = (cost, name, banks, cols)
    return best[1:]
