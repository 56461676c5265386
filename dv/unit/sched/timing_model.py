"""Reference model of the schedule rules and the time base formulas of the
timing unit document, and the table formats the tests write."""

TBL_SCHED = 3
OP_READ, OP_WRITE = 0, 1
TBL_OK, TBL_ERROR = 0, 3
KIND_DISPATCH, KIND_RELEASE, KIND_LIST = 0, 1, 2
SLOTS = 12
ISSUE_MAX_CYCLES = 24
LEAD_CYCLES = 128
MASK40 = (1 << 40) - 1
MASK64 = (1 << 64) - 1


def entry_word(port, flow, index, offset, plog2=0):
    return offset | (index << 32) | (flow << 39) | (port << 49) | (plog2 << 53)


def desc_word(base, count):
    return base | (count << 12)


def sched_addr(bank, kind, index):
    return (bank << 14) | (kind << 12) | index


def list_index(kind, port):
    return (kind << 4) | port


def lead_ns(rate):
    return (rate << 7) >> 32


def sev_fields(word):
    return {
        "port": word & 0xF,
        "flow": (word >> 4) & 0x3FF,
        "kind": (word >> 14) & 1,
        "cycle": (word >> 15) & 0xFFFF,
        "launch": (word >> 31) & MASK40,
    }


class Schedule:
    """One bank's lists: {(kind, port): [(index, offset, flow, plog2), ...]}"""

    def __init__(self):
        self.lists = {}

    def add(self, kind, port, index, offset, flow, plog2=0):
        self.lists.setdefault((kind, port), []).append((index, offset, flow, plog2))

    def sorted(self):
        for key in self.lists:
            self.lists[key].sort()
        return self

    def events(self, cluster_cycle, k, icycle_len):
        """Expected events of one cluster cycle: launch ns, port, flow, kind, SEV_CYCLE."""
        out = []
        for (kind, port), entries in self.lists.items():
            for index, offset, flow, plog2 in entries:
                m = cluster_cycle * (1 << k) + index
                launch = m * icycle_len + offset
                period = m & ~((1 << plog2) - 1)
                out.append({"launch": launch, "port": port, "flow": flow, "kind": kind,
                            "cycle": period & 0xFFFF})
        return out


def correction_point_local(cycle_start_ns, icycle_len, offset_q16):
    """Local time (48.16) at which an armed step takes effect."""
    return ((cycle_start_ns << 16) + ((icycle_len >> 1) << 16) - offset_q16) & MASK64


def wire_ns(length, ten_g):
    if ten_g:
        return ((length + 32) * 52429 + 0xFFFF) >> 16
    return (length + 24) * 8
