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
MISS_VID = 7
GROUPS = [0x01005E000001, 0x01005E000002, 0x01005E000003]
PCF_DST = 0xFFFFFFFFFFFF
CHURN = [station(0x500 + i) for i in range(4)]
RC_FLOWS = {40: 0x600, 41: 0x601, 42: 0x602}
RC_GAP_NS = 20_000
RC_MAX_LEN = 400
FILL_FRAMES = 20
FILL_LEN = 1000
FILL_QLIM = 0x30

# (flow, source port, hold ports, race ports, clone port, launch offsets)
TT_FLOWS = [
    (101, 0, (3,), (8,), 9, {3: 6_000}),
    (102, 8, (1, 9), (), 2, {1: 7_000, 9: 7_500}),
    (103, HOST, (5,), (4,), None, {5: 5_000}),
    (104, 6, (7, 8), (), None, {7: 8_000, 8: 8_200}),
]
TT_SEND_NS = 1_000
CLONE_NS = (700, 1_400)

# Ports that carry no TT copy, so one of them can be filled
FILL_CANDIDATES = (0, 2, 6)


def length_deck(rng):
    """Every untagged stored length from 60 to 1,518 and every tagged one
    to 1,522, in a seeded order."""
    deck = [(False, n) for n in range(P["MIN_FRAME_STORED"], 1519)]
    deck += [(True, n) for n in range(P["MIN_FRAME_STORED"], 1523)]
    rng.shuffle(deck)
    return deck


class RandomTraffic:
    def __init__(self, env, seed, duration_ns, whole_deck=False, util_1g=0.4, util_10g=0.25):
        self.env = env
        self.rng = random.Random(seed)
        self.seed = seed
        self.duration_ns = duration_ns
        self.whole_deck = whole_deck
        self.deck = length_deck(self.rng)
        self.deck_pos = 0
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
        self.tasks = []
        self.tags = 0

    # Set-up

    async def setup(self):
        env = self.env
        rng = self.rng
        for p in range(P["ALL_PORTS"]):
            await add_unicast(env, station(0x200 + p), 1 << p)
            await add_unicast(env, station(0x200 + p), 1 << p, vid=TAG_VID)
        self.groups = {}
        for g in GROUPS:
            members = rng.sample([p for p in NET_PORTS], rng.randrange(2, 5))
            mask = sum(1 << p for p in members)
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
        qlim = {(p, P["QTYPE_BE"]): 0x200 for p in range(P["ALL_PORTS"])}
        qlim[(self.fill_port, P["QTYPE_BE"])] = FILL_QLIM
        qlim.update({(p, P["QTYPE_RC"]): 0x200 for p in range(P["ALL_PORTS"])})
        await env.configure(qlim=qlim)
        sched = []
        for flow, src, hold, race, clone, launches in TT_FLOWS:
            mask_hold = sum(1 << p for p in hold)
            mask_race = sum(1 << p for p in race)
            await add_tt_flow(env, flow, station(0x100 + flow), hold=mask_hold, race=mask_race,
                              win=(0, 9_500))
            for port, offset in launches.items():
                sched.append(E(port, flow, 0, offset))
        await load_schedule(env, sched)
        # the host takes beats in 70% of cycles
        pause_rng = random.Random(self.seed * 7 + 1)
        env.sink[HOST].set_pause_generator(iter(lambda: pause_rng.random() < 0.3, None))

    # Helpers

    def now_ns(self):
        return get_sim_time("ps") / 1000.0

    def next_length(self, tagged=None):
        entry = self.deck[self.deck_pos % len(self.deck)]
        self.deck_pos += 1
        return entry

    def deck_done(self):
        return self.deck_pos >= len(self.deck)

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
        tagged, length = self.next_length()
        vid = TAG_VID if tagged else None
        src = station(0x300 + port)
        r = rng.random()
        if self.is_loose(port):
            return self.pick_plain(port)
        fast = port in XGMII_PORTS
        others_1g = [p for p in GMII_PORTS if p != port and p not in self.quiet]
        others_10g = [p for p in XGMII_PORTS if p != port and p not in self.quiet]
        host = port == HOST
        if r < (0.80 if fast else 0.70):
            if fast and not host:
                choices = others_10g or others_1g
            else:
                choices = others_1g + (others_10g if host else [])
            dst = station(0x200 + rng.choice(choices))
            kind = "unicast"
        elif r < (0.86 if fast else 0.85):
            pool = others_1g if fast and not host else others_10g + others_1g
            dst = station(0x200 + rng.choice(pool or [HOST]))
            kind = "unicast"
        elif r < 0.88:
            dst = station(0x200 + HOST) if not host else station(0x200 + rng.choice(others_1g))
            kind = "to_host"
        elif r < 0.90 and not self.no_multi:
            dst = mac_bytes(rng.choice(GROUPS))
            kind = "multicast"
        elif r < (0.905 if fast else 0.92) and not self.no_multi:
            dst = station(0x700 + rng.randrange(16))
            kind = "flood"
            if rng.random() < 0.3 and tagged:
                vid = MISS_VID
        elif r < 0.94:
            free = [d for d in CHURN if d not in self.blocked
                    and not any(self.churn_entry[d] >> q & 1 for q in self.quiet)]
            if not free:
                return self.pick_plain(port)
            dst = rng.choice(free)
            kind = "churn"
        elif r < 0.97 and not host:
            return self.pick_error(port, src)
        elif not self.no_multi:
            return self.pick_pcf(port, src)
        else:
            return self.pick_plain(port)
        if self.quiet and kind in ("multicast", "flood"):
            return self.pick_plain(port)
        data = frames.build(dst, src, vid=vid, pcp=rng.randrange(8) if vid else 0,
                            payload=frames.filler(self.tag(), 64), length=length)
        return kind, data, {}

    def pick_plain(self, port):
        choices = [p for p in NET_PORTS if p != port and p not in self.quiet]
        if port in XGMII_PORTS:
            choices = [p for p in choices if p in XGMII_PORTS] or choices
        dst = station(0x200 + self.rng.choice(choices))
        length = self.rng.randrange(60, 600)
        data = frames.build(dst, station(0x300 + port), payload=frames.filler(self.tag(), 64),
                            length=length)
        return "unicast", data, {}

    def pick_error(self, port, src):
        rng = self.rng
        dst = station(0x200 + rng.choice([p for p in NET_PORTS if p != port]))
        choice = rng.choice(["fcs", "runt", "giant", "symbol"] if port in GMII_PORTS
                            else ["fcs", "runt", "giant"])
        if choice == "runt":
            data = frames.build(dst, src, payload=frames.filler(self.tag(), 40),
                                length=rng.randrange(20, P["MIN_FRAME_STORED"]))
            return "runt", data, {"err": "runt"}
        if choice == "giant":
            data = frames.build(dst, src, length=rng.randrange(P["MAX_FRAME_STORED"] + 1, 1600))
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
                if not self.is_loose(port) and self.whole_deck and self.deck_done():
                    break
                kind, data, kw = self.pick(port)
            dur = am.wire_ns(port, len(data))
            wait_to = self.busy_until(port, self.now_ns(), dur + 200)
            if wait_to is not None:
                if kind not in ("fill",):
                    self.inject[port].insert(0, (kind, data, kw))
                    await Timer(int(wait_to - self.now_ns()) + 50, "ns")
                    continue
            self.kinds[kind] += 1
            rec = self.send(port, data, **kw)
            await self.wait_sent(port, rec, dur)
            if kind == "fill":
                continue
            idle = dur * (1.0 / util - 1.0) * rng.uniform(0.3, 1.7)
            # RC bursts now and then: three back to back, the third policed
            if port != HOST and rng.random() < 0.04 and not self.is_loose(port):
                self.queue_rc(port)
            await Timer(max(1, int(idle)), "ns")

    def queue_rc(self, port):
        flow = self.rng.choice(list(RC_FLOWS))
        now = self.now_ns()
        if now - self.rc_last.get(flow, -1e9) < 3 * RC_GAP_NS:
            return
        mask = self.env.cfg.hash.lookup(int.from_bytes(frames.mac(station(RC_FLOWS[flow])),
                                                       "big")).mask
        if any(mask >> q & 1 for q in self.quiet):
            return
        self.rc_last[flow] = now
        dst = station(RC_FLOWS[flow])
        src = station(0x300 + port)
        if self.rng.random() < 0.2:
            data = frames.build(dst, src, payload=frames.filler(self.tag(), 64),
                                length=RC_MAX_LEN + self.rng.randrange(1, 200))
            self.inject[port].append(("rc", data, {}))
            return
        for _ in range(3):
            data = frames.build(dst, src, payload=frames.filler(self.tag(), 64),
                                length=self.rng.randrange(60, RC_MAX_LEN + 1))
            self.inject[port].append(("rc", data, {}))

    async def tt_gen(self):
        """Each TT flow sends its original at TT_SEND_NS in every
        integration cycle; some originals are lost, and some flows have a
        clone from a second port before or after the original."""
        env = self.env
        rng = self.rng
        seq = {f[0]: rng.randrange(1 << 16) for f in TT_FLOWS}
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
                for flow, src, hold, race, clone, launches in TT_FLOWS:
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
            for flow, src, hold, race, clone, launches in TT_FLOWS:
                seq[flow] = (seq[flow] + 1) & 0xFFFF
                length = rng.randrange(80, 400)
                lost = rng.random() < 0.1
                dst = station(0x100 + flow)
                if not lost:
                    sends.append((TT_SEND_NS, src, frames.build(
                        dst, "02:00:00:00:01:00", etype=0x88D7,
                        tag=(P["KIND_ORIGINAL"], c & 0xFF, seq[flow]),
                        payload=frames.filler(seq[flow], length), length=length)))
                if clone is not None and (lost or rng.random() < 0.5):
                    sends.append((rng.choice(CLONE_NS), clone, frames.build(
                        dst, "02:00:00:00:01:00", etype=0x88D7,
                        tag=(P["KIND_CLONE"], c & 0xFF, seq[flow]),
                        payload=frames.filler(seq[flow], length), length=length)))
            for offset, port, data in sorted(sends, key=lambda s: s[0]):
                await env.wait_until(start + offset)
                if self.is_loose(port):
                    continue
                self.kinds["tt"] += 1
                self.send(port, data)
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
            if self.loose:
                self.blocked.discard(dst)
                continue
            key = int.from_bytes(frames.mac(dst), "big")
            choices = [p for p in NET_PORTS if p not in self.quiet and p != self.fill_port]
            if rng.random() < 0.25 and env.cfg.hash.lookup(key) is not None:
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
        source = 8 if port != 8 else 9
        for i in range(FILL_FRAMES):
            data = frames.build(station(0x200 + port), station(0x300 + source),
                                payload=frames.filler(self.tag(), 64), length=FILL_LEN)
            self.inject[source].append(("fill", data, {}))
        while any(k == "fill" for k, _, _ in self.inject[source]):
            await Timer(1_000, "ns")
        await Timer(3_000, "ns")
        await env.block_tx(port, False)
        env.model.run_until(env.cluster_ns())
        await Timer(int(max(0, env.model.wire_free[port] - env.cluster_ns())) + 2_000, "ns")
        self.quiet.discard(port)
        self.no_multi = False
        self.fill_done = True

    def start(self, fill_at_ns=None):
        for p in range(P["ALL_PORTS"]):
            self.tasks.append(cocotb.start_soon(self.port_gen(p)))
        self.tasks.append(cocotb.start_soon(self.tt_gen()))
        self.tasks.append(cocotb.start_soon(self.churn_gen()))
        if fill_at_ns is not None:
            self.tasks.append(cocotb.start_soon(self.fill_gen(fill_at_ns)))

    async def run(self, fill_at_ns=None):
        self.start(fill_at_ns)
        t_end = self.now_ns() + self.duration_ns
        while self.now_ns() < t_end or (fill_at_ns is not None and not self.fill_done):
            if self.whole_deck and self.deck_done() and self.fill_done:
                break
            await Timer(5_000, "ns")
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

