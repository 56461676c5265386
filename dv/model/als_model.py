"""Transaction-level reference model of the switch.

The model is fed frames with their start and end times in cluster time
(ns) and predicts, per egress port, every frame with its bytes, copy kind,
class, earliest start and, for scheduled copies, the launch time. It also
keeps every counter and error log event. Time moves forward only through
run_until(), which processes lookups, commits, schedule events and the
egress picks of every port in time order.
"""

import bisect
import copy
import heapq
from collections import Counter, deque

import frames
from vh import INCLUDE, P, load_vh

EVENTS = load_vh([INCLUDE / "als_events.vh"])

ALL = (1 << P["ALL_PORTS"]) - 1
HOST = P["HOST_PORT"]
NET_PORTS = P["NET_PORTS"]
CLASS_NAMES = {P["CLASS_BE"]: "BE", P["CLASS_RC"]: "RC", P["CLASS_TT"]: "TT",
               P["CLASS_PCF"]: "PCF"}
QTYPE_OF_CLASS = {P["CLASS_BE"]: P["QTYPE_BE"], P["CLASS_RC"]: P["QTYPE_RC"],
                  P["CLASS_PCF"]: P["QTYPE_PCF"], P["CLASS_TT"]: P["QTYPE_RACE"]}
# Egress pick order: PCF, then scheduled TT (handled by the gate), race, RC, BE
PICK_ORDER = [P["QTYPE_PCF"], P["QTYPE_RACE"], P["QTYPE_RC"], P["QTYPE_BE"]]

CORE_NS = 1000.0 / 360.0

# Egress pipeline, from the timing, buffer and port pages: a read answers
# RD_LATENCY (3) cycles after its grant, a beat crosses a FIFO in 3 to 4
# cycles of the reading side, a launch request is picked 4 cycles after it
# becomes the oldest, and released cells are free 2 cycles after the release.
# The grant wait and the hand-on of the reference are estimates.
READ_NS = (3 + 2) * CORE_NS
CROSSING_CYCLES = 3.5
TTQ_PICK_NS = 4 * CORE_NS
EG_HANDOFF_NS = 2 * CORE_NS
RELEASE_NS = 3 * CORE_NS

# Receive pipeline, from the port and buffer system pages: the MAC holds four
# bytes back to strip the FCS, a beat crosses the receive FIFO in 3 to 4 core
# cycles, and an accounting request is answered in 3 cycles plus one for each
# competing port. The MAC's own two port cycles, the one cycle to raise a
# request, the one competing port and the 14 cycles from the 24th byte to the
# charge of the class (the page's worst case is 32) are estimates.
RX_MAC_PORT_CYCLES = 2
RX_CROSSING_NS = 3.5 * CORE_NS
RX_REQUEST_NS = 1 * CORE_NS
ACCOUNT_NS = 4 * CORE_NS
CLASS_CHARGE_NS = 14 * CORE_NS
FREE_CHAIN_NS = 3 * CORE_NS
# A frame the model has not heard of yet has not ended. It can be as long as
# the longest frame the tests send (giants below 1,600 bytes), and a host
# frame may be stretched by the ingress holding tready low; both bounds are
# estimates.
LONGEST_WIRE_BYTES = 8 + 1600 + 4
HOST_LONGEST_NS = 4000.0
REPORT_SLACK_NS = 100.0
# With a watch on the buffer's counts, a charge is judged against every
# count in force from this long before the model's estimate of its cycle to
# this long after it. A decision that differs inside that span is the
# design's to make, and its outcome is taken from its ingress event.
CHARGE_EARLY_NS = 30 * CORE_NS
CHARGE_LATE_NS = 30 * CORE_NS
# Cells short of R_p that the pre-class reserves can hold back at most,
# with every ingress holding its spare
UNUSED_PRE_MOST = P["GMII_PORTS"] * (P["PRE_RSV_1G"] - 1) + 3 * (P["PRE_RSV_FAST"] - 1)
# An ingress event that has not come this long after the frame's end is
# missing
EVENT_WAIT_NS = 20_000.0
# A copy is admitted within this long of its frame's ingress event, and a
# refusal is counted within the second span
ADMIT_NS = 30 * CORE_NS
ADMIT_EVENT_NS = 60 * CORE_NS
ADMITS_KEPT_NS = 200_000.0
# A TT commit and a schedule event of its flow and period whose times in the
# model lie within this span are taken in the order they started in the
# commit stage, because the model only estimates both times
TT_ORDER_NS = 60 * CORE_NS

# After a step, a load or a length write the old grid stays in force until
# the time base has derived the new one, within 64 core cycles. A frame's
# lookup can come up to LOOKUP_LAG_NS after the model's key time (an
# estimate), so a frame looked up near a change may meet either grid.
GRID_SETTLE_NS = 64 * CORE_NS
LOOKUP_LAG_NS = 64 * CORE_NS
# The switch tells the arrival cycle of a frame that started in the current
# integration cycle or in one of this many before it
ARRIVAL_CYCLES_BACK = 3

# Counter codes by what their index names
PORT_CODES = ["CEV_RX_OK", "CEV_RX_FCS", "CEV_RX_SYMBOL", "CEV_RX_RUNT", "CEV_RX_GIANT",
              "CEV_RX_ABORT", "CEV_RX_DISABLED", "CEV_TT_MISS", "CEV_TX_OK", "CEV_TX_LATE",
              "CEV_TX_ABORT", "CEV_LOOKUP_MISS", "CEV_RX_DROP"]
CLASS_CODES = ["CEV_RX_NOCELL"]
QUEUE_CODES = ["CEV_QUEUE_FULL"]
FLOW_CODES = ["CEV_FLOW_MAXLEN", "CEV_FLOW_ACCEPT", "CEV_FLOW_DUP", "CEV_FLOW_STALE",
              "CEV_FLOW_WINDOW", "CEV_FLOW_POLICED", "CEV_FLOW_OVERDUE", "CEV_FLOW_LATE"]
SUM_CODES = ["CEV_RX_OK", "CEV_TX_OK"]


def port_byte_ns(port):
    if port < P["FIRST_XGMII_PORT"]:
        return 8.0
    if port < HOST:
        return 0.8
    return CORE_NS / 8.0


def launch_late_bounds(port, error_ns):
    """TX_LATE events of one launch on a network port that started error_ns
    after its launch time in cluster time: (fewest, most). The launch gate
    counts a start more than half a port period after the launch time as
    its copy of cluster time sees it, and that copy is held within a
    quarter period, so a start more than a quarter period late may count
    and one more than three quarters late must."""
    period = port_byte_ns(port) * (1 if port < P["FIRST_XGMII_PORT"] else 8)
    return (int(error_ns > 0.75 * period), int(error_ns > 0.25 * period))


def xgmii_gap(stored_len, dic):
    """Gap after a frame on an XGMII transmit wire and the new deficit
    count, for a next frame that is ready when the gap ends."""
    k = max(stored_len, P["MIN_FRAME_STORED"]) % 4
    if k == 0:
        return 12, dic
    if dic + k <= 3:
        return 12 - k, dic + k
    return 16 - k, dic + k - 4


def xgmii_gap_bound(stored_len):
    """Longest gap the deficit rule gives after a frame of this length."""
    k = max(stored_len, P["MIN_FRAME_STORED"]) % 4
    return 12 if k == 0 else 16 - k


def wire_ns(port, stored_len, gap=None):
    """Time a frame holds the port: preamble, padded frame with FCS, gap.
    The XGMII gap follows the deficit count of the port, so without one
    the average of 12 bytes is taken."""
    if port == HOST:
        return -(-stored_len // 8) * CORE_NS
    wire_bytes = 8 + max(stored_len, P["MIN_FRAME_STORED"]) + P["FCS_BYTES"]
    wire_bytes += 12 if gap is None else gap
    return wire_bytes * port_byte_ns(port)


def port_cycle_ns(port):
    if port < P["FIRST_XGMII_PORT"]:
        return 8.0
    if port < HOST:
        return 6.4
    return CORE_NS


def longest_ns(port):
    """Longest time a frame can hold the receive side of port."""
    if port == HOST:
        return HOST_LONGEST_NS
    return LONGEST_WIRE_BYTES * port_byte_ns(port)


def charge_plan(port, t_sof, stored_len):
    """Times and sizes of the cell charges of a frame that starts on port at
    t_sof: the move of the cells it already holds to its class once the
    class is known, then one cell each time it moves into its spare."""
    stored_len = min(stored_len, P["MAX_FRAME_STORED"])
    cells = frames.cells(max(stored_len, 1))
    byte = port_byte_ns(port)
    if port == HOST:
        lead, held_back, mac = 0, 0, 0.0
    else:
        lead, held_back = 8, P["FCS_BYTES"]
        mac = RX_MAC_PORT_CYCLES * port_cycle_ns(port) + RX_CROSSING_NS

    def seen(byte_count):
        # the ingress has the beat that completes frame byte byte_count - 1
        beat_end = min(-(-byte_count // 8) * 8, stored_len)
        return t_sof + (lead + beat_end + held_back) * byte + mac

    move_request = seen(P["KEY_BYTES"]) + CLASS_CHARGE_NS - ACCOUNT_NS
    enter = [seen(64 * j + 1) + RX_REQUEST_NS for j in range(cells)]
    moved = 1 + sum(1 for j in range(1, cells) if enter[j] <= move_request)
    plan = [(move_request + ACCOUNT_NS, moved)]
    plan += [(enter[j] + ACCOUNT_NS, 1) for j in range(moved, cells)]
    return plan


def frame_ns(port, stored_len):
    """First preamble byte to the last FCS byte of a received frame."""
    return (8 + stored_len + P["FCS_BYTES"]) * port_byte_ns(port)


XGMII_IDLE = 0x07
XGMII_START = 0xFB
XGMII_TERMINATE = 0xFD
XGMII_ERROR = 0xFE


class XgmiiFrameIn:
    """One frame found on an XGMII receive wire. Positions count lanes from
    lane 0 of the first word. data runs from the byte after the start
    character to the last byte before the character that ended the frame.
    outcome is "received", or "either" for a start that the port may
    receive or drop."""

    def __init__(self, start, outcome):
        self.start = start
        self.outcome = outcome
        self.end = None
        self.data = bytearray()
        self.err = None

    @property
    def stored(self):
        """Frame bytes without preamble and FCS."""
        return bytes(self.data[7:-P["FCS_BYTES"]])

    def __repr__(self):
        return (f"XgmiiFrameIn(start={self.start} end={self.end} bytes={len(self.data)} "
                f"err={self.err} {self.outcome})")


def xgmii_receive(words):
    """Frames of an XGMII receive stream of (data, ctrl) words, with the
    receive rules of the interface: the end of each frame, its error and
    whether the gap before it lets the port receive it."""
    found = []
    frame = None
    ignoring = False
    last_end = None
    short_before = False
    for w, (data, ctrl) in enumerate(words):
        for lane in range(8):
            pos = 8 * w + lane
            byte = (data >> (8 * lane)) & 0xFF
            control = (ctrl >> lane) & 1
            start = control and byte == XGMII_START and lane in (0, 4)
            if frame is not None:
                if not control:
                    frame.data.append(byte)
                    continue
                frame.end = pos
                last_end = pos
                # four bytes or fewer after the delimiter
                short_before = len(frame.data) <= 7 + 4
                if byte == XGMII_TERMINATE:
                    body = bytes(frame.data[7:-4])
                    good = len(body) > 0 and frame.data[-4:] == frames.fcs(body)
                    frame.err = None if good else "fcs"
                else:
                    frame.err = "symbol"
                    ignoring = not start
                frame = None
                if start:
                    # a start inside a frame cuts it, and the new frame is received
                    frame = XgmiiFrameIn(pos, "either" if short_before else "received")
                    found.append(frame)
                continue
            if ignoring and control and byte in (XGMII_TERMINATE, XGMII_IDLE):
                ignoring = False
            if not start:
                continue
            ignoring = False
            outcome = "received"
            if last_end is not None and (short_before or (pos - last_end < 5 and lane == 0)):
                outcome = "either"
            frame = XgmiiFrameIn(pos, outcome)
            found.append(frame)
    return found


def guard_wire_ns(port, stored_len):
    """Wire time that egress's guard charges a frame of stored length, which
    is padded to the minimum frame as the MAC sends it."""
    charged = max(stored_len, P["MIN_FRAME_STORED"])
    if port < P["FIRST_XGMII_PORT"]:
        charged += P["EG_OVERHEAD_1G"]
        byte_q16 = P["EG_BYTE_Q16_1G"]
    else:
        # egress does not know the MAC's deficit count, so it charges the longest gap
        charged += 8 + P["FCS_BYTES"] + xgmii_gap_bound(stored_len)
        byte_q16 = P["EG_BYTE_Q16_10G"]
    return float(-(-charged * byte_q16 // 65536))


TIME_WRAP = 1 << 48


def wrapped_diff(a, b):
    """a - b for times kept modulo 2^48, as a signed number of ns."""
    d = (a - b) % TIME_WRAP
    return d - TIME_WRAP if d >= TIME_WRAP // 2 else d


def later_of(a, b):
    """The later of two times kept modulo 2^48."""
    return b if wrapped_diff(b, a) > 0 else a


# RC policing. The switch keeps at least the POLICE_KEPT passed RC frames of
# all flows looked up last, judges a frame only when its lookup comes within
# POLICE_LOOKUP_NS of its start, and clears a flow POLICE_CLEAR_NS after its
# latest passed frame.
POLICE_KEPT = 30
POLICE_LOOKUP_NS = 4096
POLICE_CLEAR_NS = 1 << 41


class PoliceState:
    """Passed frames of one RC flow in start order. No frame can be placed
    before the latest released start, so the frames up to it are folded
    into the TAT they leave (base) and starts holds the rest."""

    def __init__(self, t):
        self.starts = []
        self.base = None
        self.released = None
        self.latest = t

    def __repr__(self):
        return (f"PoliceState(base={self.base} released={self.released} "
                f"starts={self.starts})")

    def _place(self, t):
        i = len(self.starts)
        while i > 0 and wrapped_diff(self.starts[i - 1], t) > 0:
            i -= 1
        return i

    def fits(self, t, gap, burst):
        """The frame conforms in its place, and every later passed frame
        still conforms with it put there."""
        tau = (max(burst, 1) - 1) * gap
        i = self._place(t)
        tat = self.base
        for s in self.starts[:i]:
            tat = next_tat(tat, s, gap)
        for s in [t] + self.starts[i:]:
            if tat is not None and wrapped_diff(s + tau, tat) < 0:
                return False
            tat = next_tat(tat, s, gap)
        return True

    def tat(self, gap):
        tat = self.base
        for s in self.starts:
            tat = next_tat(tat, s, gap)
        return tat

    def insert(self, t):
        self.starts.insert(self._place(t), t)
        self.latest = later_of(self.latest, t)

    def release(self, start):
        if self.released is None or wrapped_diff(start, self.released) > 0:
            self.released = start

    def fold(self, gap):
        while self.starts and self.released is not None \
                and wrapped_diff(self.starts[0], self.released) <= 0:
            self.base = next_tat(self.base, self.starts.pop(0), gap)


def next_tat(tat, t, gap):
    """TAT after a conforming frame at t, with tat None for no frame before."""
    return ((t if tat is None else later_of(t, tat)) + gap) % TIME_WRAP


def in_mask(mask, port):
    return (mask >> port) & 1


def ports_of(mask):
    return [p for p in range(P["ALL_PORTS"]) if in_mask(mask, p)]


# Tables

class HashEntry:
    def __init__(self, dmac=0, vid=0, klass=P["CLASS_BE"], mask=0, flow=None, reason=0,
                 valid=True):
        self.dmac = frames.mac(dmac) if not isinstance(dmac, int) else dmac.to_bytes(6, "big")
        self.vid = vid
        self.klass = klass
        self.mask = mask
        self.flow = flow
        self.reason = reason
        self.valid = valid

    @property
    def key(self):
        return (self.vid << 48) | int.from_bytes(self.dmac, "big")

    def word(self):
        w = int.from_bytes(self.dmac, "big") << P["HE_DMAC_LSB"]
        w |= self.vid << P["HE_VID_LSB"]
        w |= int(self.valid) << P["HE_VALID_BIT"]
        w |= self.klass << P["HE_CLASS_LSB"]
        w |= self.mask << P["HE_MASK_LSB"]
        if self.flow is not None:
            w |= 1 << P["HE_FLOW_VALID_BIT"]
            w |= self.flow << P["HE_FLOW_LSB"]
        w |= self.reason << P["HE_REASON_LSB"]
        return w

    @classmethod
    def from_word(cls, w):
        def field(lsb, width):
            return (w >> lsb) & ((1 << width) - 1)
        e = cls(dmac=field(P["HE_DMAC_LSB"], 48), vid=field(P["HE_VID_LSB"], 12),
                klass=field(P["HE_CLASS_LSB"], 2), mask=field(P["HE_MASK_LSB"], 11),
                reason=field(P["HE_REASON_LSB"], 2), valid=bool(field(P["HE_VALID_BIT"], 1)))
        if field(P["HE_FLOW_VALID_BIT"], 1):
            e.flow = field(P["HE_FLOW_LSB"], 10)
        return e


def hash_buckets(key):
    byte = [(key >> (8 * i)) & 0xFF for i in range(8)]
    h0 = 0
    h1 = 0
    for i, b in enumerate(byte):
        h0 ^= b
        h1 ^= ((b << i) | (b >> (8 - i))) & 0xFF if i else b
    return h0, h1


class HashTable:
    """Two banks of buckets with four ways and the overflow CAM, placed as
    the lookup engine places them, so insert locations can be predicted."""

    def __init__(self):
        self.slots = [None] * (2 * P["HASH_BUCKETS"] * P["HASH_WAYS"] + P["HASH_CAM_ENTRIES"])
        # The model learns of a frame only once it has ended, so a lookup
        # can be processed after a later table change. Each change keeps the
        # entry it replaced, with the model's time, for lookups before it.
        self.clock = None
        self.history = []

    def places(self, key):
        h0, h1 = hash_buckets(key)
        ways = P["HASH_WAYS"]
        bank0 = [(0 << 10) | (h0 << 2) | w for w in range(ways)]
        bank1 = [(1 << 10) | (h1 << 2) | w for w in range(ways)]
        cam = [P["HASH_CAM_BASE"] + i for i in range(P["HASH_CAM_ENTRIES"])]
        return bank0, bank1, cam

    def find(self, key):
        bank0, bank1, cam = self.places(key)
        for i in bank0 + bank1 + cam:
            e = self.slots[i]
            if e is not None and e.valid and e.key == key:
                return i
        return None

    def lookup(self, key, at=None):
        """The entry of key, or the one in force at time `at`."""
        i = self.find(key)
        entry = None if i is None else self.slots[i]
        if at is not None:
            for when, changed, before in reversed(self.history):
                if when <= at:
                    break
                if changed == key:
                    entry = before
        return entry

    def _remember(self, key):
        if self.clock is not None:
            before = self.lookup(key)
            self.history.append((self.clock(), key, copy.copy(before)))

    def insert(self, entry):
        """Returns the place, or None when full."""
        self._remember(entry.key)
        entry.valid = True
        i = self.find(entry.key)
        if i is not None:
            self.slots[i] = entry
            return i
        bank0, bank1, cam = self.places(entry.key)
        used0 = sum(1 for i in bank0 if self.slots[i] is not None and self.slots[i].valid)
        used1 = sum(1 for i in bank1 if self.slots[i] is not None and self.slots[i].valid)
        order = []
        if used0 < len(bank0) or used1 < len(bank1):
            order = bank0 if used0 <= used1 else bank1
        for i in order + cam:
            if self.slots[i] is None or not self.slots[i].valid:
                self.slots[i] = entry
                return i
        return None

    def delete(self, key):
        self._remember(key)
        i = self.find(key)
        if i is not None:
            self.slots[i].valid = False
        return i


class FlowEntry:
    def __init__(self, max_len=P["MAX_FRAME_STORED"], win_start=0, win_end=0xFFFFFFFF,
                 period_log2=0, lag=0, tt_mask=0, race_mask=0, reserved=0, gap=0, burst=0):
        self.max_len = max_len
        self.win_start = win_start
        self.win_end = win_end
        self.period_log2 = period_log2
        self.lag = lag
        self.tt_mask = tt_mask
        self.race_mask = race_mask
        self.reserved = reserved
        self.gap = gap
        self.burst = burst

    def word(self, rc=False):
        w = self.max_len << P["FE_MAX_LEN_LSB"]
        if rc:
            w |= self.gap << P["FE_GAP_LSB"]
            w |= self.burst << P["FE_BURST_LSB"]
            w |= self.reserved << P["FE_RESERVED_LSB"]
            return w
        w |= self.win_start << P["FE_WIN_START_LSB"]
        w |= self.win_end << P["FE_WIN_END_LSB"]
        w |= self.period_log2 << P["FE_PERIOD_LOG2_LSB"]
        w |= self.lag << P["FE_LAG_BIT"]
        w |= self.tt_mask << P["FE_TT_MASK_LSB"]
        w |= self.race_mask << P["FE_RACE_MASK_LSB"]
        w |= self.reserved << P["FE_RESERVED_LSB"]
        return w


class SchedEntry:
    """One dispatch or release entry: port, flow, integration cycle inside
    the cluster cycle, and offset in ns inside that integration cycle."""

    def __init__(self, port, flow, cycle, offset, release=False, plog2=None):
        self.plog2 = plog2
        self.port = port
        self.flow = flow
        self.cycle = cycle
        self.offset = offset
        self.release = release

    def __repr__(self):
        kind = "release" if self.release else "dispatch"
        return f"{kind}(port={self.port} flow={self.flow} cycle={self.cycle} ofs={self.offset})"


class Config:
    """Register and table contents, with the reset values of the register map."""

    def __init__(self):
        self.port_en = ALL
        self.port_es = 0
        self.port_hold = 0
        self.port_shuffle = 0
        self.flood = [0x3FF & ~(1 << p) for p in range(P["ALL_PORTS"])]
        self.switch_mac = 0x020000000000
        self.pcf_etype = P["ETYPE_PCF_DEFAULT"]
        self.rtag_etype = P["ETYPE_RTAG_DEFAULT"]
        self.pcf_to_host = False
        self.rate = 0x2_C71C71C7               # ns per core cycle, 8.32
        self.icycle_len = 1_000_000            # ns
        self.cluster_log2 = 0
        self.tt_en = False
        self.seq_window = 16
        self.seq_resync = 8
        self.quota = {P["CLASS_BE"]: 0x400, P["CLASS_RC"]: 0x400, P["CLASS_TT"]: 0x400,
                      P["CLASS_PCF"]: 0x100}
        self.rsv_tt = 0x100
        self.rsv_pcf = 0x40
        self.pool_rsv_pcf = 0x100
        self.pool_rsv_race = 0x200
        qlim = {P["QTYPE_PCF"]: 0x10, P["QTYPE_RACE"]: 0x40, P["QTYPE_RC"]: 0x80,
                P["QTYPE_BE"]: 0x80}
        self.qlim_cells = {(p, q): qlim[q] for p in range(P["ALL_PORTS"]) for q in range(4)}
        self.commit_ns = 40 * CORE_NS          # last byte in to copy queued (approximate)
        self.hash = HashTable()
        self.flows = [[FlowEntry() for _ in range(P["FLOWS"])] for _ in range(2)]
        self.sched = [[], []]                  # per bank, SchedEntry list
        self.bank_active = 0
        self.bank_switch_cycle = None          # integration cycle number of the switch

    @property
    def lead_ns(self):
        return (self.rate << P["SCH_LEAD_SHIFT"]) >> 32

    def qlim(self, port, qtype):
        return self.qlim_cells[(port, qtype)]


class Copy:
    """One expected frame on one egress port."""

    def __init__(self, port, data, klass, qtype, ready, kind=None, launch=None,
                 src=None, reason=0, flow=None, seq=None, tc=False, release=False):
        self.port = port
        self.data = data
        self.klass = klass
        self.qtype = qtype
        self.ready = ready
        self.kind = kind
        self.launch = launch
        self.src = src
        self.reason = reason
        self.flow = flow
        self.seq = seq
        self.tc = tc
        self.release = release
        self.start = None
        self.wire_end = None
        self.frame = None
        self.oldest = None

    @property
    def label(self):
        if self.launch is not None:
            return "REL" if self.release else "TT"
        return {P["QTYPE_PCF"]: "PCF", P["QTYPE_RACE"]: "RACE", P["QTYPE_RC"]: "RC",
                P["QTYPE_BE"]: "BE"}[self.qtype]

    def __repr__(self):
        extra = f" launch={self.launch:.1f}" if self.launch is not None else ""
        return (f"Copy(port={self.port} {self.label} len={len(self.data)} src={self.src} "
                f"flow={self.flow} seq={self.seq} ready={self.ready:.1f}{extra})")


class Received:
    def __init__(self, port, data, t_sof, t_eof, err, tuser):
        self.port = port
        self.data = bytes(data)
        self.t_sof = t_sof
        self.t_eof = t_eof
        self.err = err
        self.tuser = tuser
        self.lookup = None
        self.key_time = t_sof
        # buffer accounting: class charged (None until the lookup, or no
        # charge at all), plan, outcome, and the part already folded
        self.charge_class = None
        self.charge_known = False
        self.plan = []
        self.end_free = t_eof
        self.free_at_end = False
        self.outcome = None
        self.folded = 0
        self.folded_cells = 0
        self.folded_cut = False
        self.cut_index = None
        self.end_folded = False
        self.number = 0
        self.unwatched = False
        self.commit_seen = None
        self.switch_start = None
        self.watch_outcome = None


def passed(cycle, period, k):
    """Period (9 bits) has passed at integration cycle `cycle`."""
    diff = (cycle - period) & 0x1FF
    if diff >= 256:
        diff -= 512
    return diff >= (1 << k)


def due_period(cycle, k, lag, tag_period):
    """Due period (9 bits) of a copy committed in integration cycle `cycle`."""
    per = cycle & ~((1 << k) - 1)
    src = per if tag_period is None else per - ((per - tag_period) & 0xFF)
    return (src + lag * (1 << k)) & 0x1FF


def signed9(value):
    value &= 0x1FF
    return value - 512 if value >= 256 else value


class Slot:
    def __init__(self, rx, due, pend, seq, k):
        self.rx = rx
        self.due = due & 0x1FF
        self.pend = pend
        self.seq = seq
        self.k = k

    def __repr__(self):
        return (f"Slot(held for ports {ports_of(self.pend)} len={len(self.rx.data)} "
                f"src={self.rx.port} seq={self.seq} due={self.due})")


class FlowState:
    def __init__(self):
        self.seq = 0
        self.sync = False
        self.idle = 0
        self.disp = None
        self.k = 0
        self.slots = [None, None]


class Phantom:
    """A frame that may be in progress on a port the model has not heard
    from, charged whatever the counts."""

    outcome = "ok"
    free_at_end = False
    folded_cells = 0
    folded_cut = False
    cut_index = None

    def __init__(self, klass, plan):
        self.charge_class = klass
        self.plan = plan


class Grid:
    """An integration cycle grid in force from the model's time `since`:
    cluster time is the model's time plus offset, and cycle n starts at
    n x length ns of it. A length of None follows cfg.icycle_len. The grid
    before it may still be in force up to lands_by."""

    def __init__(self, cfg, offset=0.0, length=None, since=float("-inf"), lands_by=None):
        self.cfg = cfg
        self.offset = offset
        self.fixed_length = length
        self.since = since
        self.lands_by = since if lands_by is None else lands_by

    @property
    def length(self):
        return self.cfg.icycle_len if self.fixed_length is None else self.fixed_length

    def cycle(self, t):
        return int((t + self.offset) // self.length)

    def start(self, c):
        """Start of cycle c in the model's time."""
        return c * self.length - self.offset

    def __repr__(self):
        return f"Grid(offset={self.offset:.0f} length={self.length} since={self.since:.0f})"


class SwitchModel:
    def __init__(self, cfg=None):
        self.cfg = cfg or Config()
        # A table change takes effect at the time of the caller's run_until,
        # also while the model waits for the watch behind that time
        self.cfg.hash.clock = lambda: max(self.now, self.known_until)
        self.counters = Counter()       # (code, index) -> events
        self.sums = Counter()           # (code, index) -> summed CEV_VALUE
        self.errors = []                # (code, port, flow)
        self.out = {p: [] for p in range(P["ALL_PORTS"])}
        self.dropped = []               # (reason, Received)
        self.queues = {(p, q): deque() for p in range(P["ALL_PORTS"]) for q in range(4)}
        self.ttq = {p: [] for p in range(P["ALL_PORTS"])}
        self.wire_free = {p: 0.0 for p in range(P["ALL_PORTS"])}
        self.dic = {p: 0 for p in range(P["ALL_PORTS"])}     # XGMII deficit idle count
        self.guard_free = {p: 0.0 for p in range(P["ALL_PORTS"])}    # egress's F
        self.pick_free = {p: 0.0 for p in range(P["ALL_PORTS"])}
        self.fifo_takes = {p: [] for p in range(P["ALL_PORTS"])}
        self.policer = {}               # flow -> PoliceState
        self.rc_kept = deque()          # (flow, start) of kept passed RC frames
        self.fs = {}
        self.held = Counter()           # (port, qtype) -> cells of queued copies
        self.events = []
        self.order = 0
        self.now = 0.0
        self.sched_next = None          # next cluster cycle whose entries are generated
        self.issued = {p: [] for p in range(P["ALL_PORTS"])}   # launch times of issued entries
        self.next_cycle_pulse = None
        self.cells = Counter()          # class -> cells of stored frames
        self.refs = {}                  # id(Received) -> references still held
        self.pool = Counter()           # qtype -> queue entries in use
        self.tx_blocked = set()         # ports whose transmit side is in reset
        self.stalled = {}               # port -> frames taken while the sink stalls
        self.launch_decided = {}        # (flow, port) -> time of the last launch request
        # Cell accounting in time order. Frames are heard of at their end,
        # so charges before fold_time are final and kept in folded_cells,
        # and later ones are replayed for every decision.
        self.folded_cells = Counter()
        self.fold_time = float("-inf")
        self.ledger = []                # Received frames with charges after fold_time
        self.ledger_frees = []          # (time, class, cells) after fold_time
        self.known_until = float("-inf")
        self.last_end = {p: float("-inf") for p in range(P["ALL_PORTS"])}
        self.deferred = {p: deque() for p in range(P["ALL_PORTS"])}
        self.event_time = 0.0
        self.last_pick = {p: float("-inf") for p in range(P["ALL_PORTS"])}
        self.backdating = False
        # Buffer counts and ingress outcomes seen on the switch (BufferWatch of
        # the testbench), or None to decide cell charges from the model's
        # own estimates alone
        self.watch = None
        self.received = Counter()       # port -> frames told so far
        self.silent = {p: [] for p in range(P["ALL_PORTS"])}   # frames without an ingress event
        self.watch_problems = []
        self.admits = {(p, q): [] for p in range(P["ALL_PORTS"]) for q in range(4)}
        self.admit_base = Counter()
        self.watch_stats = Counter()
        # Grids told so far in time order, and frames whose arrival outcome
        # depends on when a new grid landed, which the model cannot know
        self.grids = [Grid(self.cfg)]
        self.unsure_arrivals = []

    # Time

    def cycle_of(self, t):
        return int(t // self.cfg.icycle_len)

    def cycle_start(self, c):
        return c * self.cfg.icycle_len

    def change_icycle_len(self, length, lands_by=None):
        """A write of ICYCLE_LEN at the model's now. Cycle n begins at
        n x length from then on, so the cycle number can also go back.
        lands_by is the latest time at which the new grid is in force."""
        self._new_grid(self.now, self.grids[-1].offset, length, lands_by)
        self.cfg.icycle_len = length
        if self.next_cycle_pulse is not None:
            self.next_cycle_pulse = self.cycle_of(self.now) + 1
        self.sched_next = None

    def step_offset(self, at, step_ns, lands_by=None):
        """An offset step that takes effect at the model's time `at`, its
        correction point. Only the arrival cycles follow it; the schedule
        keeps the model's time."""
        self._new_grid(at, self.grids[-1].offset + step_ns, self.cfg.icycle_len, lands_by)

    def load_offset(self, at, offset, lands_by=None):
        """A load of the synchronization unit: cluster time is the model's
        time plus offset from `at` on."""
        self._new_grid(at, offset, self.cfg.icycle_len, lands_by)

    def _new_grid(self, at, offset, length, lands_by):
        last = self.grids[-1]
        assert at >= last.since, f"grid change at {at} told after one at {last.since}"
        if last.fixed_length is None:
            last.fixed_length = self.cfg.icycle_len
        if lands_by is None:
            lands_by = at + GRID_SETTLE_NS
        self.grids.append(Grid(self.cfg, offset, length, at, lands_by))

    def grids_at(self, t):
        """Every grid that may be in force at a lookup at time t or up to
        LOOKUP_LAG_NS later, the one in force at t first."""
        i = bisect.bisect_right([g.since for g in self.grids], t) - 1
        out = [self.grids[max(i, 0)]]
        j = i
        while j > 0 and t <= self.grids[j].lands_by:
            j -= 1
            out.append(self.grids[j])
        for g in self.grids[i + 1:]:
            if g.since > t + LOOKUP_LAG_NS:
                break
            out.append(g)
        return out

    def _arrival(self, rx, res):
        """Arrival cycle of a frame on the grid in force at its lookup, and
        whether it started before the oldest cycle the switch tells. When
        the grids that may be in force disagree on the second, the frame is
        kept in unsure_arrivals and takes the outcome of the first grid."""
        outcomes = []
        for grid in self.grids_at(rx.key_time):
            cycle = grid.cycle(rx.t_sof)
            newest = grid.cycle(rx.key_time + LOOKUP_LAG_NS)
            old = {grid.cycle(rx.key_time) - cycle > ARRIVAL_CYCLES_BACK,
                   newest - cycle > ARRIVAL_CYCLES_BACK}
            outcomes.append((grid, cycle, old))
        grid, cycle, old = outcomes[0]
        res["grid"] = grid
        res["cycle"] = cycle
        res["old"] = True in old
        if len(old) > 1 or any(o != old for _, _, o in outcomes[1:]):
            self.unsure_arrivals.append((rx, "old", [g for g, _, _ in outcomes]))
        return outcomes

    @staticmethod
    def _in_window(rx, fe, grid, c):
        d = rx.t_sof - grid.start(c)
        offset = int(d) + (c % (1 << fe.period_log2)) * grid.length
        if fe.win_end >= fe.win_start:
            return fe.win_start <= offset <= fe.win_end
        return offset >= fe.win_start or offset <= fe.win_end

    def bank_for_cycle(self, c):
        cfg = self.cfg
        if cfg.bank_switch_cycle is not None and c >= cfg.bank_switch_cycle:
            return cfg.bank_active ^ 1
        return cfg.bank_active

    def request_bank_switch(self, t):
        """Bank switch requested at cluster time t; returns the integration
        cycle at which the new bank takes effect."""
        cfg = self.cfg
        span = 1 << cfg.cluster_log2
        g = self.cycle_of(t + cfg.lead_ns) // span
        moved = False
        for port in range(P["ALL_PORTS"]):
            for release in (False, True):
                lst = [e for e in cfg.sched[cfg.bank_active]
                       if e.port == port and e.release == release]
                if not lst:
                    continue
                last = max(lst, key=lambda e: (e.cycle, e.offset))
                launch = self.cycle_start((g << cfg.cluster_log2) + last.cycle) + last.offset
                if launch - cfg.lead_ns <= t:
                    moved = True
        cfg.bank_switch_cycle = (g + (2 if moved else 1)) << cfg.cluster_log2
        return cfg.bank_switch_cycle

    def _push(self, t, kind, item):
        self.order += 1
        heapq.heappush(self.events, (t, self.order, kind, item))

    def count(self, code, index, value=1):
        self.counters[(P[code], index)] += 1
        self.sums[(P[code], index)] += value

    def log_error(self, code, port, flow):
        self.errors.append((P[code], port, flow))

    def counter(self, code, index):
        return self.counters[(P[code], index)]

    def counter_keys(self, flows=()):
        """(code name, index) of every counter the model keeps: every port,
        class and queue counter, the flow counters of the given flows, and
        any other counter the model has counted."""
        names = {v: k for k, v in EVENTS.items() if k.startswith("CEV_") and k != "CEV_CODES"}
        keys = [(c, i) for c in PORT_CODES for i in range(P["ALL_PORTS"])]
        keys += [(c, i) for c in CLASS_CODES for i in range(4)]
        keys += [(c, i) for c in QUEUE_CODES for i in range(P["ALL_PORTS"] * P["QTYPES"])]
        keys += [(c, f) for c in FLOW_CODES for f in sorted(set(flows))]
        for code, index in sorted(self.counters):
            if (names.get(code), index) not in keys:
                keys.append((names.get(code, code), index))
        return keys

    # Input

    def receive(self, port, data, t_sof, t_eof=None, err=None, tuser=0):
        """A frame (stored bytes, no FCS) that starts on port at t_sof and
        ends at t_eof, in cluster ns. err names a receive error."""
        if t_eof is None:
            t_eof = t_sof + frame_ns(port, len(data))
        rx = Received(port, data, t_sof, t_eof, err, tuser)
        rx.number = self.received[port]
        self.received[port] += 1
        key_time = t_sof + (8 + P["KEY_BYTES"]) * port_byte_ns(port)
        if port == HOST:
            key_time = t_sof
        rx.key_time = min(key_time, t_eof)
        rx.plan = charge_plan(port, t_sof, len(data))
        mac = 0.0 if port == HOST else RX_MAC_PORT_CYCLES * port_cycle_ns(port) + RX_CROSSING_NS
        rx.end_free = max(t_eof + mac + FREE_CHAIN_NS, rx.plan[-1][0])
        self.last_end[port] = max(self.last_end[port], t_eof)
        self.ledger.append(rx)
        self._push(rx.key_time, "lookup", rx)
        self._push(t_eof + self.cfg.commit_ns, "commit", rx)
        return rx

    def run_until(self, t):
        """Process everything up to cluster time t. Every frame that ended
        by t must have been given to receive() first. With a watch the
        model can stop short of t, while a TT commit or schedule event
        waits for the watch to see the switch start it."""
        cfg = self.cfg
        if self.next_cycle_pulse is None:
            self.next_cycle_pulse = self.cycle_of(self.now) + 1
        self.known_until = max(self.known_until, t)
        self._resolve_deferred()
        waiting = False
        while True:
            self._schedule_until(t + cfg.lead_ns + 1)
            pulse_t = self.cycle_start(self.next_cycle_pulse)
            if self.events and self.events[0][0] <= min(t, pulse_t):
                if self._tt_order_wait(self.events[0]):
                    waiting = True
                    break
                when, _, kind, item = heapq.heappop(self.events)
                self.now = max(self.now, when)
                self.event_time = when
                for early_kind, early_item in self._tt_switch_first(when, kind, item):
                    getattr(self, "_ev_" + early_kind)(early_item)
                getattr(self, "_ev_" + kind)(item)
                if kind in ("lookup", "commit") and any(self.deferred.values()):
                    self._resolve_deferred()
            elif pulse_t <= t:
                self.now = pulse_t
                self._sweep(self.next_cycle_pulse)
                self.next_cycle_pulse += 1
            else:
                break
        if not waiting:
            self.now = max(self.now, t)

    # Lookup

    def classify(self, rx):
        cfg = self.cfg
        port = rx.port
        p = frames.parse(rx.data, cfg.rtag_etype)
        res = dict(klass=P["CLASS_BE"], mask=0, race=0, hold=0, flow=None, reason=0,
                   drop=None, hit=False, max_len=P["MAX_FRAME_STORED"], parsed=p, k=0, lag=0,
                   bank=0)
        arrivals = self._arrival(rx, res)
        if not in_mask(cfg.port_en, port):
            res["drop"] = "disabled"
            return res
        if res["old"]:
            res["drop"] = "old"
            self.count("CEV_RX_DROP", port)
            return res
        res["arrivals"] = arrivals
        c = res["cycle"]
        bank = self.bank_for_cycle(c)
        res["bank"] = bank
        key = (p.vid << 48) | p.dmac
        entry = cfg.hash.lookup(key, at=rx.key_time)
        if port == HOST and (rx.tuser >> P["HRX_DIRECTED_BIT"]) & 1:
            res["mask"] = rx.tuser & ALL
            res["klass"] = P["CLASS_PCF"] if p.etype == cfg.pcf_etype else P["CLASS_BE"]
            res["directed"] = True
        elif p.etype == cfg.pcf_etype:
            res["klass"] = P["CLASS_PCF"]
            res["hit"] = entry is not None
            res["mask"] = entry.mask if entry is not None else 0
            if cfg.pcf_to_host:
                res["mask"] |= 1 << HOST
                res["reason"] = P["HOST_REASON_PCF"]
        elif p.dmac == cfg.switch_mac:
            res["mask"] = 1 << HOST
            res["reason"] = P["HOST_REASON_LOCAL"]
        elif entry is not None:
            res["hit"] = True
            klass = entry.klass
            if klass == P["CLASS_TT"] and entry.flow is None:
                klass = P["CLASS_BE"]
            res["klass"] = klass
            res["mask"] = entry.mask
            res["reason"] = entry.reason
            if klass in (P["CLASS_TT"], P["CLASS_RC"]) and entry.flow is not None:
                fe = cfg.flows[bank][entry.flow]
                res["flow"] = entry.flow
                res["max_len"] = fe.max_len
                if klass == P["CLASS_TT"]:
                    res["mask"] = fe.tt_mask
                    res["race"] = fe.race_mask & ~cfg.port_es
                    res["hold"] = fe.tt_mask & ~(1 << HOST)
                    res["k"] = fe.period_log2
                    res["lag"] = fe.lag
        else:
            res["mask"] = cfg.flood[port] & ~(1 << port)
            self.count("CEV_LOOKUP_MISS", port)
        for name in ("mask", "race", "hold"):
            res[name] &= cfg.port_en
        return res

    def _ev_lookup(self, rx):
        res = self.classify(rx)
        rx.lookup = res
        self._lookup_filters(rx, res)
        self._set_charge(rx, res)

    def _lookup_filters(self, rx, res):
        if res["drop"] is not None or res["flow"] is None:
            return
        self._filter_drop(rx, res)
        if res["drop"] is not None:
            # the lookup engine counts these, and the ingress gives no event
            self.silent[rx.port].append(rx.number)

    def _filter_drop(self, rx, res):
        flow = res["flow"]
        fe = self.cfg.flows[res["bank"]][flow]
        if res["klass"] == P["CLASS_TT"] and not res["parsed"].kind:
            inside = self._in_window(rx, fe, res["grid"], res["cycle"])
            if any(self._in_window(rx, fe, g, c) != inside for g, c, _ in res["arrivals"]):
                self.unsure_arrivals.append((rx, "window", [g for g, _, _ in res["arrivals"]]))
            if not inside:
                res["drop"] = "window"
                self.count("CEV_FLOW_WINDOW", flow)
                self.log_error("EEV_WINDOW", rx.port, flow)
        elif res["klass"] == P["CLASS_RC"]:
            if not self.police(flow, int(rx.t_sof), fe.gap, fe.burst, at=rx.key_time):
                res["drop"] = "policed"
                self.count("CEV_FLOW_POLICED", flow)
                self.log_error("EEV_POLICED", rx.port, flow)

    def police(self, flow, t, gap, burst, at=None):
        """Judge an RC frame that started at t (ns) in its place in start
        order among every passed frame of its flow, with its lookup at `at`
        (t when not given); True when it passes. Frames come in the order
        of their lookups, which across ports need not be their start order."""
        t %= TIME_WRAP
        at = t if at is None else at
        state = self.policer.get(flow)
        if state is not None and wrapped_diff(t, state.latest) >= POLICE_CLEAR_NS:
            self._clear_police(flow)
            state = None
        if state is None:
            state = self.policer[flow] = PoliceState(t)

        # A frame that the switch would judge on state it no longer keeps is
        # dropped, and with G = 0 it passes without going into the state.
        stale = (wrapped_diff(at, t) >= POLICE_LOOKUP_NS
                 or (state.released is not None and wrapped_diff(t, state.released) < 0))
        if stale:
            return gap == 0
        state.fold(gap)
        if gap != 0 and not state.fits(t, gap, burst):
            return False
        self._keep_passed(flow, state, t)
        return True

    def _keep_passed(self, flow, state, t):
        state.insert(t)
        self.rc_kept.append((flow, t))
        while len(self.rc_kept) > POLICE_KEPT:
            old_flow, start = self.rc_kept.popleft()
            self.policer[old_flow].release(start)

    def _clear_police(self, flow):
        del self.policer[flow]
        self.rc_kept = deque(entry for entry in self.rc_kept if entry[0] != flow)

    # Commit

    def _ev_commit(self, rx):
        cfg = self.cfg
        port = rx.port
        length = len(rx.data)
        if not in_mask(cfg.port_en, port):
            self.count("CEV_RX_DISABLED", port)
            self.dropped.append(("disabled", rx))
            return
        if rx.err is not None:
            code = {"fcs": "CEV_RX_FCS", "symbol": "CEV_RX_SYMBOL", "abort": "CEV_RX_ABORT",
                    "runt": "CEV_RX_RUNT", "giant": "CEV_RX_GIANT"}[rx.err]
            self.count(code, port)
            self.dropped.append((rx.err, rx))
            return
        if length < P["MIN_FRAME_STORED"] and port != HOST:
            self.count("CEV_RX_RUNT", port)
            self.dropped.append(("runt", rx))
            return
        if length > P["MAX_FRAME_STORED"]:
            self.count("CEV_RX_GIANT", port)
            self.dropped.append(("giant", rx))
            return
        res = rx.lookup or self.classify(rx)
        if res["drop"] == "disabled":
            self.count("CEV_RX_DISABLED", port)
            self.dropped.append(("disabled", rx))
            return
        if res["drop"] is not None:
            # window and policer drops are counted by the lookup alone
            self.dropped.append((res["drop"], rx))
            return
        flow = res["flow"]
        if flow is not None and res["max_len"] and length > res["max_len"]:
            self.count("CEV_FLOW_MAXLEN", flow)
            self.dropped.append(("maxlen", rx))
            return
        deferrable = res["klass"] in (P["CLASS_BE"], P["CLASS_RC"])
        if deferrable and self.deferred[port]:
            # keep the port's commits of a class in their order
            self.deferred[port].append((rx, res, self.now))
            return
        outcome = self._decide(rx)
        if outcome is None and deferrable:
            self.deferred[port].append((rx, res, self.now))
            return
        self._settle_commit(rx, res, outcome or "ok")

    def _settle_commit(self, rx, res, outcome):
        rx.outcome = outcome
        if outcome != "ok":
            self.count("CEV_RX_NOCELL", res["klass"])
            self.dropped.append(("nocell", rx))
            return
        self._accept(rx, res)

    def _accept(self, rx, res):
        port = rx.port
        length = len(rx.data)
        self.cells[res["klass"]] += frames.cells(length)
        self.count("CEV_RX_OK", port, length)
        rx.klass = res["klass"]
        rx.ncells = frames.cells(length)
        self.refs[id(rx)] = 0
        if res["klass"] == P["CLASS_TT"]:
            self._commit_tt(rx, res)
        else:
            qtype = QTYPE_OF_CLASS[res["klass"]]
            for p in ports_of(res["mask"]):
                self._enqueue(p, qtype, rx, res, kind=None)
        self._drop_refs(rx, 0)

    # Buffer cells

    def _set_charge(self, rx, res):
        """Once the lookup is known: the class the frame's cells are charged
        to, and whether the frame is freed at its end whatever the charges."""
        port = rx.port
        length = len(rx.data)
        rx.charge_known = True
        if res["drop"] is not None:
            rx.charge_class = None
            return
        rx.charge_class = res["klass"]
        flow = res["flow"]
        rx.free_at_end = (rx.err is not None
                          or (length < P["MIN_FRAME_STORED"] and port != HOST)
                          or length > P["MAX_FRAME_STORED"]
                          or (flow is not None and bool(res["max_len"])
                              and length > res["max_len"]))

    def _fits(self, counts, klass, n):
        """The buffer manager's rule for a charge of n cells to klass: the
        class quota, and the reserves of the other classes and ports."""
        if counts[klass] + n > self.cfg.quota[klass]:
            return False
        after = Counter(counts)
        after[klass] += n
        return self._shared(after) >= 0

    def _ledger_events(self, until, strict, phantoms=()):
        # kinds: 0 a charge, 1 the end of a frame, 2 a free after the last copy
        events = []
        for rx in self.ledger:
            if rx.charge_class is None:
                continue
            for i in range(rx.folded, len(rx.plan)):
                t, n = rx.plan[i]
                if t > until or (strict and t == until):
                    break
                events.append((t, 0, i, n, rx))
            if not rx.end_folded and (rx.end_free < until
                                      or (not strict and rx.end_free == until)):
                events.append((rx.end_free, 1, 0, 0, rx))
        for t, klass, n in self.ledger_frees:
            if t > until or (strict and t == until):
                break
            events.append((t, 2, 0, n, klass))
        for ghost in phantoms:
            for i, (t, n) in enumerate(ghost.plan):
                events.append((t, 0, i, n, ghost))
        events.sort(key=lambda e: (e[0], e[1]))
        return events

    def _ledger_run(self, events):
        """Replay charges, ends and frees in time order from the folded
        counts; returns the counts and, per frame, [cells charged, cut,
        index of the refused charge]."""
        counts = Counter(self.folded_cells)
        state = {}
        for t, kind, i, n, item in events:
            if kind == 2:
                counts[item] -= n
                continue
            rx = item
            st = state.get(id(rx))
            if st is None:
                st = state[id(rx)] = [rx.folded_cells, rx.folded_cut, rx.cut_index]
            klass = rx.charge_class
            if kind == 1:
                if st[1] or rx.free_at_end:
                    counts[klass] -= st[0]
                    st[0] = 0
                continue
            if st[1]:
                continue
            outcome = rx.outcome
            if outcome == "ok" or (outcome is not None and i < outcome[1]):
                take = True
            elif outcome is not None:
                take = False
            else:
                take = self._fits(counts, klass, n)
            if take:
                counts[klass] += n
                st[0] += n
            else:
                st[1] = True
                st[2] = i
        return counts, state

    def _fold_ledger(self):
        """Make final every charge that no unheard-of frame can precede."""
        to = min(self.now, self.known_until - REPORT_SLACK_NS
                 - max(longest_ns(p) for p in range(P["ALL_PORTS"])))
        for rx in self.ledger:
            if not rx.charge_known and rx.plan:
                to = min(to, rx.plan[0][0])
        if to <= self.fold_time:
            return
        events = self._ledger_events(to, strict=True)
        counts, state = self._ledger_run(events)
        self.folded_cells = counts
        self.fold_time = to
        keep = []
        for rx in self.ledger:
            if rx.charge_known and rx.charge_class is None:
                if rx.t_eof < to:
                    continue
                keep.append(rx)
                continue
            st = state.get(id(rx))
            if st is not None:
                rx.folded_cells, rx.folded_cut, rx.cut_index = st
            while rx.folded < len(rx.plan) and rx.plan[rx.folded][0] < to:
                rx.folded += 1
            if rx.end_free < to:
                rx.end_folded = True
            if not (rx.end_folded and rx.folded == len(rx.plan)):
                keep.append(rx)
        self.ledger = keep
        while self.ledger_frees and self.ledger_frees[0][0] < to:
            self.ledger_frees.pop(0)

    def _phantoms(self, klass, until, own_port):
        """For every other port, the longest frame that may be in progress
        there unheard of, from the earliest start it can have."""
        ghosts = []
        for port in range(P["ALL_PORTS"]):
            if port == own_port:
                continue
            gap = 0.0 if port == HOST else 12 * port_byte_ns(port)
            start = max(self.last_end[port] + gap,
                        self.known_until - REPORT_SLACK_NS - longest_ns(port))
            plan = [(t, n) for t, n in charge_plan(port, start, P["MAX_FRAME_STORED"])
                    if t <= until]
            if plan:
                ghosts.append(Phantom(klass, plan))
        return ghosts

    def _decide(self, rx):
        """Whether the frame was stored whole ("ok") or refused at a charge
        (("cut", index)). None when a frame the model has not heard of yet
        may decide it."""
        if rx.charge_class is None or not rx.plan:
            return "ok"
        self._fold_ledger()
        if self.watch is not None and not rx.unwatched:
            if rx.watch_outcome is None:
                rx.watch_outcome = self._decide_watched(rx)
            outcome = rx.watch_outcome
            deferrable = rx.charge_class in (P["CLASS_BE"], P["CLASS_RC"])
            if outcome == "ok" and deferrable and self._commit_waits(rx):
                return None
            if outcome is not None:
                return outcome
            if deferrable and not rx.unwatched and self.watch.until < rx.t_eof + EVENT_WAIT_NS:
                return None
            if deferrable and not rx.unwatched:
                rx.unwatched = True
                self.watch_problems.append(
                    f"no ingress event of port {rx.port} for its frame {rx.number} "
                    f"({len(rx.data)} bytes, ended at {rx.t_eof:.1f} ns)")
        last = rx.plan[-1][0]
        for other in self.ledger:
            if not other.charge_known and other.plan and other.plan[0][0] <= last:
                return None
        if rx.folded == len(rx.plan):
            return ("cut", rx.cut_index) if rx.folded_cut else "ok"
        _, state = self._ledger_run(self._ledger_events(last, strict=False))
        _, cut, index = state[id(rx)]
        if cut:
            return ("cut", index)
        ghosts = self._phantoms(rx.charge_class, last, rx.port)
        if not ghosts:
            return "ok"
        _, state = self._ledger_run(self._ledger_events(last, strict=False, phantoms=ghosts))
        if not state[id(rx)][1]:
            return "ok"
        return None

    def _charge_test(self, klass, n, counts):
        """The buffer manager's rule for a charge of n cells to klass
        against the counts (BE, RC, TT, PCF, free) of one cycle: True when
        granted for every pre-class reserve, False when refused for every
        one, None when the pre-class counts, which no signal shows, decide."""
        cfg = self.cfg
        if counts[klass] + n > cfg.quota[klass]:
            return False
        free = counts[4]
        unused_tt = max(0, cfg.rsv_tt - counts[P["CLASS_TT"]])
        unused_pcf = max(0, cfg.rsv_pcf - counts[P["CLASS_PCF"]])
        own = {P["CLASS_TT"]: unused_tt, P["CLASS_PCF"]: unused_pcf}.get(klass, 0)
        if own >= n:
            return True
        shared = free - unused_tt - unused_pcf - (n - own)
        if shared - UNUSED_PRE_MOST >= 0:
            return True
        if shared < 0:
            return False
        return None

    def _decide_watched(self, rx):
        """The charges of the frame judged by the buffer manager's rule
        against the counts the switch had around the model's estimate of
        each charge's cycle. Where the rule gives different answers inside
        that span the frame's ingress event decides, and a refusal there
        must have been possible. None until the counts and, where needed,
        the event have been seen."""
        watch = self.watch
        klass = rx.charge_class
        if watch.until < rx.plan[-1][0] + CHARGE_LATE_NS:
            return None
        index = rx.number - bisect.bisect_left(self.silent[rx.port], rx.number)
        event = watch.outcome(rx.port, index)
        if event is None or watch.until < event[0] + ADMIT_EVENT_NS:
            return None
        when, code, value = event
        stored = code == P["CEV_RX_OK"] and value == len(rx.data)
        if not stored and code != P["CEV_RX_NOCELL"]:
            rx.unwatched = True
            self.watch_problems.append(
                f"ingress event {index} of port {rx.port} (code {code}, {value}) does not "
                f"belong to its frame {rx.number} ({len(rx.data)} bytes, class {klass}, "
                f"ended at {rx.t_eof:.1f} ns)")
            return None
        rx.commit_seen = when
        open_charge = None
        for i, (t, n) in enumerate(rx.plan):
            answers = {self._charge_test(klass, n, counts)
                       for counts in watch.span(t - CHARGE_EARLY_NS, t + CHARGE_LATE_NS)}
            if answers == {True}:
                continue
            if answers == {False}:
                if open_charge is None:
                    return ("cut", i)
                break
            if open_charge is None:
                open_charge = i
        self.watch_stats["frames"] += 1
        if open_charge is None:
            return "ok"
        self.watch_stats["frames_open"] += 1
        if not stored:
            return ("cut", open_charge)
        # a refusal that every count in its span forces still stands
        for t, n in rx.plan[open_charge:]:
            answers = {self._charge_test(klass, n, counts)
                       for counts in watch.span(t - CHARGE_EARLY_NS, t + CHARGE_LATE_NS)}
            if answers == {False}:
                return ("cut", open_charge)
        return "ok"

    def _queue_copies(self, rx):
        """Queues that the best-effort or RC copies of a looked-up frame
        go to."""
        res = rx.lookup
        if res is None or res["drop"] is not None or rx.err is not None \
                or res["klass"] not in (P["CLASS_BE"], P["CLASS_RC"]):
            return set()
        qtype = QTYPE_OF_CLASS[res["klass"]]
        return {(p, qtype) for p in ports_of(res["mask"])}

    def _commit_waits(self, rx):
        """Whether a frame of another port that the switch committed before
        rx, with a copy to one of rx's queues, is still to be committed here.
        The switch admits copies in its own commit order, which the ingress
        events show, and the model's commit times are only estimates."""
        when = rx.commit_seen
        queues = self._queue_copies(rx)
        if when is None or not queues:
            return False
        others = [item for _, _, kind, item in self.events if kind == "commit"]
        others += [item[0] for port in range(P["ALL_PORTS"]) for item in self.deferred[port]]
        for other in others:
            if other.port == rx.port or other.t_eof >= when or other.unwatched:
                continue
            if other.lookup is None:
                return True
            if not queues & self._queue_copies(other):
                continue
            index = other.number - bisect.bisect_left(self.silent[other.port], other.number)
            event = self.watch.outcome(other.port, index)
            if event is not None and event[0] < when and event[1] == P["CEV_RX_OK"]:
                return True
        return False

    def _resolve_deferred(self):
        # A commit on one port can free an earlier one of another port
        # that waited for it, so the ports are tried until none moves.
        moved = True
        while moved:
            moved = False
            for port in range(P["ALL_PORTS"]):
                waiting = self.deferred[port]
                while waiting:
                    rx, res, when = waiting[0]
                    outcome = self._decide(rx)
                    if outcome is None:
                        break
                    waiting.popleft()
                    moved = True
                    if outcome != "ok":
                        self._settle_commit(rx, res, outcome)
                        continue
                    # Commit as of the time the switch did. A port idle since
                    # then picks the copy at that time as well.
                    saved = self.now
                    self.now = max(when, self.fold_time)
                    self.backdating = True
                    try:
                        self._settle_commit(rx, res, outcome)
                    finally:
                        self.backdating = False
                        self.now = saved

    def free_cells(self):
        return P["CELLS"] - sum(self.cells.values()) - P["ALL_PORTS"]

    def _shared(self, cells):
        cfg = self.cfg
        free = P["CELLS"] - sum(cells.values()) - P["ALL_PORTS"]
        unused_tt = max(0, cfg.rsv_tt - cells[P["CLASS_TT"]])
        unused_pcf = max(0, cfg.rsv_pcf - cells[P["CLASS_PCF"]])
        # Every ingress holds one spare against its pre-class reserve. The
        # cells a frame holds before its class is charged stay within that
        # reserve, so they leave free - unused_pre as it is.
        reserve = P["GMII_PORTS"] * P["PRE_RSV_1G"] + 3 * P["PRE_RSV_FAST"]
        unused_pre = reserve - P["ALL_PORTS"]
        return free - unused_tt - unused_pcf - unused_pre

    def _drop_refs(self, rx, count, at=None):
        """Return count references of a stored frame; the cells are free
        when none is left."""
        key = id(rx)
        if key not in self.refs:
            return
        self.refs[key] -= count
        if self.refs[key] <= 0:
            del self.refs[key]
            self.cells[rx.klass] -= rx.ncells
            if rx.charge_class is not None:
                when = max(self.now if at is None else at, self.fold_time)
                bisect.insort(self.ledger_frees, (when, rx.charge_class, rx.ncells))

    def _ev_release(self, item):
        rx, count = item
        self._drop_refs(rx, count, at=self.event_time)

    def _pool_room(self, qtype, taken):
        cfg = self.cfg
        used = sum(self.pool.values()) + sum(taken.values())
        used_pcf = self.pool[P["QTYPE_PCF"]] + taken[P["QTYPE_PCF"]]
        used_race = self.pool[P["QTYPE_RACE"]] + taken[P["QTYPE_RACE"]]
        spare_pcf = max(0, cfg.pool_rsv_pcf - used_pcf)
        spare_race = max(0, cfg.pool_rsv_race - used_race)
        room = P["QPOOL_ENTRIES"] - used
        if qtype == P["QTYPE_PCF"]:
            return room - spare_race > 0
        if qtype == P["QTYPE_RACE"]:
            return room - spare_pcf > 0
        return room - spare_pcf - spare_race > 0

    def _admit_watched(self, p, qtype, rx, n):
        """Whether the copy fits its queue's cell limit, with the cells held
        taken from the pops seen on the switch around the admission, whose
        cycle is the design's. Where a pop in that span decides, a refusal
        counted for the queue then decides. None without the design's
        commit time."""
        watch = self.watch
        when = rx.commit_seen
        if watch is None or when is None or watch.until < when + ADMIT_EVENT_NS:
            return None
        queue = p * P["QTYPES"] + qtype
        admits = self.admits[(p, qtype)]
        while admits and admits[0][0] < when - ADMITS_KEPT_NS:
            self.admit_base[(p, qtype)] += admits.pop(0)[1]
        admitted = self.admit_base[(p, qtype)] + sum(cells for t, cells in admits if t < when)
        limit = self.cfg.qlim(p, qtype)
        fits_first = admitted - watch.popped_before(queue, when) + n <= limit
        fits_last = admitted - watch.popped_before(queue, when + ADMIT_NS) + n <= limit
        self.watch_stats["copies"] += 1
        if fits_first and fits_last:
            return True
        refused = watch.claim_refusal(queue, when, when + ADMIT_EVENT_NS)
        if not fits_first and not fits_last:
            return False
        self.watch_stats["copies_open"] += 1
        return not refused

    def _enqueue(self, p, qtype, rx, res, kind, flow=None, seq=None):
        n = frames.cells(len(rx.data))
        fits = self._admit_watched(p, qtype, rx, n)
        if fits is None:
            fits = self.held[(p, qtype)] + n <= self.cfg.qlim(p, qtype)
        if not fits or not self._pool_room(qtype, Counter()):
            self.count("CEV_QUEUE_FULL", p * P["QTYPES"] + qtype)
            return None
        data = rx.data
        if kind is not None and p != HOST:
            data = frames.set_kind(data, kind, self.cfg.rtag_etype)
        tc = res["klass"] == P["CLASS_PCF"]
        copy = Copy(p, data, res["klass"], qtype, self.now, kind=kind, src=rx.port,
                    reason=res["reason"] if p == HOST else 0, flow=flow, seq=seq, tc=tc)
        copy.rx = rx
        self.held[(p, qtype)] += n
        self.admits[(p, qtype)].append((self.now if rx.commit_seen is None else rx.commit_seen, n))
        self.pool[qtype] += 1
        self.refs[id(rx)] = self.refs.get(id(rx), 0) + 1
        queue = self.queues[(p, qtype)]
        if self.backdating:
            idle = (not any(self.queues[(p, q)] for q in range(P["QTYPES"]))
                    and not self.ttq[p] and self.last_pick[p] <= self.now
                    and self.pick_free[p] <= self.now
                    and (p != HOST or self.wire_free[p] <= self.now))
            place = len(queue)
            while place > 0 and queue[place - 1].ready > self.now:
                place -= 1
            queue.insert(place, copy)
            if idle:
                self._ev_egress(p)
        else:
            queue.append(copy)
        self._push(self.now, "egress", p)
        return copy

    def _state(self, flow):
        if flow not in self.fs:
            self.fs[flow] = FlowState()
        return self.fs[flow]

    def _free_slot(self, fs, i, flow, port_hint=0):
        s = fs.slots[i]
        if s is not None and s.pend:
            self.count("CEV_FLOW_OVERDUE", flow)
            self.log_error("EEV_OVERDUE", port_hint, flow)
            self._drop_refs(s.rx, bin(s.pend).count("1"))
        fs.slots[i] = None

    def _commit_tt(self, rx, res):
        cfg = self.cfg
        p = res["parsed"]
        flow = res["flow"]
        k = res["k"]
        hold = res["hold"] & ~(1 << HOST)
        race = res["race"] & ~(1 << HOST) & ~cfg.port_es
        es = hold & cfg.port_es & ~cfg.port_hold
        host = in_mask(res["mask"], HOST)
        if flow is None:
            for port in ports_of(race | ((1 << HOST) if host else 0)):
                self._enqueue(port, P["QTYPE_RACE"], rx, res, kind=P["KIND_CLONE"])
            return
        fs = self._state(flow)
        cycle = self.cycle_of(self.now)
        if p.rtag and fs.sync:
            d = (p.seq - fs.seq) & 0xFFFF
            if d == 0:
                self.count("CEV_FLOW_DUP", flow)
                self.dropped.append(("dup", rx))
                return
            if d > cfg.seq_window:
                self.count("CEV_FLOW_STALE", flow)
                self.dropped.append(("stale", rx))
                return
        slot_index = None
        if hold:
            due = due_period(cycle, k, res["lag"], p.period if p.rtag else None)
            late = passed(cycle, due, k)
            if fs.disp is not None and signed9(due - fs.disp) <= 0:
                late = True
            for s in fs.slots:
                if s is not None and not passed(cycle, s.due, s.k) and s.due == due:
                    late = True
            if late:
                self.count("CEV_FLOW_LATE", flow)
                self.log_error("EEV_FLOW_LATE", rx.port, flow)
                self.dropped.append(("late", rx))
                return
            for i in (0, 1):
                s = fs.slots[i]
                if s is None or passed(cycle, s.due, s.k):
                    slot_index = i
                    break
            if slot_index is None:
                # Both slots hold frames still due. The page's late rule covers
                # every aligned period; the model treats the rest alike.
                self.count("CEV_FLOW_LATE", flow)
                self.log_error("EEV_FLOW_LATE", rx.port, flow)
                self.dropped.append(("late", rx))
                return
        if p.rtag:
            fs.seq = p.seq
            fs.sync = True
            fs.idle = 0
        fs.k = k
        self.count("CEV_FLOW_ACCEPT", flow)
        other = fs.slots[1 - slot_index] if slot_index is not None else None
        if slot_index is not None and fs.slots[slot_index] is not None:
            self._free_slot(fs, slot_index, flow, rx.port)
        pend = hold
        room = 15 - bin(hold).count("1")
        guard_ns = P["RF_LAUNCH_GUARD"] * CORE_NS
        for port in ports_of(race | es | ((1 << HOST) if host else 0)):
            if in_mask(es, port):
                if other is not None and in_mask(other.pend, port):
                    continue
                last = self.launch_decided.get((flow, port))
                if last is not None and self.now - last < guard_ns:
                    continue
            elif room <= 0:
                self.count("CEV_QUEUE_FULL", port * P["QTYPES"] + P["QTYPE_RACE"])
                continue
            c = self._enqueue(port, P["QTYPE_RACE"], rx, res, kind=P["KIND_CLONE"],
                              flow=flow, seq=p.seq)
            if c is not None and in_mask(es, port):
                pend &= ~(1 << port)
            elif c is not None:
                room -= 1
        if slot_index is not None:
            fs.slots[slot_index] = Slot(rx, due, pend, p.seq, k)
            self.refs[id(rx)] = self.refs.get(id(rx), 0) + bin(pend).count("1")

    # Order of TT commits and schedule events

    def _tt_order_key(self, when, kind, item):
        """(flow, low 8 bits of the period) of a TT commit that is held for
        dispatch or of a schedule event, or None for any other event."""
        if kind == "commit":
            res = item.lookup or self._peek_tt(item)
            if (res is None or res["drop"] is not None or item.err is not None
                    or res["klass"] != P["CLASS_TT"] or res["flow"] is None
                    or not res["hold"] & ~(1 << HOST)):
                return None
            if res["max_len"] and len(item.data) > res["max_len"]:
                return None
            parsed = res["parsed"]
            due = due_period(self.cycle_of(when), res["k"], res["lag"],
                             parsed.period if parsed.rtag else None)
            return res["flow"], due & 0xFF
        if kind == "sched":
            _, m, e, bank = item
            k = e.plog2 if e.plog2 is not None else self.cfg.flows[bank][e.flow].period_log2
            return e.flow, (m & ~((1 << k) - 1)) & 0xFF
        return None

    def _peek_tt(self, rx):
        """The lookup result of a TT frame whose lookup the model has not
        processed yet, without counting anything; None for other frames."""
        cfg = self.cfg
        p = frames.parse(rx.data, cfg.rtag_etype)
        directed = rx.port == HOST and (rx.tuser >> P["HRX_DIRECTED_BIT"]) & 1
        if (directed or not in_mask(cfg.port_en, rx.port) or p.etype == cfg.pcf_etype
                or p.dmac == cfg.switch_mac):
            return None
        entry = cfg.hash.lookup((p.vid << 48) | p.dmac, at=rx.key_time)
        if entry is None or entry.klass != P["CLASS_TT"] or entry.flow is None:
            return None
        fe = cfg.flows[self.bank_for_cycle(self.cycle_of(rx.t_sof))][entry.flow]
        hold = fe.tt_mask & ~(1 << HOST) & cfg.port_en
        return dict(klass=P["CLASS_TT"], flow=entry.flow, hold=hold,
                    drop=None, max_len=fe.max_len, parsed=p, k=fe.period_log2, lag=fe.lag)

    def _switch_start(self, kind, item):
        """Time at which the commit stage started the commit or event, as
        the watch saw it, or None."""
        watch = self.watch
        if kind == "commit":
            if item.switch_start is None:
                res = item.lookup or self._peek_tt(item)
                seq = res["parsed"].seq if res["parsed"].rtag else None
                item.switch_start = watch.tt_commit_start(item.port, res["flow"], seq, item.t_eof)
            return item.switch_start
        _, m, e, bank = item
        k = e.plog2 if e.plog2 is not None else self.cfg.flows[bank][e.flow].period_log2
        return watch.tt_event_start(e.flow, e.port, e.release, (m & ~((1 << k) - 1)) & 0xFFFF)

    def _tt_order_wait(self, head):
        """Whether the event at the head must wait until the watch has seen
        the commit stage start it."""
        when, _, kind, item = head
        if self.watch is None or self._tt_order_key(when, kind, item) is None:
            return False
        if self.watch.until >= when + TT_ORDER_NS:
            return False
        return self._switch_start(kind, item) is None

    def _tt_switch_first(self, when, kind, item):
        """Events of the other kind, same flow and period, that the model
        has within TT_ORDER_NS after this one but that the commit stage
        started first. They are taken out of the queue and returned in the
        switch's order, so that a copy that committed before its period's
        dispatch started is sent by it, and one after it is late."""
        if self.watch is None:
            return []
        key = self._tt_order_key(when, kind, item)
        if key is None:
            return []
        start = self._switch_start(kind, item)
        other = "sched" if kind == "commit" else "commit"
        early = []
        for entry in self.events:
            t, _, k, it = entry
            if k != other or t > when + TT_ORDER_NS or self._tt_order_key(t, k, it) != key:
                continue
            self.watch_stats["tt_pairs"] += 1
            first = self._switch_start(k, it)
            if start is not None and first is not None and first < start:
                early.append((first, entry))
        if not early:
            return []
        self.watch_stats["tt_pairs_swapped"] += len(early)
        for _, entry in early:
            self.events.remove(entry)
        heapq.heapify(self.events)
        return [(entry[2], entry[3]) for _, entry in sorted(early, key=lambda x: x[0])]

    def _sweep(self, cycle):
        cfg = self.cfg
        for flow, fs in self.fs.items():
            fs.idle = min(fs.idle + 1, 255)
            if cfg.seq_resync and fs.idle >= cfg.seq_resync:
                fs.sync = False
            if fs.disp is not None and passed(cycle, fs.disp, fs.k):
                fs.disp = None
            for i in (0, 1):
                s = fs.slots[i]
                if s is not None and passed(cycle, s.due, s.k):
                    self._free_slot(fs, i, flow)
                    break

    # Schedule

    def _schedule_until(self, t):
        cfg = self.cfg
        span = 1 << cfg.cluster_log2
        if self.sched_next is None:
            self.sched_next = self.cycle_of(self.now) // span
        while self.cycle_start(self.sched_next * span) - cfg.lead_ns <= t:
            n = self.sched_next
            bank = self.bank_for_cycle(n * span)
            for e in cfg.sched[bank]:
                m = (n << cfg.cluster_log2) + e.cycle
                launch = self.cycle_start(m) + e.offset
                if launch - cfg.lead_ns >= self.now and cfg.tt_en:
                    self._push(launch - cfg.lead_ns, "sched", (launch, m, e, bank))
            self.sched_next += 1

    def _ev_sched(self, item):
        launch, m, e, bank = item
        k = e.plog2 if e.plog2 is not None else self.cfg.flows[bank][e.flow].period_log2
        period = (m & ~((1 << k) - 1)) & 0xFFFF
        fs = self._state(e.flow)
        match = None
        for s in fs.slots:
            if s is not None and (s.due & 0xFF) == (period & 0xFF):
                match = s
        if not e.release:
            if fs.disp is None or signed9(period - fs.disp) > 0:
                fs.disp = period & 0x1FF
        # the port's protected launch moves on
        self._push(self.now, "egress", e.port)
        if match is None:
            if not e.release:
                self.count("CEV_TT_MISS", e.port)
                self.log_error("EEV_TT_MISS", e.port, e.flow)
            return
        if not in_mask(match.pend, e.port):
            return
        match.pend &= ~(1 << e.port)
        self.launch_decided[(e.flow, e.port)] = self.now
        data = match.rx.data
        if e.port != HOST:
            data = frames.set_kind(data, P["KIND_ORIGINAL"], self.cfg.rtag_etype)
        copy = Copy(e.port, data, P["CLASS_TT"], None, self.now, kind=P["KIND_ORIGINAL"],
                    launch=launch, src=match.rx.port, flow=e.flow, seq=match.seq,
                    release=e.release)
        copy.rx = match.rx
        if not self.ttq[e.port]:
            copy.oldest = self.now
        self.ttq[e.port].append(copy)

    def protected_launch(self, port, t):
        """Earliest launch that egress protects on port at time t."""
        best = None
        for c in self.ttq[port]:
            best = c.launch if best is None else min(best, c.launch)
        if self.cfg.tt_en:
            span = 1 << self.cfg.cluster_log2
            n = self.cycle_of(t) // span
            for nn in (n, n + 1, n + 2):
                bank = self.bank_for_cycle(nn * span)
                for e in self.cfg.sched[bank]:
                    if e.port != port:
                        continue
                    launch = self.cycle_start((nn << self.cfg.cluster_log2) + e.cycle) + e.offset
                    if launch - self.cfg.lead_ns > t and (best is None or launch < best):
                        best = launch
        return best

    # Egress

    def _ev_egress(self, port):
        t = self.now
        if port == HOST and self.wire_free[port] > t + 1e-9:
            self._push(self.wire_free[port], "egress", port)
            return
        if port != HOST and self.pick_free[port] > t + 1e-9:
            self._push(self.pick_free[port], "egress", port)
            return
        if port in self.tx_blocked:
            # queued frames are held; launch requests are taken and dropped
            while self.ttq[port]:
                c = self.ttq[port].pop(0)
                self.count("CEV_TX_ABORT", port)
                self._drop_refs(c.rx, 1)
            return
        if self.stalled.get(port, 0) >= 1:
            # a stalled sink leaves one frame in flight and stops the port
            return
        head = None
        for q in PICK_ORDER:
            if self.queues[(port, q)]:
                head = q
                break
        if port == HOST:
            if head == P["QTYPE_PCF"]:
                self._pop_send(port, head, t)
            elif self.ttq[port]:
                self._send(self.ttq[port].pop(0), t)
            elif head is not None:
                self._pop_send(port, head, t)
            return
        fits = False
        guard = None
        if head is not None:
            start = max(self.guard_free[port], t + P["EG_START_NS"])
            end = start + guard_wire_ns(port, len(self.queues[(port, head)][0].data))
            guard = self.protected_launch(port, t)
            fits = guard is None or end <= guard
        if head == P["QTYPE_PCF"] and fits:
            self._pop_send(port, head, t)
        elif self.ttq[port]:
            # a waiting launch request goes ahead of every class but a PCF
            # that passes the guard
            c = self.ttq[port][0]
            if c.oldest is None:
                c.oldest = t
            pick = c.oldest + TTQ_PICK_NS
            if pick > t + 1e-9:
                self._push(pick, "egress", port)
                return
            self.ttq[port].pop(0)
            if self.ttq[port]:
                self.ttq[port][0].oldest = t
            self._send(c, t)
        elif fits:
            self._pop_send(port, head, t)
        elif guard is not None:
            # The issue of the entry or the pick of its request normally
            # wakes the port first. Waking at the launch as well covers a
            # change of the protected launch that comes without an event.
            self._push(max(guard, t) + 1e-3, "egress", port)

    def egress_state(self, port):
        t = self.now
        return (f"egress of port {port} at {t:.1f}: F {self.guard_free[port]:.1f}, next pick "
                f"{self.pick_free[port]:.1f}, wire free {self.wire_free[port]:.1f}, protected "
                f"launch {self.protected_launch(port, t)}, {len(self.ttq[port])} requests")

    def _pop_send(self, port, q, t):
        c = self.queues[(port, q)].popleft()
        self.held[(port, q)] -= frames.cells(len(c.data))
        self.pool[q] -= 1
        self._send(c, t)

    def _send(self, c, t):
        """Egress picks copy c at time t."""
        port = c.port
        self.last_pick[port] = max(self.last_pick[port], t)
        if port in self.stalled:
            self.stalled[port] += 1
        if port == HOST:
            c.start = max(self.wire_free[port], t)
            self.wire_free[port] = c.start + wire_ns(port, len(c.data))
            self.out[port].append(c)
            self._push(self.wire_free[port], "tx_ok", (port, len(c.data)))
            self._push(self.wire_free[port], "egress", port)
            self._push(self.wire_free[port], "release", (c.rx, 1))
            return
        stored = len(c.data)
        if c.launch is None:
            start = max(self.guard_free[port], t + P["EG_START_NS"])
            self.guard_free[port] = start + guard_wire_ns(port, stored)
        else:
            self.guard_free[port] = max(self.guard_free[port], c.launch) + \
                guard_wire_ns(port, stored)
        last_push, reads_done = self._transmit(c, t)
        if stored < P["MIN_FRAME_STORED"]:
            # the transmit MAC pads with zero bytes before the FCS
            c.data = bytes(c.data) + bytes(P["MIN_FRAME_STORED"] - stored)
        self.out[port].append(c)
        self.pick_free[port] = reads_done + EG_HANDOFF_NS
        self._push(last_push, "tx_ok", (port, len(c.data) + P["FCS_BYTES"]))
        self._push(self.pick_free[port], "egress", port)
        self._push(reads_done + RELEASE_NS, "release", (c.rx, 1))

    def _transmit(self, c, t):
        """Estimate when the beats of a frame picked at t enter the port's
        transmit FIFO and when the MAC takes them, from the FIFO depth, the
        word buffers, the read latency and the clock crossings. Sets the
        frame's start on the wire and returns the time of its last push and
        of its last read response."""
        port = c.port
        stored = len(c.data)
        slow = port < P["FIRST_XGMII_PORT"]
        depth = 1 << (P["TX_FIFO_ADDR_W_1G"] if slow else P["TX_FIFO_ADDR_W_10G"])
        buffers = 1 if slow else 2
        beat_ns = 8 * port_byte_ns(port)
        to_port = CROSSING_CYCLES * (8.0 if slow else 6.4)
        to_core = CROSSING_CYCLES * CORE_NS
        beats = -(-stored // 8)
        words = -(-stored // 32)
        older = self.fifo_takes[port]
        takes = []

        def room(entry):
            back = entry - depth
            if back >= 0:
                return takes[back] + to_core
            if -back <= len(older):
                return older[back] + to_core
            return t

        pushes = [max(t + CORE_NS, room(0))]
        issue = []
        respond = []
        first_full = min(8, beats)
        for k in range(beats):
            w = k // 4
            if k % 4 == 0:
                ready = issue[-1] + CORE_NS if issue else t + CORE_NS
                if w >= buffers:
                    ready = max(ready, pushes[4 * (w - buffers) + 4])
                issue.append(ready)
                respond.append(ready + READ_NS)
            pushes.append(max(respond[w] + (k % 4) * CORE_NS, pushes[-1] + CORE_NS,
                              room(k + 1)))
            if k + 1 == first_full:
                start = max(self.wire_free[port], pushes[-1] + to_port)
                if c.launch is not None:
                    start = max(start, c.launch)
                c.start = start
                takes = [start - beat_ns] + [start + i * beat_ns for i in range(beats)]
        gap = None
        if not slow:
            # a frame that was not ready when the gap ended clears the count
            if c.start > self.wire_free[port] + 1e-6:
                self.dic[port] = 0
            gap, self.dic[port] = xgmii_gap(stored, self.dic[port])
        self.wire_free[port] = c.start + wire_ns(port, stored, gap)
        c.wire_end = self.wire_free[port]
        self.fifo_takes[port] = (older + takes)[-depth:]
        return pushes[-1], respond[words - 1]

    def _ev_tx_ok(self, item):
        port, value = item
        self.count("CEV_TX_OK", port, value)

    def pending(self, ports=None):
        """Copies the model still holds for each port: held for a dispatch,
        queued, waiting as a launch request, or not yet at its end on the
        wire at now."""
        held = {}
        slots = [s for fs in self.fs.values() for s in fs.slots if s is not None and s.pend]
        for port in (ports if ports is not None else range(P["ALL_PORTS"])):
            lst = [s for s in slots if in_mask(s.pend, port)]
            lst += [c for q in range(P["QTYPES"]) for c in self.queues[(port, q)]]
            lst += list(self.ttq[port])
            if self.wire_free[port] > self.now:
                lst += [c for c in self.out[port]
                        if c.start is not None and self._wire_end(c) > self.now]
            if lst:
                held[port] = lst
        return held

    @staticmethod
    def _wire_end(c):
        if c.wire_end is not None:
            return c.wire_end
        return c.start + wire_ns(c.port, len(c.data))

    def drain(self, t, horizon, ignore=(), step=1000.0):
        """Run until every frame received so far has been sent on every port
        outside `ignore`; returns that time, or None when the model still
        holds frames at horizon."""
        ports = [p for p in range(P["ALL_PORTS"]) if p not in ignore]
        while True:
            self.run_until(t)
            stored = any(kind in ("lookup", "commit") for _, _, kind, _ in self.events)
            stored = stored or any(self.deferred.values())
            if not stored and not self.pending(ports):
                return t
            if t >= horizon:
                return None
            t = min(t + step, horizon)

    def stall(self, port, stalled):
        """The port's sink stops or resumes taking frames at the model's now."""
        if stalled:
            self.stalled[port] = 0
        else:
            self.stalled.pop(port, None)
        self._push(self.now, "egress", port)

    def block_tx(self, port, blocked):
        """The transmit side of port enters or leaves reset at the model's now."""
        if blocked:
            # the reset empties the transmit FIFO and cuts the frame on the wire
            self.tx_blocked.add(port)
            self.fifo_takes[port] = []
            self.dic[port] = 0
            self.wire_free[port] = min(self.wire_free[port], self.now)
            self.pick_free[port] = min(self.pick_free[port], self.now)
        else:
            self.tx_blocked.discard(port)
        self._push(self.now, "egress", port)
