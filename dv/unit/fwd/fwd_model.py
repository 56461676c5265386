"""Transaction-level model of the commit stage and queue manager, written
from the unit's specification (doc/units/fwd.rst)."""

from dataclasses import dataclass, field

from fwd_fields import P

PORTS = P["ALL_PORTS"]
HOST = P["HOST_PORT"]
POOL = P["QPOOL_ENTRIES"]
CLASS_BE, CLASS_RC, CLASS_TT, CLASS_PCF = (P["CLASS_BE"], P["CLASS_RC"], P["CLASS_TT"],
                                           P["CLASS_PCF"])
Q_PCF, Q_RACE, Q_RC, Q_BE = P["QTYPE_PCF"], P["QTYPE_RACE"], P["QTYPE_RC"], P["QTYPE_BE"]


def bits(mask):
    return [p for p in range(PORTS) if mask >> p & 1]


def cells(length):
    return (length + 63) // 64


@dataclass
class Commit:
    port: int
    cls: int
    head: int
    length: int = 60
    mask: int = 0
    race: int = 0
    flow: int = 0
    flow_valid: bool = False
    max_len: int = 0
    lag: int = 0
    plog2: int = 0
    reason: int = 0
    tail: int = 0
    ncells: int = 1
    vlan: bool = False
    rtag: bool = False
    kind: int = 0
    seq: int = 0
    tag_period: int = 0
    drop: bool = False
    ts: int = 0
    pcf_type: int = 0
    pcf_sender: int = 0
    pcf_icycle: int = 0
    pcf_membership: int = 0
    pcf_priority: int = 0
    pcf_domain: int = 0
    pcf_tc: int = 0


@dataclass
class Event:
    port: int
    flow: int
    release: bool
    cycle: int
    launch: int


@dataclass
class Slot:
    valid: bool = False
    due: int = 0
    pend: int = 0
    head: int = 0
    length: int = 0
    tag: bool = False
    vlan: bool = False
    src: int = 0


@dataclass
class FlowState:
    seq: int = 0
    sync: bool = False
    idle: int = 0
    plog2: int = 0
    disp_valid: bool = False
    disp: int = 0
    slots: list = field(default_factory=lambda: [Slot(), Slot()])
    es_queued: int = 0      # end-system ports whose race queue may hold a frame


@dataclass
class Config:
    es: int = 0
    hold: int = 0
    window: int = 16
    resync: int = 0
    rsv_pcf: int = 0
    rsv_race: int = 0
    sync_en: bool = False
    host_pcf_room: bool = True
    qlim: list = field(default_factory=lambda: [4095] * (PORTS * 4))


class FwdModel:
    def __init__(self, cfg):
        self.cfg = cfg
        self.flows = {}
        self.queues = [[] for _ in range(PORTS * 4)]
        self.held = [0] * (PORTS * 4)
        self.used = {Q_PCF: 0, Q_RACE: 0, "other": 0}
        self.refs = {}          # head -> references still out
        self.cev = []           # (code, index)
        self.eev = []           # (code, port, flow)
        self.rel = []           # (head, count)
        self.ttq = []           # (port, entry dict, launch, release)
        self.ev_done = []       # ports in order
        self.cap = []           # PCF capture words, in order
        self.push = []          # receive times of host PCF copies, in order
        self.rx_time = 0
        self.rr_last = PORTS - 1
        self.last_launch = {}   # port -> cycle a launch request was decided
        self.room_last = dict(self.used)
        self.room_now = dict(self.used)
        self.adm_last = 0
        self.adm_now = 0

    def flow(self, f):
        return self.flows.setdefault(f, FlowState())

    # arbitration among the requests of one cycle
    def grant(self, reqs):
        """reqs: the waiting commit of each requesting port; returns the
        port granted when the commit stage takes one."""
        hi = [r.port for r in reqs if r.cls in (CLASS_PCF, CLASS_TT)]
        group = sorted(hi if hi else [r.port for r in reqs])
        after = [p for p in group if p > self.rr_last]
        self.rr_last = after[0] if after else group[0]
        return self.rr_last

    # admission
    def tick(self):
        """Start of a cycle: the pool room of the cycle after next is taken
        from the counts now."""
        self.room_last = self.room_now
        self.room_now = dict(self.used)
        self.adm_last = self.adm_now
        self.adm_now = 0

    def _room(self, qtype):
        used = self.room_last
        free = POOL - (used[Q_PCF] + used[Q_RACE] + used["other"])
        sp = max(0, self.cfg.rsv_pcf - used[Q_PCF])
        sr = max(0, self.cfg.rsv_race - used[Q_RACE])
        if qtype == Q_PCF:
            room = free - sr
        elif qtype == Q_RACE:
            room = free - sp
        else:
            room = free - sp - sr
        return max(0, min(31, room) - self.adm_last)

    def admit(self, qtype, want, entry):
        room = self._room(qtype)
        granted = 0
        c = cells(entry["len"])
        host_pcf = entry["reason"] == P["HOST_REASON_PCF"]
        for p in bits(want):
            q = p * 4 + qtype
            if p == HOST and host_pcf and not self.cfg.host_pcf_room:
                continue
            if self.held[q] + c <= self.cfg.qlim[q] and room > 0:
                granted |= 1 << p
                room -= 1
        for p in bits(want & ~granted):
            self.cev.append((P["CEV_QUEUE_FULL"], p * 4 + qtype))
        self.adm_now += len(bits(granted))
        if granted >> HOST & 1 and host_pcf:
            self.push.append(self.rx_time)
        for p in bits(granted):
            q = p * 4 + qtype
            self.held[q] += c
            self.queues[q].append(dict(entry))
            self.used[qtype if qtype in (Q_PCF, Q_RACE) else "other"] += 1
        return granted

    @staticmethod
    def capture_word(r):
        fields = [("PCFC_PORT_LSB", r.port), ("PCFC_TS_LSB", r.ts), ("PCFC_TYPE_LSB", r.pcf_type),
                  ("PCFC_SENDER_LSB", r.pcf_sender), ("PCFC_ICYCLE_LSB", r.pcf_icycle),
                  ("PCFC_MEMBERSHIP_LSB", r.pcf_membership), ("PCFC_PRIORITY_LSB", r.pcf_priority),
                  ("PCFC_DOMAIN_LSB", r.pcf_domain), ("PCFC_TC_LSB", r.pcf_tc),
                  ("PCFC_LEN_LSB", r.length), ("PCFC_VLAN_BIT", int(r.vlan))]
        w = 0
        for name, value in fields:
            w |= value << P[name]
        return w

    def pop(self, q):
        entry = self.queues[q].pop(0)
        self.held[q] -= cells(entry["len"])
        qtype = q % 4
        self.used[qtype if qtype in (Q_PCF, Q_RACE) else "other"] -= 1
        return entry

    def pool_free(self):
        return POOL - sum(self.used.values())

    # periods
    @staticmethod
    def period(cycle, k):
        return cycle & ~((1 << k) - 1)

    def commit(self, r, cycle, now=0):
        """Returns the reference count written for the frame; now is the
        cycle of the commit's admission stage."""
        entry = dict(head=r.head, len=r.length, tag_set=0, kind=0,
                     tc_add=int(r.cls == CLASS_PCF), vlan=int(r.vlan), src=r.port,
                     reason=r.reason)
        self.rx_time = r.ts
        if r.drop:
            return self._ref(r, 0)
        if r.flow_valid and r.max_len and r.length > r.max_len:
            self.cev.append((P["CEV_FLOW_MAXLEN"], r.flow))
            return self._ref(r, 0)
        if r.cls != CLASS_TT:
            qtype = {CLASS_PCF: Q_PCF, CLASS_RC: Q_RC}.get(r.cls, Q_BE)
            mask = r.mask
            if self.cfg.sync_en and r.cls == CLASS_PCF and r.port < HOST:
                self.cap.append(self.capture_word(r))
                mask &= 1 << HOST
            g = self.admit(qtype, mask, entry)
            return self._ref(r, len(bits(g)))

        entry.update(tag_set=int(r.rtag), kind=P["KIND_CLONE"])
        hostbit = 1 << HOST
        # every network port of the TT mask is held
        hold = r.mask & ~hostbit if r.flow_valid else 0
        race = r.race & ~hostbit & ~self.cfg.es
        end_system_race = hold & self.cfg.es & ~self.cfg.hold
        host = r.mask & hostbit
        if not r.flow_valid:
            g = self.admit(Q_RACE, race | host, entry)
            return self._ref(r, len(bits(g)))

        fs = self.flow(r.flow)
        k = r.plog2
        if r.rtag:
            if not fs.sync:
                verdict = "accept"
            else:
                d = (r.seq - fs.seq) % 65536
                verdict = "dup" if d == 0 else "accept" if d <= self.cfg.window else "stale"
        else:
            verdict = "accept"
        pnow = self.period(cycle, k)
        t = r.tag_period & ~((1 << k) - 1) & 0xFF if r.rtag else pnow & 0xFF
        src = pnow - ((pnow - t) % 256)
        due = src + r.lag * (1 << k)
        alloc = None
        if verdict == "accept" and hold:
            live = [s.valid and not self.period(cycle, k) > s.due for s in fs.slots]
            late = due < pnow
            late |= fs.disp_valid and due <= fs.disp
            late |= any(live[i] and fs.slots[i].due == due for i in range(2))
            free = [i for i in range(2) if not live[i]]
            if late or not free:
                verdict = "late"
            else:
                alloc = free[0]
        code = {"accept": "CEV_FLOW_ACCEPT", "dup": "CEV_FLOW_DUP", "stale": "CEV_FLOW_STALE",
                "late": "CEV_FLOW_LATE"}[verdict]
        self.cev.append((P[code], r.flow))
        if verdict == "late":
            self.eev.append((P["EEV_FLOW_LATE"], r.port, r.flow))
        if verdict != "accept":
            return self._ref(r, 0)

        if r.rtag:
            fs.seq, fs.sync = r.seq, True
        fs.idle = 0
        fs.plog2 = k
        # race copies beyond the reference count are not offered
        hold_n = len(bits(hold))
        trim = 0
        left = (1 << P["REF_COUNT_W"]) - 1 - hold_n
        for p in bits(race | host):
            if left:
                trim |= 1 << p
                left -= 1
        end_system_want = 0
        empty = sum(1 << p for p in range(PORTS) if self.held[p * 4 + Q_RACE] == 0)
        if alloc is not None:
            other = fs.slots[1 - alloc]
            keep = other.pend if other.valid else 0
            recent = sum(1 << p for p, t in self.last_launch.items() if 1 <= now - t <= 255)
            end_system_want = end_system_race & ~keep & ~recent
            old = fs.slots[alloc]
            if old.valid and old.pend:
                self._overdue(r.flow, old)
        want = trim | end_system_want
        room_before = want
        g = self.admit_trimmed(want, race | host | end_system_want, entry)
        del room_before
        pend = 0
        if alloc is not None:
            raced = end_system_want & g
            pend = hold & ~raced
            fs.es_queued = raced | (fs.es_queued & ~empty)
            fs.slots[alloc] = Slot(True, due, pend, r.head, r.length, r.rtag, r.vlan, r.port)
        return self._ref(r, len(bits(g)) + len(bits(pend)))

    def admit_trimmed(self, want, full, entry):
        g = self.admit(Q_RACE, want, entry)
        for p in bits(full & ~want):
            self.cev.append((P["CEV_QUEUE_FULL"], p * 4 + Q_RACE))
        return g

    def _ref(self, r, count):
        if count:
            self.refs[r.head] = self.refs.get(r.head, 0) + count
        return count

    def _overdue(self, f, slot):
        n = len(bits(slot.pend))
        self.rel.append((slot.head, n))
        self.refs[slot.head] -= n
        self.cev.append((P["CEV_FLOW_OVERDUE"], f))
        self.eev.append((P["EEV_OVERDUE"], 0, f))

    def event(self, e, now):
        """now: the cycle of the event's admission stage."""
        fs = self.flow(e.flow)
        match = [i for i in range(2) if fs.slots[i].valid and
                 (fs.slots[i].due & 0xFF) == (e.cycle & 0xFF)]
        if not e.release:
            if not fs.disp_valid or e.cycle > fs.disp:
                fs.disp_valid, fs.disp = True, e.cycle
        empty = sum(1 << p for p in range(PORTS) if self.held[p * 4 + Q_RACE] == 0)
        queued = fs.es_queued & ~empty
        fs.es_queued = queued
        if match and fs.slots[match[0]].pend >> e.port & 1 and queued >> e.port & 1:
            # an older frame may still wait in the port's race queue
            s = fs.slots[match[0]]
            s.pend &= ~(1 << e.port)
            self.rel.append((s.head, 1))
            self.refs[s.head] -= 1
            self.cev.append((P["CEV_QUEUE_FULL"], e.port * 4 + Q_RACE))
        elif match:
            s = fs.slots[match[0]]
            if s.pend >> e.port & 1:
                self.last_launch[e.port] = now
                s.pend &= ~(1 << e.port)
                entry = dict(head=s.head, len=s.length, tag_set=int(s.tag), kind=0, tc_add=0,
                             vlan=int(s.vlan), src=s.src, reason=0)
                self.ttq.append((e.port, entry, e.launch, int(e.release)))
        elif not e.release:
            self.cev.append((P["CEV_TT_MISS"], e.port))
            self.eev.append((P["EEV_TT_MISS"], e.port, e.flow))
        self.ev_done.append(e.port)

    def sweep(self, cycle):
        for f in sorted(self.flows):
            fs = self.flows[f]
            k = fs.plog2
            pnow = self.period(cycle, k)
            fs.idle = min(fs.idle + 1, 255)
            if self.cfg.resync and fs.idle >= self.cfg.resync:
                fs.sync = False
            if fs.disp_valid and pnow > fs.disp:
                fs.disp_valid = False
            for i in range(2):
                s = fs.slots[i]
                if s.valid and pnow > s.due:
                    if s.pend:
                        self._overdue(f, s)
                    fs.slots[i] = Slot()
                    break
