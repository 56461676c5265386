"""Seeded mixed traffic on every network port and the host, predicted by
the model: best-effort unicast, multicast and flood, policed RC flows, TT
flows with clones and races, PCFs, receive errors, host backpressure,
table writes in mid-traffic and one port whose queue fills and drops."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from top_common import (HOST, P, add_tt_flow, add_unicast, am, frames,
                        load_schedule, station)
from als_env import GMII_PORTS, NET_PORTS, XGMII_PORTS

E = am.SchedEntry

TAG_VID = 5
# On this VLAN every station sits on its partner port, so a key that lost
# the high VID bits would deliver to the wrong port
HIGH_VID = 0x105
# 0x305 has no entry, but its low 8 bits are TAG_VID
MISS_VIDS = (7, 0x305)
GROUPS = [0x01005E000001, 0x01005E000002, 0x01005E000003]
PCF_DST = 0xFFFFFFFFFFFF
CHURN = [station(0x500 + i) for i in range(4)]
RC_FLOWS = {40: 0x600, 41: 0x601, 42: 0x602}
RC_GAP_NS = 20_000
RC_MAX_LEN = 400
FILL_FRAMES = 20
FILL_LEN = 1000
FILL_QLIM = 0x30
QLIM_CELLS = 0x200

# (flow, source port, hold ports, launch offsets); race ports and clone
# sources are drawn per seed
TT_FLOWS = [
    (101, 0, (3,), {3: 6_000}),
    (102, 8, (1, 9), {1: 7_000, 9: 7_500}),
    (103, HOST, (5,), {5: 5_000}),
    (104, 6, (7, 8), {7: 8_000, 8: 8_200}),
]
TT_SEND_NS = 1_000
CLONE_NS = (700, 1_400)

# Ports that carry no TT copy, so one of them can be filled
FILL_CANDIDATES = (0, 2, 6)
RACE_1G = tuple(p for p in GMII_PORTS if p not in FILL_CANDIDATES)

# Shares of the picks on 1G, 10G and host ports
MULTICAST_SHARE = 0.18
HOST_SHORT_SHARE = 0.4

# With cover set, each of these is sent early in every seed, whatever the
# draws; the limits of the frame lengths go first
OWED_KINDS = ("unicast", "to_host", "multicast", "flood", "flood_vid", "churn", "pcf",
              "fcs", "runt", "giant", "symbol", "host_short", "rc", "rc_long")
ERROR_KINDS = ("fcs", "runt", "giant", "symbol")
MULTI_KINDS = ("multicast", "flood", "flood_vid", "pcf")


def length_deck(rng, limits_first=False):
    """Every untagged stored length from 60 to 1,518 and every tagged one
    to 1,522, in a seeded order."""
    deck = [(False, n) for n in range(P["MIN_FRAME_STORED"], 1519)]
    deck += [(True, n) for n in range(P["MIN_FRAME_STORED"], 1523)]
    rng.shuffle(deck)
    if limits_first:
        limits = length_limits()
        deck = limits + [entry for entry in deck if entry not in limits]
    return deck


def length_limits():
    """Shortest and longest stored frames, tagged and untagged, up to the
    largest a port takes."""
    low, high = P["MIN_FRAME_STORED"], P["MAX_FRAME_STORED"]
    return [(False, low), (True, low), (False, 1518), (True, 1522), (False, high), (True, high)]


def is_tagged(data):
    return data[12:14] == P["ETYPE_VLAN"].to_bytes(2, "big")


def vid_of(data):
    if not is_tagged(data) or len(data) < 16:
        return None
    return int.from_bytes(data[14:16], "big") & 0xFFF


def partner(port):
    """The port a station's HIGH_VID entry sends to."""
    return port if port == HOST else port ^ 1


def address(port, vid=None):
    """Station address whose entry on vid sends to port."""
    return station(0x200 + (partner(port) if vid == HIGH_VID else port))


def draw_tt_flows(rng):
    """Race ports and clone sources of the TT flows. Flows 101 and 103
    race to one 10G port each and flow 104 to port 9 in half the seeds,
    and each flow races to one 1G port in 60% of the seeds. Flows 101 and
    102 always have a clone, 103 and 104 in half the seeds, each from a
    port that sends no other TT frame."""
    fast = rng.sample(list(XGMII_PORTS), 2)
    sources = {f[1] for f in TT_FLOWS}
    flows = []
    for flow, src, hold, launches in TT_FLOWS:
        race = []
        if flow == 101:
            race.append(fast[0])
        elif flow == 103:
            race.append(fast[1])
        elif flow == 104 and rng.random() < 0.5:
            race.append(9)
        slow = [p for p in RACE_1G if p not in hold and p != src]
        if rng.random() < 0.6:
            race.append(rng.choice(slow))
        clone = None
        if flow in (101, 102) or rng.random() < 0.5:
            free = [p for p in NET_PORTS
                    if p not in sources and p not in hold and p not in race]
            clone = rng.choice(free)
            sources.add(clone)
        flows.append((flow, src, hold, tuple(race), clone, launches))
    return flows


class RandomTraffic:
    def __init__(self, env, seed, duration_ns, whole_deck=False, util_1g=0.4, util_10g=0.25,
                 cover=False):
        self.env = env
        self.rng = random.Random(seed)
        self.seed = seed
        self.duration_ns = duration_ns
        self.whole_deck = whole_deck
        self.cover = cover
        self.deck = length_deck(self.rng, limits_first=cover)
        self.deck_pos = 0
        self.owed = list(OWED_KINDS) if cover else []
        self.lengths_sent = set()
        self.port_sends = Counter()
        self.host_stalls = 0
        self.tt_cycles = 0
        self.churn_pending = Counter()
        self.util = {p: util_1g for p in GMII_PORTS}
        self.util.update({p: util_10g for p in XGMII_PORTS})
        self.util[HOST] = 0.05
        self.reserved = {p: [] for p in range(P["ALL_PORTS"])}
        self.inject = {p: [] for p in range(P["ALL_PORTS"])}
        self.blocked = set()
        self.quiet = set()
        self.no_multi = False
        self.stop = False
        self.loose = False
        self.loose_ports = set()
        self.held_ports = set()
        self.kinds = Counter()
        self.rc_last = {}
        self.churn_entry = {}
        self.fill_port = FILL_CANDIDATES[seed % len(FILL_CANDIDATES)]
        self.fill_done = False
        self.fill_held = None
        self.fill_taken = 0
        self.tt_flows = draw_tt_flows(random.Random(seed * 31 + 7))
        self.tasks = []
        self.tags = 0

    # Set-up

    async def setup(self):
        env = self.env
        rng = self.rng
        for p in range(P["ALL_PORTS"]):
            await add_unicast(env, station(0x200 + p), 1 << p)
            await add_unicast(env, station(0x200 + p), 1 << p, vid=TAG_VID)
        for p in range(P["ALL_PORTS"]):
            await add_unicast(env, station(0x200 + p), 1 << partner(p), vid=HIGH_VID)
        # The first group reaches both 10G ports and the host and never the
        # port that is filled, so multicast goes on during the fill
        self.groups = {}
        open_1g = [p for p in GMII_PORTS if p != self.fill_port]
        members = [(8, 9, HOST, *rng.sample(open_1g, rng.randrange(1, 3))),
                   (8, HOST, *rng.sample(list(GMII_PORTS), rng.randrange(1, 4))),
                   (9, *rng.sample(list(GMII_PORTS), rng.randrange(2, 4)))]
        for g, ports in zip(GROUPS, members):
            mask = sum(1 << p for p in ports)
            if rng.random() < 0.5:
                mask |= 1 << HOST
            self.groups[g] = mask
            await add_unicast(env, g, mask)
        # PCFs go to two ports and, in some seeds, to the host
        pcf_ports = rng.sample([p for p in NET_PORTS], 2)
        self.pcf_mask = sum(1 << p for p in pcf_ports)
        await add_unicast(env, PCF_DST, self.pcf_mask)
        if rng.random() < 0.5:
            await env.configure(pcf_to_host=1)
        for flow, base in RC_FLOWS.items():
            mask = sum(1 << p for p in rng.sample([p for p in NET_PORTS], rng.randrange(1, 3)))
            await add_unicast(env, station(base), mask, klass=P["CLASS_RC"], flow=flow)
            for bank in (0, 1):
                await env.write_flow(bank, flow, am.FlowEntry(max_len=RC_MAX_LEN, gap=RC_GAP_NS,
                                                              burst=2), rc=True)
        for dst in CHURN:
            self.churn_entry[dst] = 1 << rng.choice([p for p in NET_PORTS])
            await add_unicast(env, dst, self.churn_entry[dst])
        # room for bursts everywhere except the port that is filled on purpose
        qlim = {(p, P["QTYPE_BE"]): QLIM_CELLS for p in range(P["ALL_PORTS"])}
        qlim[(self.fill_port, P["QTYPE_BE"])] = FILL_QLIM
        qlim.update({(p, P["QTYPE_RC"]): QLIM_CELLS for p in range(P["ALL_PORTS"])})
        await env.configure(qlim=qlim)
        sched = []
        for flow, src, hold, race, clone, launches in self.tt_flows:
            mask_hold = sum(1 << p for p in hold)
            mask_race = sum(1 << p for p in race)
            await add_tt_flow(env, flow, station(0x100 + flow), hold=mask_hold, race=mask_race,
                              win=(0, 9_500))
            for port, offset in launches.items():
                sched.append(E(port, flow, 0, offset))
        await load_schedule(env, sched)
        # the host takes beats in 70% of cycles
        pause_rng = random.Random(self.seed * 7 + 1)
        valid = env.dut.m_axis_tvalid

        def pauses():
            while True:
                stall = pause_rng.random() < 0.3
                if stall and self.cover and valid.value.is_resolvable and int(valid.value):
                    self.host_stalls += 1
                yield stall
        env.sink[HOST].set_pause_generator(pauses())

    # Helpers

    def now_ns(self):
        return get_sim_time("ps") / 1000.0

    def next_length(self):
        entry = self.deck[self.deck_pos % len(self.deck)]
        self.deck_pos += 1
        return entry

    def deck_done(self):
        if self.cover:
            return not self.lengths_missing()
        return self.deck_pos >= len(self.deck)

    def lengths_missing(self):
        return [entry for entry in self.deck if entry not in self.lengths_sent]

    def busy_until(self, port, start_ns, dur_ns):
        """Latest end of a reservation that the frame would overlap."""
        for lo, hi in self.reserved[port]:
            if start_ns < hi and start_ns + dur_ns > lo:
                return hi
        return None

    def reserve(self, port, lo, hi):
        self.reserved[port].append((lo, hi))
        self.reserved[port] = [(a, b) for a, b in self.reserved[port] if b > self.now_ns() - 1e5]

    def is_loose(self, port):
        """Frames from a loose port are not told to the model."""
        return self.loose or port in self.loose_ports

    def send(self, port, data, **kw):
        kw.setdefault("model", not self.is_loose(port))
        return self.env.send(port, data, **kw)

    async def wait_sent(self, port, rec, dur_ns):
        # the source calls back once the frame has left; the model is told then
        limit = self.now_ns() + 4 * dur_ns + 20_000
        while "t_eof" not in rec and self.now_ns() < limit:
            await Timer(max(50, int(dur_ns / 4)), "ns")

    # Frame choice

    def pick(self, port):
        rng = self.rng
        # without cover the deck entry is taken whatever the frame becomes
        entry = self.deck[self.deck_pos % len(self.deck)]
        if not self.cover:
            self.deck_pos += 1
        tagged, length = entry
        vid = None
        if tagged:
            vid = HIGH_VID if rng.random() < 0.5 else TAG_VID
        src = station(0x300 + port)
        r = rng.random()
        if self.is_loose(port):
            return self.pick_plain(port)
        host = port == HOST
        owed = self.owed_kind(port)
        kind = owed or self.kind_for(port, r)
        if kind in ERROR_KINDS:
            return self.pick_error(port, src, kind)
        if kind == "error":
            return self.pick_error(port, src)
        if kind == "pcf":
            return self.pick_pcf(port, src)
        if kind == "plain":
            return self.pick_plain(port)
        if kind == "host_short":
            return self.pick_host_short(port, src, owed)
        fast = port in XGMII_PORTS
        others_1g = [p for p in GMII_PORTS if p != port and p not in self.quiet]
        others_10g = [p for p in XGMII_PORTS if p != port and p not in self.quiet]
        if kind == "unicast":
            if fast and not host:
                choices = others_10g or others_1g
            else:
                choices = others_1g + (others_10g if host else [])
            dst = address(rng.choice(choices), vid)
        elif kind == "cross":
            pool = others_1g if fast and not host else others_10g + others_1g
            dst = address(rng.choice(pool or [HOST]), vid)
            kind = "unicast"
        elif kind == "to_host":
            dst = address(HOST, vid) if not host else address(rng.choice(others_1g), vid)
        elif kind == "multicast":
            groups = [g for g in GROUPS if not any(self.groups[g] >> q & 1 for q in self.quiet)]
            if not groups:
                return self.pick_plain(port)
            # groups have entries on VLAN 0 only, and short frames keep the
            # copies from loading the 1G members
            dst = mac_bytes(rng.choice(groups))
            vid, entry = None, None
            length = rng.randrange(P["MIN_FRAME_STORED"], 400)
        elif kind in ("flood", "flood_vid"):
            dst = station(0x700 + rng.randrange(16))
            if kind == "flood_vid" or rng.random() < 0.3 and tagged and not owed:
                kind = "flood_vid"
                if not tagged:
                    # a tagged length of its own, so the deck entry stays
                    length = rng.randrange(P["MIN_FRAME_STORED"], 1523)
                    entry = None
                vid = MISS_VIDS[1] if owed else rng.choice(MISS_VIDS)
                if vid > 0xFF:
                    # a known station, found only if the key drops the high VID bits
                    dst = station(0x200 + rng.randrange(P["ALL_PORTS"]))
        else:
            free = self.churn_free()
            if not free:
                return self.pick_plain(port)
            dst = rng.choice(free)
            # churn entries are on VLAN 0; a tagged frame would flood
            if tagged:
                vid, entry = None, None
                length = rng.randrange(P["MIN_FRAME_STORED"], 1519)
        if self.quiet and kind in ("flood", "flood_vid"):
            return self.pick_plain(port)
        if self.cover and entry is not None:
            self.deck_pos += 1
        data = frames.build(dst, src, vid=vid, pcp=rng.randrange(8) if vid else 0,
                            payload=frames.filler(self.tag(), 64), length=length)
        return kind, data, {}

    def pick_host_short(self, port, src, owed):
        """A host frame of 14 to 59 bytes, which every port pads to 60; some
        carry a VLAN tag."""
        rng = self.rng
        egress = rng.choice([p for p in NET_PORTS if p not in self.quiet])
        length = 14 if owed else rng.randrange(14, P["MIN_FRAME_STORED"])
        vid = None
        if length >= 18 and rng.random() < 0.3:
            vid = rng.choice((TAG_VID, HIGH_VID))
        data = frames.build(address(egress, vid), src, vid=vid,
                            payload=frames.filler(self.tag(), 64), length=length)
        return "host_short", data, {}

    def kind_for(self, port, r):
        """The kind a draw r picks; flood and PCFs give way to churn
        traffic while a port is filled."""
        fast = port in XGMII_PORTS
        host = port == HOST
        if host:
            if r < HOST_SHORT_SHARE:
                return "host_short"
            r = (r - HOST_SHORT_SHARE) / (1 - HOST_SHORT_SHARE)
        if r < MULTICAST_SHARE:
            return "multicast"
        if r < (0.74 if fast else 0.64):
            return "unicast"
        if r < (0.80 if fast else 0.79):
            return "cross"
        if r < 0.82:
            return "to_host"
        if r < (0.825 if fast else 0.84) and not self.no_multi:
            return "flood"
        if r < 0.88:
            return "churn"
        if r < 0.94 and not host:
            return "error"
        if not self.no_multi:
            return "pcf"
        return "plain"

    def churn_free(self):
        return [d for d in CHURN if d not in self.blocked
                and not any(self.churn_entry[d] >> q & 1 for q in self.quiet)]

    def owed_kind(self, port):
        """The first kind still owed that this port can send now."""
        for kind in self.owed:
            if kind in ("rc", "rc_long"):
                continue
            if kind in ("fcs", "runt", "giant") and port == HOST:
                continue
            if kind == "symbol" and port not in GMII_PORTS:
                continue
            if (kind == "host_short") != (port == HOST):
                continue
            if kind == "to_host" and port == HOST:
                continue
            if kind in MULTI_KINDS and (self.no_multi or self.quiet):
                continue
            if kind == "churn" and not self.churn_free():
                continue
            self.owed.remove(kind)
            return kind
        return None

    def pick_plain(self, port):
        choices = [p for p in NET_PORTS if p != port and p not in self.quiet]
        if port in XGMII_PORTS:
            choices = [p for p in choices if p in XGMII_PORTS] or choices
        dst = station(0x200 + self.rng.choice(choices))
        length = self.rng.randrange(60, 600)
        data = frames.build(dst, station(0x300 + port), payload=frames.filler(self.tag(), 64),
                            length=length)
        return "unicast", data, {}

    def pick_error(self, port, src, owed=None):
        """A frame with a receive error; an owed runt or giant is one byte
        past the limit."""
        rng = self.rng
        dst = station(0x200 + rng.choice([p for p in NET_PORTS if p != port]))
        choice = rng.choice(["fcs", "runt", "giant", "symbol"] if port in GMII_PORTS
                            else ["fcs", "runt", "giant"])
        choice = owed or choice
        if choice == "runt":
            length = rng.randrange(20, P["MIN_FRAME_STORED"])
            data = frames.build(dst, src, payload=frames.filler(self.tag(), 40),
                                length=P["MIN_FRAME_STORED"] - 1 if owed else length)
            return "runt", data, {"err": "runt"}
        if choice == "giant":
            length = rng.randrange(P["MAX_FRAME_STORED"] + 1, 1600)
            data = frames.build(dst, src, length=P["MAX_FRAME_STORED"] + 1 if owed else length)
            return "giant", data, {"err": "giant"}
        data = frames.build(dst, src, payload=frames.filler(self.tag(), 64),
                            length=rng.randrange(60, 400))
        if choice == "fcs":
            return "fcs", data, {"fcs_bad": True}
        return "symbol", data, {"err": "symbol"}

    def pick_pcf(self, port, src):
        rng = self.rng
        data = frames.pcf(src, icycle=rng.randrange(1 << 16), membership=rng.randrange(1 << 16),
                          sender=rng.randrange(16), ptype=rng.choice([1, 2, 3]),
                          tc=rng.randrange(1 << 40))
        return "pcf", data, {}

    def tag(self):
        self.tags += 1
        return self.seed * 100_000 + self.tags

    # Generators

    async def port_gen(self, port):
        env = self.env
        rng = self.rng
        util = self.util[port]
        await Timer(rng.randrange(1, 2_000), "ns")
        while not self.stop:
            if port in self.held_ports:
                await Timer(200, "ns")
                continue
            if self.inject[port]:
                kind, data, kw = self.inject[port].pop(0)
            else:
                if not self.is_loose(port) and self.whole_deck and not self.cover \
                        and self.deck_done():
                    break
                kind, data, kw = self.pick(port)
                if kind == "churn":
                    self.churn_pending[data[:6]] += 1
            dur = am.wire_ns(port, len(data))
            wait_to = self.busy_until(port, self.now_ns(), dur + 200)
            if wait_to is not None:
                if kind not in ("fill",):
                    self.inject[port].insert(0, (kind, data, kw))
                    await Timer(int(wait_to - self.now_ns()) + 50, "ns")
                    continue
            self.kinds[kind] += 1
            rec = self.send(port, data, **kw)
            if rec["model"]:
                self.port_sends[port] += 1
                if kind not in ERROR_KINDS:
                    self.lengths_sent.add((is_tagged(data), len(data)))
            await self.wait_sent(port, rec, dur)
            if kind == "churn":
                self.churn_pending[data[:6]] -= 1
            if kind == "fill":
                continue
            idle = dur * (1.0 / util - 1.0) * rng.uniform(0.3, 1.7)
            # RC bursts now and then: three back to back, the third policed
            if port != HOST:
                burst = rng.random() < 0.04
                if burst and not self.is_loose(port):
                    self.queue_rc(port)
                elif not self.is_loose(port):
                    self.queue_owed_rc(port)
            await Timer(max(1, int(idle)), "ns")

    def queue_rc(self, port, flow=None, oversize=None):
        """Three frames of an RC flow back to back, or one longer than the
        flow allows. Returns whether anything was queued."""
        if flow is None:
            flow = self.rng.choice(list(RC_FLOWS))
        now = self.now_ns()
        if now - self.rc_last.get(flow, -1e9) < 3 * RC_GAP_NS:
            return False
        mask = self.env.cfg.hash.lookup(int.from_bytes(frames.mac(station(RC_FLOWS[flow])),
                                                       "big")).mask
        if any(mask >> q & 1 for q in self.quiet):
            return False
        self.rc_last[flow] = now
        dst = station(RC_FLOWS[flow])
        src = station(0x300 + port)
        over = self.rng.random() < 0.2
        if oversize is not None:
            over = oversize
        if over:
            data = frames.build(dst, src, payload=frames.filler(self.tag(), 64),
                                length=RC_MAX_LEN + self.rng.randrange(1, 200))
            self.inject[port].append(("rc_long", data, {}))
            return True
        for _ in range(3):
            data = frames.build(dst, src, payload=frames.filler(self.tag(), 64),
                                length=self.rng.randrange(60, RC_MAX_LEN + 1))
            self.inject[port].append(("rc", data, {}))
        return True

    def queue_owed_rc(self, port):
        for kind in ("rc", "rc_long"):
            if kind not in self.owed:
                continue
            for flow in RC_FLOWS:
                if self.queue_rc(port, flow=flow, oversize=kind == "rc_long"):
                    self.owed.remove(kind)
                    return

    async def tt_gen(self):
        """Each TT flow sends its original at TT_SEND_NS in every
        integration cycle; some originals are lost, and some flows have a
        clone from a second port before or after the original."""
        env = self.env
        rng = self.rng
        seq = {f[0]: rng.randrange(1 << 16) for f in self.tt_flows}
        c = None
        while not self.stop:
            if self.loose:
                c = None
                await Timer(2_000, "ns")
                continue
            icycle = env.cfg.icycle_len
            if c is None:
                c = int(env.cluster_ns() // icycle) + 1
            start = c * icycle
            # two cycles ahead, longer than the longest frame at 1G
            for ahead in (0, 1, 2):
                for flow, src, hold, race, clone, launches in self.tt_flows:
                    for port in (src, clone):
                        if port is None:
                            continue
                        base = start + ahead * icycle
                        lo = env.sim_ps(base + min(CLONE_NS[0], TT_SEND_NS) - 100) / 1000
                        hi = env.sim_ps(base + max(CLONE_NS[1], TT_SEND_NS) + 700) / 1000
                        if (lo, hi) not in self.reserved[port]:
                            self.reserve(port, lo, hi)
            await env.wait_until(start + CLONE_NS[0] - 50)
            sends = []
            for flow, src, hold, race, clone, launches in self.tt_flows:
                seq[flow] = (seq[flow] + 1) & 0xFFFF
                length = rng.randrange(80, 400)
                lost = rng.random() < 0.1
                # with cover, the first flow with a clone loses its original
                # once, in the second cycle
                if self.cover and self.tt_cycles == 1 and flow == self.tt_flows[0][0]:
                    lost = True
                dst = station(0x100 + flow)
                if not lost:
                    sends.append((TT_SEND_NS, src, "tt", frames.build(
                        dst, "02:00:00:00:01:00", etype=0x88D7,
                        tag=(P["KIND_ORIGINAL"], c & 0xFF, seq[flow]),
                        payload=frames.filler(seq[flow], length), length=length)))
                with_clone = clone is not None and (lost or rng.random() < 0.5)
                if self.cover and clone is not None and self.tt_cycles < 2:
                    with_clone = True
                if with_clone:
                    when = rng.choice(CLONE_NS)
                    # with cover, the first clones go once before and once after
                    early, late = self.kinds["tt_clone_early"], self.kinds["tt_clone_late"]
                    if self.cover and not early:
                        when = CLONE_NS[0]
                    elif self.cover and not late:
                        when = CLONE_NS[1]
                    label = "tt_clone_early" if when < TT_SEND_NS else "tt_clone_late"
                    if lost:
                        label = "tt_clone_lost"
                    sends.append((when, clone, label, frames.build(
                        dst, "02:00:00:00:01:00", etype=0x88D7,
                        tag=(P["KIND_CLONE"], c & 0xFF, seq[flow]),
                        payload=frames.filler(seq[flow], length), length=length)))
            for offset, port, label, data in sorted(sends, key=lambda s: s[0]):
                await env.wait_until(start + offset)
                if self.is_loose(port):
                    continue
                self.kinds["tt"] += 1
                if label != "tt":
                    self.kinds[label] += 1
                self.port_sends[port] += 1
                self.send(port, data)
            self.tt_cycles += 1
            c += 1
            await env.wait_until(c * icycle - 2_000)

    async def churn_gen(self):
        """Hash inserts, rewrites and deletes of addresses that carry
        traffic, each while no frame to that address is being looked up."""
        env = self.env
        rng = self.rng
        while not self.stop:
            await Timer(rng.randrange(8_000, 20_000), "ns")
            if self.stop:
                break
            if self.loose:
                continue
            dst = rng.choice(CHURN)
            self.blocked.add(dst)
            await Timer(3_000, "ns")
            # The model hears of a frame when its last byte has left the
            # source and looks it up then, so the write also waits for
            # every frame to dst already picked to end
            key_bytes = frames.mac(dst)
            for _ in range(100):
                if not self.churn_pending[key_bytes]:
                    break
                await Timer(500, "ns")
            if self.loose or self.churn_pending[key_bytes]:
                if not self.loose:
                    self.kinds["write_skipped"] += 1
                self.blocked.discard(dst)
                continue
            key = int.from_bytes(frames.mac(dst), "big")
            choices = [p for p in NET_PORTS if p not in self.quiet and p != self.fill_port]
            delete = rng.random() < 0.25
            if self.cover and not self.kinds["delete"]:
                delete = True
            if delete and env.cfg.hash.lookup(key) is not None:
                env.model.run_until(env.cluster_ns())
                entry = env.cfg.hash.lookup(key)
                env.cfg.hash.delete(key)
                result, _ = await env.table(P["TBL_HASH"], P["TBL_OP_DELETE"], 0, entry.word())
                env.check(result == P["TBL_OK"], f"hash delete of {dst}: status {result}")
                # a deleted address floods, so nothing may flood into the filled port
                self.churn_entry[dst] = env.cfg.flood[0] | env.cfg.flood[1]
                self.kinds["delete"] += 1
            else:
                mask = 1 << rng.choice(choices)
                if rng.random() < 0.3:
                    mask |= 1 << rng.choice(choices)
                self.churn_entry[dst] = mask
                await add_unicast(env, dst, mask)
                self.kinds["write"] += 1
            await Timer(1_000, "ns")
            self.blocked.discard(dst)

    async def fill_gen(self, at_ns):
        """Hold the fill port in transmit reset while a 10G port sends it
        more than its best-effort queue holds, so the queue fills and the
        rest is refused, then let it drain."""
        env = self.env
        port = self.fill_port
        await Timer(int(at_ns), "ns")
        if self.stop or self.loose:
            self.fill_done = True
            return
        self.quiet.add(port)
        self.no_multi = True
        # every frame for the port has left before it is held
        await Timer(14_000, "ns")
        for _ in range(100):
            env.model.run_until(env.cluster_ns())
            queued = sum(len(env.model.queues[(port, q)]) for q in range(P["QTYPES"]))
            if not queued and env.model.wire_free[port] + 2_000 < env.cluster_ns():
                break
            await Timer(2_000, "ns")
        await env.block_tx(port, True)
        queue = (port, P["QTYPE_BE"])
        self.fill_held = env.model.held[queue]
        source = 8 if port != 8 else 9
        for length in self.fill_lengths(FILL_QLIM - self.fill_held):
            data = frames.build(station(0x200 + port), station(0x300 + source),
                                payload=frames.filler(self.tag(), 64), length=length)
            self.inject[source].append(("fill", data, {}))
        while any(k == "fill" for k, _, _ in self.inject[source]):
            await Timer(1_000, "ns")
        await Timer(3_000, "ns")
        env.model.run_until(env.cluster_ns())
        self.fill_taken = len(env.model.queues[queue])
        env.check(env.model.held[queue] == FILL_QLIM,
                  f"the filled queue of port {port} holds {env.model.held[queue]} cells "
                  f"in the model, not its limit of {FILL_QLIM}")
        await env.block_tx(port, False)
        env.model.run_until(env.cluster_ns())
        await Timer(int(max(0, env.model.wire_free[port] - env.cluster_ns())) + 2_000, "ns")
        # Give the drained queue its room back. Near a limit the refusal
        # depends on pop times that the model only estimates, so a live
        # port must not sit at one.
        await env.configure(qlim={(port, P["QTYPE_BE"]): QLIM_CELLS})
        self.quiet.discard(port)
        self.no_multi = False
        self.fill_done = True

    def fill_lengths(self, room):
        """Frames of FILL_LEN until the queue has less than one of them
        free, one that takes exactly the cells left, then a one-cell frame
        and more of FILL_LEN that must all be refused."""
        whole = frames.cells(FILL_LEN)
        lengths = [FILL_LEN] * max(0, room // whole)
        rest = room - whole * len(lengths)
        if rest > 0:
            low = max(P["MIN_FRAME_STORED"], (rest - 1) * P["CELL_BYTES"] + 1)
            lengths.append(self.rng.randrange(low, rest * P["CELL_BYTES"] + 1))
        lengths.append(P["MIN_FRAME_STORED"])
        return lengths + [FILL_LEN] * max(1, FILL_FRAMES - len(lengths))

    def start(self, fill_at_ns=None):
        for p in range(P["ALL_PORTS"]):
            self.tasks.append(cocotb.start_soon(self.port_gen(p)))
        self.tasks.append(cocotb.start_soon(self.tt_gen()))
        self.tasks.append(cocotb.start_soon(self.churn_gen()))
        if fill_at_ns is not None:
            self.tasks.append(cocotb.start_soon(self.fill_gen(fill_at_ns)))

    async def run(self, fill_at_ns=None, progress_ns=250_000, longest_ns=None):
        """Traffic for duration_ns and until the fill has ended. A
        whole-deck run without cover stops once the deck has been dealt,
        and one with cover goes on past duration_ns until every length has
        been sent, for at most longest_ns in all."""
        self.start(fill_at_ns)
        t_start = self.now_ns()
        t_end = t_start + self.duration_ns
        t_last = t_start + (longest_ns or self.duration_ns)
        t_log = t_start + progress_ns

        def owed():
            if fill_at_ns is not None and not self.fill_done:
                return True
            return self.whole_deck and self.cover and self.now_ns() < t_last \
                and bool(self.lengths_missing())

        while self.now_ns() < t_end or owed():
            if self.whole_deck and not self.cover and self.deck_done() and self.fill_done:
                break
            await Timer(5_000, "ns")
            if self.now_ns() >= t_log:
                t_log += progress_ns
                self.env.log.info("%d us of traffic, %d frames sent, %d of %d lengths to go",
                                  (self.now_ns() - t_start) // 1000, sum(self.port_sends.values()),
                                  len(self.lengths_missing()), len(self.deck))
        await self.halt()

    async def halt(self):
        self.stop = True
        for port in range(P["ALL_PORTS"]):
            self.inject[port] = [i for i in self.inject[port] if i[0] == "fill"]
        await Timer(2_000, "ns")
        for t in self.tasks:
            t.cancel()
        self.tasks = []

    def summary(self):
        return ", ".join(f"{k} {v}" for k, v in sorted(self.kinds.items()))


def mac_bytes(value):
    return value.to_bytes(6, "big")

