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


def schedule_event_fields(word):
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


MIN_STORED = 60


def wire_ns(length, ten_g):
    """Wire time of a stored length; the transmit MAC pads short frames to 60."""
    length = max(length, MIN_STORED)
    if ten_g:
        return ((length + 32) * 52429 + 0xFFFF) >> 16
    return (length + 24) * 8


# Egress rules of the timing unit document

HOST_PORT = 10
EG_START_NS = 512
CEV_TX_OK, CEV_TX_ABORT = 17, 19


def qe_fields(qe):
    """Queue entry layout of the commit stage (head, length, flags, source, reason)."""
    return {"head": qe & 0x7FF, "len": qe >> 11 & 0x7FF, "tag_set": qe >> 22 & 1,
            "tag_kind": qe >> 23 & 1, "tc_add": qe >> 24 & 1, "vlan": qe >> 25 & 1,
            "src": qe >> 26 & 0xF, "reason": qe >> 30 & 3}


def header_word(qe, port, tt=False, launch=0):
    """Transmit header word: launch fields only for TT on a network port, the rest
    copied from the entry, every other bit zero."""
    f = qe_fields(qe)
    launch_en = 1 if tt and port != HOST_PORT else 0
    word = (launch & MASK40) if launch_en else 0
    word |= launch_en << 40 | f["tag_set"] << 41 | f["tag_kind"] << 42 | f["tc_add"] << 43
    word |= f["vlan"] << 44 | f["src"] << 48 | f["reason"] << 52
    return word


def tx_ok_value(length, port):
    return length if port == HOST_PORT else max(length, MIN_STORED) + 4


def counter_event_fields(word):
    return {"code": word & 0x1F, "index": word >> 5 & 0x3FF, "value": word >> 15 & 0xFFFF}


def guard_window(free_ns, now_ns, length, ten_g):
    """Projected start and end of a frame other than TT picked at now_ns."""
    start = max(free_ns, now_ns + EG_START_NS)
    return start, start + wire_ns(length, ten_g)


def outside_window(start, end, win_start, win_end):
    """Timely block: a race, RC or BE frame ends by the window start or starts at
    or after its end."""
    return end <= win_start or start >= win_end


def table_status(op, addr, wdata=0, active_bank=0, pending=False, banks_in_use=()):
    """Answer of the schedule engine to one table command."""
    if op not in (OP_READ, OP_WRITE) or addr >> 15 & 1:
        return TBL_ERROR
    bank, kind, index = addr >> 14 & 1, addr >> 12 & 3, addr & 0xFFF
    if kind == KIND_DISPATCH:
        in_range = index < 2048
    elif kind == KIND_RELEASE:
        in_range = index < 1024
    elif kind == KIND_LIST:
        in_range = index < 32 and (index & 0xF) < 11
    else:
        in_range = False
    if not in_range:
        return TBL_ERROR
    if op == OP_READ:
        return TBL_OK
    if bank == active_bank or pending or bank in banks_in_use:
        return TBL_ERROR
    if kind == KIND_LIST:
        region = 1024 if index >> 4 & 1 else 2048
        if (wdata & 0xFFF) + (wdata >> 12 & 0xFFF) > region:
            return TBL_ERROR
    return TBL_OK


def local_step_q16(rate):
    """Local time advances by the rate every core cycle; tb_local shows 16 of its
    32 fraction bits, so one cycle's step is one of these two values."""
    return {rate >> 16, (rate >> 16) + 1}
