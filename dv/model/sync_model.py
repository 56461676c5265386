"""Reference model of the synchronization unit and of the masters around it.

Times are ns. The switch's local time is the model's real time, so a frame
that starts at the receive pins at real time t has receive time t. Masters
run clocks of their own with a drift in ppm. Deviations, medians and steps
are kept in units of 2^-8 ns, as the unit reports them.
"""

import heapq
import struct
from collections import Counter

import frames
from vh import P

Q8 = 256
RELAY_DEPTH = 32
# a relay starts only this long before its permanence point
RELAY_LEAD_NS = P["SYNC_RELAY_LEAD_NS"]
# a host frame that a unit frame has waited for this long is cut
HOST_WAIT_CYCLES = P["SYNC_HOST_WAIT_CYCLES"]
# a candidate is decided this long after the end of its window; a frame
# that becomes permanent in between is neither a member nor counted
CLOSE_MARGIN_CYCLES = P["SYNC_CLOSE_MARGIN"]
MASTERS = P["SYNC_MASTERS"]
SLOT_CM = P["SYNC_SLOT_CM"]
NO_SLOT = 31
CORE_NS = 1000.0 / 360.0

DISABLED = P["SYNC_DISABLED"]
LISTEN = P["SYNC_LISTEN"]
CS_SENT = P["SYNC_CS_SENT"]
CS_WAIT = P["SYNC_CS_WAIT"]
ACKED = P["SYNC_ACKED"]
TENTATIVE = P["SYNC_TENTATIVE"]
STABLE = P["SYNC_STABLE"]
STATE_NAMES = {DISABLED: "disabled", LISTEN: "listening", CS_SENT: "coldstart sent",
               CS_WAIT: "waiting for acknowledge", ACKED: "acknowledged",
               TENTATIVE: "tentative", STABLE: "stable"}

CS = P["PCF_TYPE_CS"]
CA = P["PCF_TYPE_CA"]
INT = P["PCF_TYPE_IN"]

REJ = {name[len("SYNC_REJ_"):]: value for name, value in P.items()
       if name.startswith("SYNC_REJ_")}

SYNC_BASE = 0x800
SYNC_DMAC_DEFAULT = 0x030000000001


def popcount(value):
    return bin(value & 0xFFFFFFFF).count("1")


def dropped_per_end(k):
    """Values the fault-tolerant median drops at each end of k."""
    if k <= 2:
        return 0
    if k <= 4:
        return 1
    return 2


def ft_median(values):
    """Fault-tolerant median of deviations in 2^-8 ns; None for no value."""
    k = len(values)
    if not k:
        return None
    v = sorted(values)
    f = dropped_per_end(k)
    return (v[f] + v[k - 1 - f]) >> 1


def rate_after(adj, step_q8, cfg):
    """Rate adjustment (2^-32 ns per core cycle) after a step of step_q8
    (2^-8 ns) that the time base took: (step * 2^24) >>> SHIFT added and
    clipped to TB_RATE >> 12."""
    limit = cfg.tb_rate >> 12
    return max(-limit, min(limit, adj + ((step_q8 << 24) >> cfg.rate_shift)))


def to_q8(ns):
    """ns to 2^-8 ns, rounded towards minus infinity."""
    return int((ns * Q8) // 1)


def s32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


# Frames

class Pcf:
    """The fields of a protocol control frame."""

    def __init__(self, ptype=INT, icycle=0, membership=0, sender=0, priority=0, domain=0,
                 tc=0, dst=SYNC_DMAC_DEFAULT, src=0x020000000000,
                 etype=P["ETYPE_PCF_DEFAULT"]):
        self.ptype = ptype
        self.icycle = icycle & 0xFFFFFFFF
        self.membership = membership & 0xFFFFFFFF
        self.sender = sender
        self.priority = priority
        self.domain = domain
        self.tc = tc                      # 48.16, two's complement in 64 bits
        self.dst = dst
        self.src = src
        self.etype = etype

    def data(self):
        return frames.pcf(self.src, icycle=self.icycle, membership=self.membership,
                          priority=self.priority, domain=self.domain, ptype=self.ptype,
                          sender=self.sender, tc=self.tc, dst=self.dst, etype=self.etype)

    @classmethod
    def parse(cls, data):
        data = bytes(data)
        get = lambda name: data[P[name]]  # noqa: E731
        return cls(ptype=get("PCF_OFS_TYPE"), sender=get("PCF_OFS_SENDER"),
                   icycle=struct.unpack_from(">I", data, P["PCF_OFS_ICYCLE"])[0],
                   membership=struct.unpack_from(">I", data, P["PCF_OFS_MEMBERSHIP"])[0],
                   priority=get("PCF_OFS_PRIORITY"), domain=get("PCF_OFS_DOMAIN"),
                   tc=frames.tc_field(data), dst=int.from_bytes(data[0:6], "big"),
                   src=int.from_bytes(data[6:12], "big"),
                   etype=int.from_bytes(data[12:14], "big"))

    def tc_ns(self):
        tc = self.tc % 2**64
        if tc >= 2**63:
            tc -= 2**64
        return tc / 65536.0

    def same_except_tc(self, other):
        a, b = self.data(), other.data()
        o = P["PCF_OFS_TC"]
        return a[:o] == b[:o] and a[o + 8:] == b[o + 8:]

    def __repr__(self):
        return (f"Pcf(type={self.ptype} cycle={self.icycle} sender={self.sender} "
                f"members={self.membership:#x} tc={self.tc_ns():.1f})")


# Configuration and registers

class SyncConfig:
    """Synchronization registers and the time base settings the unit uses,
    with the reset values of the register map."""

    def __init__(self):
        self.en = False
        self.cm = False
        self.cs_en = False
        self.corr_en = False
        self.rate_en = False
        self.own = 0x10
        self.domain = 0
        self.priority = 0
        self.cm_id = 0x10
        self.ports = 0
        self.members = 0
        self.max_delay = 24_000
        self.accept = 1_000
        self.comp_delay = 256
        self.int_min = 2
        self.sync_min = 2
        self.listen = 2
        self.tentative = 3
        self.stable = 2
        self.rate_shift = 0x14
        self.dmac = SYNC_DMAC_DEFAULT
        self.cm_ports = 0x3FF
        self.sender_ports = [0x3FF] * MASTERS
        self.icycle_len = 1_000_000
        self.tb_rate = 0x2_C71C71C7
        self.tt_en = False
        self.switch_mac = 0x020000000000
        self.pcf_etype = P["ETYPE_PCF_DEFAULT"]
        # Receive end to relay start, an estimate, since the specification
        # gives no figure. The relay deadline leaves a 1G relay 212 ns from
        # its receive end at D = 1,500 ns, so the estimate decides RELAY_LATE
        # for frames whose transparent clock is near 100 ns.
        self.relay_latency = 100.0
        self.capture_latency = 120.0      # receive end to the unit's filter, estimate
        self.build_ns = 12 * CORE_NS      # one relay through the frame builder, estimate

    def limits_ok(self):
        d, aw, cd, ln = self.max_delay, self.accept, self.comp_delay, self.icycle_len
        if self.cm:
            return d + 3 * aw / 2 + cd < ln / 4
        return 2 * d + 3 * aw / 2 + cd < ln / 4

    def ctrl_word(self, restart=False):
        bits = (("en", "EN"), ("cm", "CM"), ("cs_en", "CS_EN"), ("corr_en", "CORR_EN"),
                ("rate_en", "RATE_EN"))
        word = 0
        for attr, name in bits:
            word |= int(getattr(self, attr)) << P[f"SYNC_CTRL_{name}_BIT"]
        return word | (int(restart) << P["SYNC_CTRL_RESTART_BIT"])

    def writes(self):
        """(address, value) of every configuration register, EN last."""
        ident = (self.own << P["SYNC_ID_OWN_LSB"]) | (self.domain << P["SYNC_ID_DOMAIN_LSB"]) \
            | (self.priority << P["SYNC_ID_PRIORITY_LSB"]) | (self.cm_id << P["SYNC_ID_CM_LSB"])
        thresh = (self.int_min << P["SYNC_THRESH_INT_MIN_LSB"]) \
            | (self.sync_min << P["SYNC_THRESH_SYNC_MIN_LSB"])
        timers = (self.listen << P["SYNC_TIMERS_LISTEN_LSB"]) \
            | (self.tentative << P["SYNC_TIMERS_TENTATIVE_LSB"]) \
            | (self.stable << P["SYNC_TIMERS_STABLE_LSB"])
        out = [(reg("ID"), ident), (reg("PORTS"), self.ports), (reg("MEMBERS"), self.members),
               (reg("MAX_DELAY"), self.max_delay), (reg("ACCEPT"), self.accept),
               (reg("COMP_DELAY"), self.comp_delay), (reg("THRESH"), thresh),
               (reg("TIMERS"), timers), (reg("RATE"), self.rate_shift),
               (reg("DMAC_LO"), self.dmac & 0xFFFFFFFF), (reg("DMAC_HI"), self.dmac >> 32),
               (reg("CM_PORTS"), self.cm_ports)]
        out += [(reg("SENDER_PORTS") + 4 * i, self.sender_ports[i]) for i in range(MASTERS)]
        out.append((reg("CTRL"), self.ctrl_word()))
        return out


def reg(name):
    return SYNC_BASE + P["SYNC_REG_" + name]


def register_table():
    """(address, name, reset, writable bits, access) of every register of the
    unit, from the register map."""
    rows = [("CTRL", P["SYNC_RST_CTRL"], 0x1F, "RW"),
            ("ID", P["SYNC_RST_ID"], 0xFFFFFFFF, "RW"),
            ("PORTS", P["SYNC_RST_PORTS"], 0x3FF, "RW"),
            ("MEMBERS", P["SYNC_RST_MEMBERS"], 0xFFFF, "RW"),
            ("MAX_DELAY", P["SYNC_RST_MAX_DELAY"], 0xFFFFFF, "RW"),
            ("ACCEPT", P["SYNC_RST_ACCEPT"], 0xFFFFFF, "RW"),
            ("COMP_DELAY", P["SYNC_RST_COMP_DELAY"], 0xFFFF, "RW"),
            ("THRESH", P["SYNC_RST_THRESH"], 0x1F1F, "RW"),
            ("TIMERS", P["SYNC_RST_TIMERS"], 0xFFFFFF, "RW"),
            ("RATE", P["SYNC_RST_RATE"], 0x3F, "RW"),
            ("DMAC_LO", P["SYNC_RST_DMAC_LO"], 0xFFFFFFFF, "RW"),
            ("DMAC_HI", P["SYNC_RST_DMAC_HI"], 0xFFFF, "RW"),
            ("CM_PORTS", P["SYNC_RST_CM_PORTS"], 0x3FF, "RW"),
            ("STATUS", 0, 0, "RO"), ("SEEN", 0, 0, "RO"), ("LAST_CORR", 0, 0, "RO"),
            ("RATE_ADJ", 0, 0, "RO")]
    out = [(reg(name), name, reset, mask, access) for name, reset, mask, access in rows]
    out += [(reg("SENDER_PORTS") + 4 * i, f"SENDER_PORTS({i})", P["SYNC_RST_SENDER_PORTS"],
             0x3FF, "RW") for i in range(MASTERS)]
    return sorted(out)


def unlisted_addresses():
    listed = {row[0] for row in register_table()}
    return [a for a in range(SYNC_BASE, SYNC_BASE + 0x100, 4) if a not in listed]


# Filter

def sender_slot(cfg, pcf):
    """Slot of a PCF's sender: 16 for the compression master at a switch
    that is not one, whatever its number and type, else the master number,
    else none (31)."""
    if not cfg.cm and pcf.sender == cfg.cm_id:
        return SLOT_CM
    if pcf.sender < MASTERS:
        return pcf.sender
    return NO_SLOT


def filter_reason(cfg, state, cycle, held, data, port):
    """Reject reason name of a captured PCF, or None when it passes. held is
    the set of slots that hold a PCF for permanence now."""
    data = bytes(data)
    vlan = int.from_bytes(data[12:14], "big") == P["ETYPE_VLAN"]
    if len(data) != P["PCF_LEN"] or vlan:
        return "LENGTH"
    pcf = Pcf.parse(data)
    if pcf.ptype not in (CS, CA, INT):
        return "TYPE"
    if pcf.domain != cfg.domain:
        return "DOMAIN"
    if pcf.priority != cfg.priority:
        return "PRIORITY"
    slot = sender_slot(cfg, pcf)
    if cfg.cm and pcf.sender == cfg.cm_id:
        return "SENDER"
    if slot != SLOT_CM and (pcf.sender >= MASTERS or not (cfg.members >> pcf.sender) & 1):
        return "SENDER"
    ports = cfg.cm_ports if slot == SLOT_CM else cfg.sender_ports[pcf.sender]
    if not (ports >> port) & 1:
        return "PORT"
    if slot == SLOT_CM:
        if pcf.ptype == INT and (pcf.membership == 0 or
                                 pcf.membership & ~cfg.members & 0xFFFFFFFF):
            return "MEMBERSHIP"
    elif pcf.membership != 1 << pcf.sender:
        return "MEMBERSHIP"
    tc = pcf.tc % 2**64
    if tc >> 63 or tc > cfg.max_delay << 16:
        return "AGE"
    if state in (TENTATIVE, STABLE) and pcf.ptype == INT:
        diff = (cycle - pcf.icycle) & 0xFFFFFFFF
        if 1 <= diff <= 1 << 31:
            return "CYCLE"
    if slot in held:
        return "DUPLICATE"
    return None


# Time base of the switch

class TimeBase:
    """Cluster time of the switch: local time plus an offset that steps at
    correction points and drifts with the rate adjustment."""

    def __init__(self, cfg, origin=0.0):
        self.cfg = cfg
        self.off = 0.0
        self.t_ref = origin
        self.adj = 0                      # 2^-32 ns per core cycle
        self.cycle = 0
        self.cycle_start_cl = 0.0
        self.next_boundary = None
        self.pending = 0.0                # ns
        self.pending_cycle = None         # cycle whose correction point applies it
        self.last_request = None
        self.refused = []
        # the unit's time line less the cluster time, from loads without CORR_EN
        self.unit_ahead = 0.0

    def ratio(self):
        return self.adj / 2**32 / (self.cfg.tb_rate / 2**32)

    def cluster(self, t):
        return t + self.off + (t - self.t_ref) * self.ratio()

    def switch_cluster(self, t):
        """The switch's cluster time, which a load without CORR_EN leaves."""
        return self.cluster(t) - self.unit_ahead

    def real(self, cl):
        r = self.ratio()
        return (cl - self.off + self.t_ref * r) / (1 + r)

    def start(self, t):
        ln = self.cfg.icycle_len
        cl = self.cluster(t)
        self.cycle = int(cl // ln)
        self.cycle_start_cl = self.cycle * ln
        self.next_boundary = (self.cycle + 1) * ln

    def set_adj(self, t, adj):
        self.off = self.cluster(t) - t
        self.t_ref = t
        self.adj = adj

    def load(self, t, cluster_now, cycle, move=True):
        """A time line load: cluster time cluster_now at t, in cycle number
        cycle. Returns False when refused. Without move (CORR_EN clear) the
        unit takes the time line in its own terms: the switch's cluster
        time stays, and the load is never refused."""
        cfg = self.cfg
        if move and cfg.tt_en:
            self.refused.append((t, 1))
            return False
        delta = cluster_now - self.cluster(t)
        self.off += delta
        if not move:
            self.unit_ahead += delta
        ln = cfg.icycle_len
        self.cycle = cycle
        self.cycle_start_cl = cycle * ln
        self.next_boundary = (cycle + 1) * ln
        return True

    def request(self, t, step_ns, source=1):
        """A step request at real time t. Returns False when refused."""
        cfg = self.cfg
        if self.last_request is not None and t - self.last_request < 2 * CORE_NS:
            self.refused.append((t, source))
            return False
        if cfg.tt_en and abs(self.pending + step_ns) >= cfg.icycle_len / 4:
            self.refused.append((t, source))
            return False
        self.last_request = t
        in_quarter = self.cluster(t) - self.cycle_start_cl < cfg.icycle_len / 4
        target = self.cycle if in_quarter else self.cycle + 1
        if self.pending_cycle is None:
            self.pending_cycle = target
        self.pending += step_ns
        return True

    def correction_point(self):
        """Real time of the pending correction point, or None."""
        if self.pending_cycle is None:
            return None
        ln = self.cfg.icycle_len
        base = self.cycle_start_cl if self.pending_cycle == self.cycle else self.next_boundary
        return self.real(base + ln / 2)

    def apply(self, t):
        cl = self.cluster(t)
        self.off += self.pending
        self.pending = 0.0
        self.pending_cycle = None
        ln = self.cfg.icycle_len
        if self.cluster(t) < cl:
            # backward: the cycle number waits for the next boundary
            self.next_boundary = (int(self.cluster(t) // ln) + 1) * ln

    def boundary_time(self):
        return self.real(self.next_boundary)

    def cross(self, t):
        """Cross the next boundary; returns the new cycle number."""
        ln = self.cfg.icycle_len
        self.cycle = int(round(self.next_boundary / ln))
        self.cycle_start_cl = self.next_boundary
        self.next_boundary += ln
        return self.cycle


# The switch

class Held:
    def __init__(self, pcf, port, rx_t, perm_t, slot):
        self.pcf = pcf
        self.port = port
        self.rx_t = rx_t
        self.perm_t = perm_t
        self.slot = slot
        self.relay = None


class RelayPlace:
    """A relay copy waiting in the relay queue. It keeps its place until the
    head passes it, also once its frame's permanence point has killed it."""

    def __init__(self, held, ports, ready):
        self.held = held
        self.ports = ports
        self.ready = ready                # earliest start, real time
        self.dead = False
        self.taken = False


class Sent:
    """A frame that the switch sends: own frames (kind 'compressed', 'cs',
    'ca') and relays."""

    def __init__(self, kind, pcf, ports, t_ready, tc_base=None, rx=None, t_in=None):
        self.kind = kind
        self.pcf = pcf
        self.ports = ports
        self.t_ready = t_ready            # dispatch point or relay decision, real time
        self.tc_base = tc_base            # real time the transparent clock counts from
        self.rx = rx
        # header beat into the host ingress, after any host frame it waits for
        self.t_in = t_ready if t_in is None else t_in

    def __repr__(self):
        return f"Sent({self.kind} {self.pcf} ports={self.ports:#x} at {self.t_ready:.1f})"


class SyncSwitch:
    """The synchronization unit of one switch."""

    def __init__(self, cfg, origin=0.0):
        self.cfg = cfg
        self.tb = TimeBase(cfg, origin)
        self.state = DISABLED
        self.counters = Counter()         # (code name, index) -> count
        self.log = []                     # (time, code name, port, flow)
        self.states = []                  # (time, state)
        self.corrections = []             # (time, step in 2^-8 ns)
        self.sent = []
        self.irq_state = 0
        self.last_corr = 0
        self.status_members = 0
        self.seen_reg = 0
        self.diag = {}                    # slot -> dict of table target 5 fields
        self.results = []                 # (receive time, port, reject reason or None)
        self.now = origin
        self.host_frames = []             # (first beat, last beat) of host frames
        self.host_cuts = {}               # (first, last) of a cut host frame -> its cut
        self._reset_unit()

    def _reset_unit(self):
        self.slots = {}
        self.perm = []
        self.captures = []
        self.order = 0
        self.good = 0
        self.timer = 0
        self.in_devs = {}                 # sender -> deviation of this cycle
        self.in_members = 0
        self.out_senders = set()
        self.in_senders = set()
        self.cm_in = None                 # (deviation, membership) of the compressed frame
        self.cm_out = 0
        self.checked_cycle = None
        self.closed_cycle = None          # cycle whose candidate closed in an integration
        self.skip_check = False           # the next close runs no clique check
        self.next_cycle = []              # frames judged for the cycle after the next check
        self.pending_dispatch = None
        self.pending_own = []
        self.candidate = None             # listening: the candidate time line being collected
        self.relay_free = {}
        self.relay_places = []
        self.relay_head_since = None
        self.builder_free = None
        self.shift = 0.0
        self.median = None
        self.integrated = False
        self.tb.adj = 0

    def ucl(self, t):
        return self.tb.cluster(t)

    def ucycle(self, t):
        return self.tb.cycle

    # Bookkeeping

    def count(self, name, index):
        self.counters[(name, index)] += 1

    def event_log(self, t, code, port, flow):
        self.log.append((t, code, port, flow))

    def goto(self, t, state):
        if state == self.state:
            return
        self.state = state
        self.states.append((t, state))
        if state != DISABLED:
            self.count("SYNC_STATE", state)
        self.irq_state = 1
        if state == TENTATIVE:
            self.good = 0
            self.timer = self.cfg.tentative
        if state == LISTEN:
            self.timer = self.cfg.listen
            self.candidate = None
            self.tb.set_adj(t, 0)
            self.pending_dispatch = None

    # Host control

    def enable(self, t):
        self.advance(t)
        self.cfg.en = True
        if self.tb.next_boundary is None:
            self.tb.start(t)
        self.goto(t, LISTEN)

    def disable(self, t):
        self.advance(t)
        self.cfg.en = False
        self._reset_unit()
        self.goto(t, DISABLED)

    def restart(self, t):
        self.advance(t)
        if self.state != DISABLED:
            self.goto(t, LISTEN)

    def core_reset(self, t):
        cfg = SyncConfig()
        cfg.icycle_len = self.cfg.icycle_len
        self.__init__(cfg, t)

    # Reception

    def receive(self, t, port, data):
        """A PCF whose commit is good, with receive time t (first preamble
        byte at the receive pins). The filter sees it once it is stored."""
        byte = 8.0 if port < P["FIRST_XGMII_PORT"] else 0.8
        t_cap = t + (8 + len(data) + 4) * byte + self.cfg.capture_latency
        self.order += 1
        heapq.heappush(self.captures, (t_cap, self.order, t, port, bytes(data)))

    def _on_capture(self, t):
        _, _, t_rx, port, data = heapq.heappop(self.captures)
        self.results.append((t_rx, port, self.capture(t_rx, port, data, t_cap=t)))

    def capture(self, t, port, data, t_cap=None):
        if self.state == DISABLED:
            return None
        cfg = self.cfg
        reason = filter_reason(cfg, self.state, self.tb.cycle, set(self.slots), data, port)
        pcf = Pcf.parse(data) if len(data) >= P["PCF_LEN"] else None
        slot = sender_slot(cfg, pcf) if pcf is not None else NO_SLOT
        if reason is not None:
            self.count("SYNC_REJECT", REJ[reason])
            self.event_log(t, "PCF_REJECT", port, REJ[reason] | (slot << 4))
            return reason
        self.count("SYNC_ACCEPT", slot)
        perm_t = t + cfg.max_delay - pcf.tc_ns()
        held = Held(pcf, port, t, perm_t, slot)
        self.slots[slot] = held
        self.order += 1
        heapq.heappush(self.perm, (perm_t, slot, self.order, held))
        self.diag.setdefault(slot, {})
        self.diag[slot].update(cycle=pcf.icycle, type=pcf.ptype, port=port,
                               members=pcf.membership & 0xFFFF)
        relay = pcf.ptype in (CS, CA) or (not cfg.cm and pcf.ptype == INT)
        ports = cfg.ports & ~(1 << port)
        if relay and ports:
            at = self.now if t_cap is None else t_cap
            self._run_relays(at)
            if len(self.relay_places) >= RELAY_DEPTH:
                self.count("SYNC_REJECT", REJ["RELAY_FULL"])
                self.event_log(t, "PCF_REJECT", port, REJ["RELAY_FULL"] | (slot << 4))
                return None
            end = t + (8 + len(data) + 4) * (8.0 if port < P["FIRST_XGMII_PORT"] else 0.8)
            place = RelayPlace(held, ports, end + cfg.relay_latency)
            held.relay = place
            if not self.relay_places:
                self.relay_head_since = at
            self.relay_places.append(place)
            self._run_relays(at)
        return None

    # Relay queue

    def host_frame(self, first, last):
        """A host frame whose beats came from first to last: a unit frame
        that the builder has taken waits for its end."""
        self.host_frames.append((first, last))

    def _header_in(self, t):
        """When the header beat of a unit frame offered at t goes into the
        host ingress: at once, at the end of the host frame in progress, or
        when that frame is cut after HOST_WAIT_CYCLES."""
        for first, last in self.host_frames:
            last = min(last, self.host_cuts.get((first, last), last))
            if first <= t < last:
                cut = t + HOST_WAIT_CYCLES * CORE_NS
                if last > cut:
                    self.host_cuts[(first, last)] = cut
                    # the cut beat, then the header
                    return cut + 2 * CORE_NS
                return last
        return t

    def _builder_done(self, t):
        return self._header_in(t) + self.cfg.build_ns

    def _relay_event(self):
        """(time, kind) of the next change at the head of the relay queue."""
        if not self.relay_places:
            return None
        head = self.relay_places[0]
        since = self.relay_head_since
        if head.dead:
            return (since + CORE_NS, "skip")
        take = max(head.ready, since, self.builder_free if self.builder_free is not None
                   else since)
        if take <= head.held.perm_t - RELAY_LEAD_NS:
            return (take, "take")
        return None

    def _run_relays(self, t_end):
        while True:
            nxt = self._relay_event()
            if nxt is None or nxt[0] > t_end:
                return
            self._on_relay(nxt[0])

    def _on_relay(self, t):
        nxt = self._relay_event()
        if nxt is None:
            return
        head = self.relay_places.pop(0)
        if nxt[1] == "take":
            head.taken = True
            t_in = self._header_in(t)
            self.builder_free = t_in + self.cfg.build_ns
            held, pcf, cfg = head.held, head.held.pcf, self.cfg
            out = Pcf(pcf.ptype, pcf.icycle, pcf.membership, pcf.sender, pcf.priority,
                      pcf.domain, pcf.tc, cfg.dmac, cfg.switch_mac, cfg.pcf_etype)
            self.sent.append(Sent("relay", out, head.ports, t, tc_base=held.rx_t, rx=held,
                                  t_in=t_in))
        self.relay_head_since = t

    def _kill_relay(self, t, held):
        """The release of a held PCF kills a relay that has not started."""
        place = held.relay
        if place is None or place.taken or place.dead:
            return
        place.dead = True
        self.count("SYNC_REJECT", REJ["RELAY_LATE"])
        self.event_log(t, "PCF_REJECT", held.port, REJ["RELAY_LATE"] | (held.slot << 4))
        if self.relay_places and self.relay_places[0] is place:
            self.relay_head_since = max(self.relay_head_since, t)

    # Time

    def _next(self):
        cands = []
        if self.captures:
            cands.append((self.captures[0][0], -1, "capture"))
        if self.perm:
            cands.append((self.perm[0][0], 0, "perm"))
        if self.tb.next_boundary is not None:
            cands.append((self.tb.boundary_time(), 1, "boundary"))
        cp = self.tb.correction_point()
        if cp is not None:
            cands.append((cp, 2, "correction"))
        if self.state in (TENTATIVE, STABLE) and self.checked_cycle != self.tb.cycle:
            n = self.tb.cycle
            cands.append((max(self.now, self.tb.real(self.check_point(n))), 3, "check"))
        if self.pending_dispatch is not None:
            cands.append((self.pending_dispatch[0], 4, "dispatch"))
        relay = self._relay_event()
        if relay is not None:
            cands.append((relay[0], -2, "relay"))
        if self.candidate is not None:
            close = self.tb.real(self.candidate["end"]) + CLOSE_MARGIN_CYCLES * CORE_NS
            cands.append((close, 5, "candidate"))
        return min(cands) if cands else None

    def check_point(self, n):
        cfg = self.cfg
        ln, d, aw, cd = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
        if cfg.cm:
            return n * ln + d + aw / 2
        return n * ln + 2 * d + aw + cd

    def advance(self, t_end):
        while True:
            nxt = self._next()
            if nxt is None or nxt[0] > t_end:
                break
            t, _, kind = nxt
            self.now = max(self.now, t)
            getattr(self, "_on_" + kind)(t)
        self.now = max(self.now, t_end)

    def _on_perm(self, t):
        _, slot, _, held = heapq.heappop(self.perm)
        if self.slots.get(slot) is held:
            del self.slots[slot]
        self._kill_relay(t, held)
        self.permanent(t, held)

    def _on_boundary(self, t):
        n = self.tb.cross(t)
        if self.state == CS_SENT:
            self.goto(t, CS_WAIT)
        elif self.state == CS_WAIT:
            self.goto(t, LISTEN)
        elif self.state == ACKED:
            self._send_own(t, "ca", CA, n)
            self._tentative_on_ack(t)
        elif self.state == LISTEN and self.cfg.cs_en:
            self.timer -= 1
            if self.timer <= 0:
                # the coldstart opens the switch's time line at cycle 0
                if self._load(t, 0.0, 0):
                    self._send_own(t, "cs", CS, 0)
                    self.goto(t, CS_SENT)

    def _on_correction(self, t):
        self.tb.apply(t)

    def _on_dispatch(self, t):
        _, pcf = self.pending_dispatch
        self.pending_dispatch = None
        self.sent.append(Sent("compressed", pcf, self.cfg.ports, t, tc_base=t,
                              t_in=self._own_in(t)))

    def _send_own(self, t, kind, ptype, icycle):
        cfg = self.cfg
        pcf = Pcf(ptype, icycle, self._own_bit(), cfg.own, cfg.priority, cfg.domain, 0,
                  cfg.dmac, cfg.switch_mac, cfg.pcf_etype)
        self.sent.append(Sent(kind, pcf, cfg.ports, t, tc_base=t, t_in=self._own_in(t)))

    def _own_in(self, t):
        """An own frame goes ahead of relays in the builder, but waits for
        the host frame in progress like them."""
        t_in = self._header_in(t)
        free = t_in + self.cfg.build_ns
        self.builder_free = free if self.builder_free is None else max(self.builder_free, free)
        return t_in

    def _own_bit(self):
        return (1 << self.cfg.own) if self.cfg.own < MASTERS else 0

    def _step(self, t, step_q8, rate=True):
        """Request an offset step (2^-8 ns) from the time base."""
        cfg = self.cfg
        if not cfg.corr_en:
            return
        if self.tb.request(t, step_q8 / Q8):
            self.last_corr = s32(step_q8)
            self.corrections.append((t, step_q8))
            if rate and cfg.rate_en:
                self.tb.set_adj(t, rate_after(self.tb.adj, step_q8, cfg))
        else:
            self.event_log(t, "CORR_REFUSED", 1, 0)

    def _load(self, t, cluster_now, cycle):
        """Take a time line: load the time base so that now is cluster_now
        in cycle number cycle. A refused load returns to listening."""
        if self.tb.load(t, cluster_now, cycle, move=self.cfg.corr_en):
            self.checked_cycle = None
            return True
        self.event_log(t, "CORR_REFUSED", 1, 0)
        self.goto(t, LISTEN)
        return False

    def _timeline(self, t, sched_cl, cycle):
        """A time line from a coldstart, an acknowledge or a compressed
        frame. The first close on it runs no clique check and counts no
        good or bad cycle, with CORR_EN set or clear, since its window may
        have been entered part way."""
        taken = self._load(t, sched_cl, cycle)
        if taken:
            self.skip_check = True
        return taken

    # State machine

    def _tentative_on_ack(self, t):
        """Tentative on an acknowledge. Its cycle carries acknowledges and no
        integration frames, so its close is no good or bad cycle; the
        protocol model runs the first check in the next cycle."""
        self.goto(t, TENTATIVE)
        self.skip_check = True

    def permanent(self, t, held):
        cfg = self.cfg
        pcf = held.pcf
        cl = self.ucl(t)
        ln, d, aw, cd = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
        st = self.state
        diag = self.diag.setdefault(held.slot, {})
        if pcf.ptype == CS:
            if st in (LISTEN, CS_SENT, CS_WAIT, TENTATIVE) and cfg.cs_en \
                    and pcf.sender != cfg.own:
                if self._timeline(t, pcf.icycle * ln + d, pcf.icycle):
                    self.goto(t, ACKED)
            return
        if pcf.ptype == CA:
            sched = pcf.icycle * ln + d
            on_line = abs(cl - sched) <= aw / 2
            if st == LISTEN:
                if self._timeline(t, sched, pcf.icycle):
                    self._tentative_on_ack(t)
            elif st == CS_WAIT and on_line:
                self._tentative_on_ack(t)
            elif st == TENTATIVE and not on_line:
                # another time line: tentative again from its start
                if self._timeline(t, sched, pcf.icycle):
                    self.good = 0
                    self.timer = cfg.tentative
                    self.skip_check = True
            return
        # integration frames
        if cfg.cm and held.slot >= MASTERS:
            return
        if not cfg.cm and held.slot != SLOT_CM:
            return
        if st in (LISTEN, CS_SENT, CS_WAIT):
            self._integrate(t, held, cl)
            return
        if st not in (TENTATIVE, STABLE):
            return
        n = self.ucycle(t)
        later = False
        if self.checked_cycle == n or self.closed_cycle == n:
            # The cycle has been checked, or its candidate has closed after
            # an integration, so a later frame is judged against the next
            # cycle's line and counts in that cycle's check.
            n += 1
            later = self.checked_cycle != n - 1
        if cfg.cm:
            sched = n * ln + d
        else:
            sched = n * ln + 2 * d + aw / 2 + cd
        dev = to_q8(cl - sched)
        diag["deviation"] = dev
        inside = abs(cl - sched) <= aw / 2 and pcf.icycle == n
        if not inside:
            self.count("SYNC_WINDOW", held.slot)
            self.event_log(t, "SYNC_WINDOW", held.port, held.slot)
        if later:
            self.next_cycle.append((inside, dev, pcf))
        else:
            self._judged(inside, dev, pcf)

    def _judged(self, inside, dev, pcf):
        """An integration frame in or out of schedule in the cycle to check."""
        if inside:
            if self.cfg.cm:
                self.in_devs[pcf.sender] = dev
                self.in_members |= pcf.membership
                self.in_senders.add(pcf.sender)
            else:
                self.cm_in = (dev, pcf.membership)
        elif self.cfg.cm:
            self.out_senders.add(pcf.sender)
        else:
            self.cm_out = 1

    def _integrate(self, t, held, cl):
        cfg = self.cfg
        pcf = held.pcf
        ln, d, aw, cd = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
        if not cfg.cm:
            if popcount(pcf.membership) >= cfg.int_min:
                sched = pcf.icycle * ln + 2 * d + aw / 2 + cd
                if self._timeline(t, sched, pcf.icycle):
                    self.goto(t, STABLE)
                    self.cm_in = (0, pcf.membership)
                    self.integrated = True
            return
        # the first frame opens a candidate time line, frames of its cycle
        # within AW of it join, and the decision falls at the end of that window
        cand = self.candidate
        if cand is None:
            self.candidate = {"cycle": pcf.icycle, "first": cl, "end": cl + aw,
                              "frames": {pcf.sender: (cl, pcf.membership)}}
        elif pcf.icycle == cand["cycle"] and cl - cand["first"] <= aw:
            cand["frames"].setdefault(pcf.sender, (cl, pcf.membership))

    def _on_candidate(self, t):
        cfg = self.cfg
        cand, self.candidate = self.candidate, None
        if self.state not in (LISTEN, CS_SENT, CS_WAIT) or len(cand["frames"]) < cfg.int_min:
            return
        ln, d = cfg.icycle_len, cfg.max_delay
        sched = cand["cycle"] * ln + d
        group = [(p, sender, mb) for sender, (p, mb) in sorted(cand["frames"].items())]
        devs = [to_q8(p - sched) for p, _, _ in group]
        m = ft_median(devs)
        cl = self.ucl(t)
        if not self._load(t, cl - m / Q8, cand["cycle"]):
            return
        self.goto(t, STABLE)
        # the frames it integrates on are compressed in their own cycle,
        # and they alone are in schedule there
        self.checked_cycle = None
        self.closed_cycle = cand["cycle"]
        self.in_devs = {s: dv - m for (p, s, mb), dv in zip(group, devs)}
        self.in_senders = {s for _, s, _ in group}
        self.out_senders = set()
        self.in_members = 0
        for _, _, mb in group:
            self.in_members |= mb
        self.integrated = True

    def _on_check(self, t):
        cfg = self.cfg
        n = self.tb.cycle
        self.checked_cycle = n
        if cfg.cm:
            ins = set(self.in_senders)
            outs = self.out_senders - ins
            n_in, n_out = len(ins), len(outs)
            in_mask = sum(1 << s for s in ins)
            out_mask = sum(1 << s for s in outs)
        else:
            n_in = popcount(self.cm_in[1]) if self.cm_in else 0
            n_out = self.cm_out if self.cm_in is None else 0
            in_mask = self.cm_in[1] & 0xFFFF if self.cm_in else 0
            out_mask = 0
        self.seen_reg = in_mask | (out_mask << 16)
        for s in range(MASTERS):
            slot_diag = self.diag.get(s)
            if slot_diag is not None:
                slot_diag["in"] = (in_mask >> s) & 1
        devs = list(self.in_devs.values())
        cm_in = self.cm_in
        integrated = self.integrated
        self.integrated = False
        self.in_devs, self.in_senders, self.out_senders = {}, set(), set()
        self.in_members_cycle, self.in_members = self.in_members, 0
        self.cm_in, self.cm_out = None, 0
        self.closed_cycle = None
        for inside, dev, pcf in self.next_cycle:
            self._judged(inside, dev, pcf)
        self.next_cycle = []

        skip, self.skip_check = self.skip_check, False
        # clique checks
        if not skip and n_out > n_in:
            self.count("SYNC_CLIQUE", P["SYNC_CLIQUE_ASYNCHRONOUS"])
            self.event_log(t, "SYNC_CLIQUE", 0, P["SYNC_CLIQUE_ASYNCHRONOUS"])
            self.goto(t, LISTEN)
            return
        if not skip and self.state == STABLE and n_in < cfg.sync_min:
            self.count("SYNC_CLIQUE", P["SYNC_CLIQUE_SYNCHRONOUS"])
            self.event_log(t, "SYNC_CLIQUE", 0, P["SYNC_CLIQUE_SYNCHRONOUS"])
            self.goto(t, LISTEN)
            return
        if not skip and self.state == TENTATIVE:
            if n_in >= cfg.sync_min:
                self.good += 1
                if self.good >= cfg.stable:
                    self.goto(t, STABLE)
            else:
                self.good = 0
                self.timer -= 1
                if self.timer <= 0:
                    self.goto(t, LISTEN)
                    return

        # compression and correction
        if cfg.cm:
            if not devs:
                return
            m = ft_median(devs)
            self.status_members = (self.in_members_cycle | self._own_bit()) & 0xFFFF
            pcf = Pcf(INT, n, self.in_members_cycle | self._own_bit(), cfg.own, cfg.priority,
                      cfg.domain, 0, cfg.dmac, cfg.switch_mac, cfg.pcf_etype)
            ln, d, aw, cd = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
            self.median = m
            if not integrated:
                self._step(t, -m)
            disp = n * ln + d + aw / 2 + cd + m / Q8
            self.pending_dispatch = (self.tb.real(disp), pcf)
        elif cm_in is not None:
            self.status_members = cm_in[1] & 0xFFFF
            if not integrated:
                self._step(t, -cm_in[0])

    # Registers

    def status_word(self):
        return (self.state << P["SYNC_STATUS_STATE_LSB"]) \
            | ((self.good & 0xFF) << P["SYNC_STATUS_GOOD_LSB"]) \
            | (self.status_members << P["SYNC_STATUS_MEMBERS_LSB"])

    def rate_adj_word(self):
        return self.tb.adj & 0xFFFFFFFF


# Masters

class MasterConfig:
    def __init__(self, icycle_len, max_delay, accept, comp_delay, int_min=2, sync_min=2,
                 listen=2, tentative=3, stable=2, domain=0, priority=0, cm_id=0x10):
        self.icycle_len = icycle_len
        self.max_delay = max_delay
        self.accept = accept
        self.comp_delay = comp_delay
        self.int_min = int_min
        self.sync_min = sync_min
        self.listen = listen
        self.tentative = tentative
        self.stable = stable
        self.domain = domain
        self.priority = priority
        self.cm_id = cm_id


class Master:
    """A synchronization master as the reference's masters behave: it sends
    at its integration cycle starts, corrects its clock by the compressed
    frame and runs the four-step coldstart and the clique checks."""

    def __init__(self, ident, cfg, ppm=0.0, t_on=0.0, clock0=0.0, listen_extra=None,
                 send_delay=0.0):
        self.id = ident
        self.cfg = cfg
        self.ppm = ppm
        self.t_on = t_on
        self.clock0 = clock0
        self.corr = 0.0
        self.send_delay = send_delay       # wait on a shared link, recorded in the TC
        self.listen_cycles = cfg.listen + (ident if listen_extra is None else listen_extra)
        self.state = None
        self.states = []
        self.good = 0
        self.timer = 0
        self.next_b = None
        self.inbox = []
        self.order = 0
        self.outbox = []                   # (real time of send, Pcf)
        self.m_in = 0
        self.m_out = 0
        self.check_at = None
        self.silent = False                # a master that sends nothing
        self.rogue = False                 # sends every cycle, ignores every frame
        self.shift_ns = 0.0                # sends this far off its cycle start
        self.corrections = []
        self.cliques = []

    # Clock

    def local(self, t):
        return (t - self.t_on) * (1 + self.ppm * 1e-6) + self.clock0

    def cluster(self, t):
        return self.local(t) + self.corr

    def real(self, cl):
        return self.t_on + (cl - self.corr - self.clock0) / (1 + self.ppm * 1e-6)

    def real_of_local(self, lt):
        return self.t_on + (lt - self.clock0) / (1 + self.ppm * 1e-6)

    def set_cluster(self, t, cl):
        """Step the clock so that it reads cl at t."""
        step = cl - self.cluster(t)
        self.corr += step
        return step

    def _realign(self, t):
        ln = self.cfg.icycle_len
        self.next_b = (int(self.cluster(t) // ln) + 1) * ln

    # Events

    def power_up(self, t):
        self.goto(t, LISTEN)
        self._realign(t)

    def goto(self, t, state):
        self.state = state
        self.states.append((t, state))
        if state == LISTEN:
            self.timer = self.listen_cycles
            self.check_at = None
        if state == TENTATIVE:
            self.timer = self.cfg.tentative
            self.good = 0
        if state in (TENTATIVE, STABLE):
            self.m_in = self.m_out = 0

    def next_time(self):
        cands = []
        if self.next_b is not None:
            cands.append(self.real(self.next_b))
        if self.inbox:
            cands.append(self.inbox[0][0])
        if self.check_at is not None:
            cands.append(self.real(self.check_at))
        return min(cands) if cands else None

    def deliver(self, t_rx, data):
        """A frame whose first preamble byte reached the master at t_rx."""
        pcf = Pcf.parse(data)
        if pcf.sender == self.id:
            return
        tc = pcf.tc % 2**64
        if tc >> 63 or tc > self.cfg.max_delay << 16:
            return
        perm_local = self.local(t_rx) + self.cfg.max_delay - pcf.tc_ns()
        perm_t = self.real_of_local(perm_local)
        self.order += 1
        heapq.heappush(self.inbox, (perm_t, self.order, pcf))

    def advance(self, t_end):
        while True:
            nxt = self.next_time()
            if nxt is None or nxt > t_end + 1e-9:
                break
            if self.inbox and self.inbox[0][0] <= nxt + 1e-9:
                t, _, pcf = heapq.heappop(self.inbox)
                self.permanent(t, pcf)
            elif self.check_at is not None and self.real(self.check_at) <= nxt + 1e-9:
                t = self.real(self.check_at)
                self.check_at = None
                self.check(t)
            else:
                t = self.real(self.next_b)
                self.next_b += self.cfg.icycle_len
                self.cycle_start(t, int(round(self.cluster(t) / self.cfg.icycle_len)))

    def _frame(self, ptype, icycle):
        cfg = self.cfg
        return Pcf(ptype, icycle, 1 << self.id, self.id, cfg.priority, cfg.domain,
                   int(self.send_delay * 65536), SYNC_DMAC_DEFAULT,
                   0x020000001000 + self.id)

    def _send(self, t, ptype, icycle):
        if self.silent:
            return
        pcf = self._frame(ptype, icycle)
        self.outbox.append((t + self.send_delay + self.shift_ns, pcf))

    def cycle_start(self, t, n):
        cfg = self.cfg
        ln = cfg.icycle_len
        st = self.state
        if self.rogue:
            self._send(t, INT, n)
        elif st == LISTEN:
            self.timer -= 1
            if self.timer <= 0:
                # the coldstart opens a time line at cycle 0
                self.set_cluster(t, 0.0)
                self.next_b = ln
                self._send(t, CS, 0)
                self.goto(t, CS_SENT)
        elif st == CS_SENT:
            self.goto(t, CS_WAIT)
        elif st == CS_WAIT:
            self.goto(t, LISTEN)
        elif st == ACKED:
            # the first check comes in the next cycle
            self._send(t, CA, n)
            self.goto(t, TENTATIVE)
        elif st in (TENTATIVE, STABLE):
            self._send(t, INT, n)
            self.check_at = n * ln + 2 * cfg.max_delay + cfg.accept + cfg.comp_delay

    def go_rogue(self, t, offset_ns):
        """From now on the master's clock is offset_ns ahead and it sends its
        integration frame every cycle whatever it receives."""
        self.rogue = True
        self.corr += offset_ns
        self.check_at = None

    def permanent(self, t, pcf):
        if self.rogue:
            return
        cfg = self.cfg
        ln, d, aw, cd = cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay
        cl = self.cluster(t)
        st = self.state
        if pcf.ptype == CS:
            if st in (LISTEN, CS_SENT, CS_WAIT, TENTATIVE):
                self.set_cluster(t, pcf.icycle * ln + d)
                self._realign(t)
                self.goto(t, ACKED)
            return
        if pcf.ptype == CA:
            if st == CS_WAIT and abs(cl - (pcf.icycle * ln + d)) <= aw / 2:
                self.goto(t, TENTATIVE)
            return
        if pcf.sender != cfg.cm_id:
            return
        sched = pcf.icycle * ln + 2 * d + aw / 2 + cd
        members = popcount(pcf.membership)
        if st in (LISTEN, CS_SENT, CS_WAIT):
            if members >= cfg.int_min:
                self.set_cluster(t, sched)
                self._realign(t)
                self.goto(t, STABLE)
                self.m_in = members
                self.check_at = sched + aw / 2
            return
        if st not in (TENTATIVE, STABLE):
            return
        n = int((cl + aw) // ln)
        inside = abs(cl - sched) <= aw / 2 and pcf.icycle == n
        if inside:
            self.m_in = members
            self.corrections.append((t, sched - cl))
            self.set_cluster(t, cl + (sched - cl))
        else:
            self.m_out = max(self.m_out, members)

    def check(self, t):
        cfg = self.cfg
        m_in, m_out = self.m_in, self.m_out
        self.m_in = self.m_out = 0
        if self.state not in (TENTATIVE, STABLE):
            return
        if m_out > m_in:
            self.cliques.append((t, "asynchronous"))
            self.goto(t, LISTEN)
        elif self.state == STABLE:
            if m_in < cfg.sync_min:
                self.cliques.append((t, "synchronous"))
                self.goto(t, LISTEN)
        elif m_in >= cfg.sync_min:
            self.good += 1
            if self.good >= cfg.stable:
                self.goto(t, STABLE)
        else:
            self.good = 0
            self.timer -= 1
            if self.timer <= 0:
                self.goto(t, LISTEN)


# A network of masters and one or two switches

def wire_ns(port, stored_len):
    byte = 8.0 if port < P["FIRST_XGMII_PORT"] else 0.8
    return (8 + stored_len + 4 + 12) * byte


class Network:
    """Masters on switch ports, played against switch models. Frames from a
    master reach its switch at the time they start on the wire; frames the
    switch sends leave after a fixed egress latency with the transparent
    clock counting from their dispatch point or receive time."""

    def __init__(self, switches, egress_latency=250.0):
        self.switches = switches          # name -> SyncSwitch
        self.masters = []                 # (Master, switch name, port)
        self.links = {}                   # (switch, port) -> (switch, port) between switches
        self.egress_latency = egress_latency
        self.now = 0.0
        self.wire = []                    # (t_start, switch, port, direction, Pcf)
        self.port_free = Counter()
        self._delivered = {name: 0 for name in switches}
        self.precision = []               # (cycle end time, spread ns)

    def add_master(self, master, switch, port):
        self.masters.append((master, switch, port))

    def connect(self, a, port_a, b, port_b):
        self.links[(a, port_a)] = (b, port_b)
        self.links[(b, port_b)] = (a, port_a)

    def run_until(self, t_end, step=50.0):
        t = self.now
        while t < t_end:
            t = min(t + step, t_end)
            self._step_to(t)
        # frames given to a switch for a time already reached still count
        self._step_to(max(t, t_end))
        self.now = max(self.now, t_end)

    def _step_to(self, t):
        for m, sw, port in self.masters:
            m.advance(t)
            for t_send, pcf in m.outbox:
                start = max(t_send, self.port_free[(sw, port)])
                self.port_free[(sw, port)] = start + wire_ns(port, 60)
                self.wire.append((start, sw, port, "in", pcf))
                self.switches[sw].receive(start, port, pcf.data())
            m.outbox.clear()
        for name, sw in self.switches.items():
            sw.advance(t)
            new = sw.sent[self._delivered[name]:]
            self._delivered[name] = len(sw.sent)
            for s in new:
                for port in range(P["NET_PORTS"]):
                    if not (s.ports >> port) & 1:
                        continue
                    start = max(s.t_in + self.egress_latency, self.port_free[(name, port, "tx")])
                    self.port_free[(name, port, "tx")] = start + wire_ns(port, 60)
                    out = Pcf.parse(s.pcf.data())
                    out.tc = (s.pcf.tc + int(round((start - s.tc_base) * 65536))) % 2**64
                    self.wire.append((start, name, port, "out", out))
                    for m, msw, mport in self.masters:
                        if msw == name and mport == port:
                            m.deliver(start, out.data())
                    peer = self.links.get((name, port))
                    if peer is not None:
                        self.switches[peer[0]].receive(start, peer[1], out.data())

    def spread(self, t, include=("switch",)):
        """Largest difference between the cluster clocks of every synchronized
        master and the switches at real time t."""
        clocks = [m.cluster(t) for m, _, _ in self.masters if m.state in (TENTATIVE, STABLE)]
        for sw in self.switches.values():
            if sw.state in (TENTATIVE, STABLE):
                clocks.append(sw.tb.cluster(t) + sw.tb.pending * 0)
        return max(clocks) - min(clocks) if len(clocks) > 1 else 0.0
