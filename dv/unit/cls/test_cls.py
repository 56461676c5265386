"""Lookup engine unit tests against the model in cls_model.py."""

import random
from bisect import bisect_right
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import cls_model as m
from cls_model import P

PORTS = 11
LKQ_W = P["LKQ_W"]
LATENCY = 8
SLOT = 4
REQUEST_GAP = 10
WATCHDOG = 200000
# local time advances 1e9 / 360e6 ns a core cycle
LOCAL_STEP = (25, 9)
# The policer takes the lookup limit from local time in the third cycle of
# a slot and the release age from the fourth
LATE_CYCLE = 2
LOCAL_CYCLE = 3


def ns(value):
    return value << 16


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.model = m.ClsModel()
        self.queues = [deque() for _ in range(PORTS)]
        self.cmds = deque()
        self.cmd_inflight = None
        self.cmd_results = []
        self.log = []
        self.lkr = {}
        self.cev = {}
        self.eev = {}
        self.first_valid = {}
        self.waits = []
        self.cycle = 0
        self.cfg = dict(port_en=0x7FF, port_es=0, flood=[0x7FF] * PORTS,
                        switch_mac=0x02AA00000001, pcf_etype=0x88B6, pcf_to_host=0)
        self.tb = dict(offset=0, cycle_start=0, cycle_num=0, icycle_len=100000,
                       bank_active=0, switch_cycle=0)
        self.last_grant = PORTS - 1
        self.errors = []
        # a port asks again at the earliest REQUEST_GAP cycles after its grant
        self.next_ask = [0] * PORTS
        # local time as (first cycle, value in 48.16 from then, running)
        self.local_from = [(0, 0, True)]
        self.has_local = hasattr(dut, "tb_local")
        self.last_slot = 0
        # last slot replayed through the model
        self.model_slot = None
        self.port_stamp = {}

    def local_at(self, cycle):
        """Local time in 48.16 of a cycle, unwrapped."""
        index = bisect_right([c for c, _, _ in self.local_from], cycle) - 1
        first, value, running = self.local_from[index]
        if running:
            value += ((cycle - first) * LOCAL_STEP[0] << 16) // LOCAL_STEP[1]
        return value

    def now_ns(self):
        """Local time now, or where a jump still to come sets it."""
        return self.local_at(max(self.cycle, self.local_from[-1][0])) >> 16

    def jump_cycle(self):
        # A jump must not land inside a slot already taken, because that
        # lookup would read the new time in its fourth cycle.
        return max(self.cycle + 1, self.last_slot + LOCAL_CYCLE + 1)

    def set_local(self, value_ns, running=True):
        """Local time from the next cycle on. It only moves forward, like a
        stretch of idle time compressed into one cycle."""
        first = self.jump_cycle()
        assert ns(value_ns) >= self.local_at(first), "local time moves back"
        self.local_from = [seg for seg in self.local_from if seg[0] < first]
        self.local_from.append((first, ns(value_ns), running))

    def advance_to(self, value_ns):
        if ns(value_ns) > self.local_at(self.jump_cycle()):
            self.set_local(value_ns)

    def slot_local(self, slot):
        return self.local_at(slot + LOCAL_CYCLE) >> 16

    def slot_times(self, slot):
        return self.local_at(slot + LATE_CYCLE) >> 16, self.slot_local(slot)

    def apply(self):
        d, c, t = self.dut, self.cfg, self.tb
        d.cfg_port_en.value = c["port_en"]
        d.cfg_port_es.value = c["port_es"]
        d.cfg_flood_mask.value = sum(mask << (11 * p) for p, mask in enumerate(c["flood"]))
        d.cfg_switch_mac.value = c["switch_mac"]
        d.cfg_pcf_etype.value = c["pcf_etype"]
        d.cfg_pcf_to_host.value = c["pcf_to_host"]
        d.tb_grid_length.value = t["icycle_len"]
        d.tb_grid_offset.value = t["offset"] % (1 << 64)
        d.tb_cycle_start.value = t["cycle_start"]
        d.tb_cycle_num.value = t["cycle_num"]
        if self.has_local:
            d.tb_local.value = self.local_at(self.cycle) % (1 << 64)
        d.schedule_bank_active.value = t["bank_active"]
        d.schedule_bank_switch_cycle.value = t["switch_cycle"]

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        d.rst_n.value = 0
        d.lookup_request_valid.value = 0
        d.lookup_request_data.value = 0
        d.table_req_valid.value = 0
        d.table_req_target.value = 0
        d.table_req_op.value = 0
        d.table_req_addr.value = 0
        d.table_req_wdata.value = 0
        self.apply()
        await ClockCycles(d.clk, 3)
        d.rst_n.value = 1
        for _ in range(3000):
            await RisingEdge(d.clk)
            if int(d.init_done.value):
                break
        assert int(d.init_done.value), "sweep did not finish"
        assert int(d.lookup_request_ready.value) == 0
        cocotb.start_soon(self.loop())

    async def loop(self):
        d = self.dut
        last_data = None
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            if self.cycle > WATCHDOG:
                self.errors.append("cycle watchdog")
                return
            if self.has_local:
                d.tb_local.value = self.local_at(self.cycle) % (1 << 64)
            valid = ended = 0
            data = 0
            for p, queue in enumerate(self.queues):
                if queue and self.cycle >= self.next_ask[p]:
                    if "age" in queue[0]:
                        self.stamp(queue[0])
                    valid |= 1 << p
                    ended |= queue[0].get("ended", 0) << p
                    data |= m.lookup_request_pack(queue[0]) << (p * LKQ_W)
                    self.first_valid.setdefault(id(queue[0]), self.cycle)
            d.lookup_request_valid.value = valid
            if data != last_data:
                d.lookup_request_data.value = data
                last_data = data
            if self.cmds and self.cmd_inflight is None:
                self.cmd_inflight = self.cmds.popleft()
                target, op, addr, wdata = self.cmd_inflight
                d.table_req_valid.value = 1
                d.table_req_target.value = target
                d.table_req_op.value = op
                d.table_req_addr.value = addr
                d.table_req_wdata.value = wdata
            else:
                d.table_req_valid.value = 0

            await ReadOnly()
            ready = int(d.lookup_request_ready.value)
            if ready & ~valid:
                self.errors.append(f"cycle {self.cycle}: ready {ready:x} without valid")
            if bin(ready).count("1") > 1:
                self.errors.append(f"cycle {self.cycle}: ready {ready:x} not one-hot")
            if ready & valid:
                port = ready.bit_length() - 1
                req = self.queues[port].popleft()
                self.waits.append((port, self.cycle - self.first_valid[id(req)]))
                self.log.append((self.cycle, "lookup", req, dict(self.cfg), dict(self.tb),
                                 valid, ended, self.last_grant))
                self.last_grant = port
                self.last_slot = self.cycle
                self.next_ask[port] = self.cycle + REQUEST_GAP
            if int(d.table_done.value):
                if self.cmd_inflight is None:
                    self.errors.append(f"cycle {self.cycle}: table_done without command")
                else:
                    status = int(d.table_status.value)
                    rdata = int(d.table_rdata.value)
                    self.log.append((self.cycle - 4, "cmd", self.cmd_inflight, status, rdata))
                    self.cmd_inflight = None
            if int(d.lookup_result_valid.value):
                self.lkr[self.cycle] = int(d.lookup_result_data.value)
            if int(d.counter_event_valid.value):
                self.cev[self.cycle] = int(d.counter_event_data.value)
            if int(d.error_event_valid.value):
                self.eev[self.cycle] = int(d.error_event_data.value)

    def stamp(self, req):
        """Stamp of a frame that started age ns before its request, and not
        before the port's frame before it."""
        start = max(ns(self.local_at(self.cycle) >> 16) - ns(req.pop("age")),
                    self.port_stamp.get(req["port"], -1) + 1)
        self.port_stamp[req["port"]] = start
        req["ts"] = start % (1 << 64)

    def send(self, port, **req):
        base = dict(port=port, dmac=0, vid=0, vlan=0, etype=0x0800, kind=0, ts=0)
        base.update(req)
        self.queues[port].append(base)

    def command(self, target, op, addr=0, wdata=0):
        self.cmds.append((target, op, addr, wdata))

    async def drain(self, extra=20):
        while any(self.queues) or self.cmds or self.cmd_inflight is not None:
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, extra)

    def check(self):
        """Replay the log in slot order through the model and compare."""
        errors = list(self.errors)
        slots = sorted(entry[0] for entry in self.log)
        for a, b in zip(slots, slots[1:]):
            if b - a < SLOT:
                errors.append(f"slots at {a} and {b} closer than {SLOT}")
        seen_lkr, seen_cev, seen_eev = set(), set(), set()
        results = []
        for entry in sorted(self.log, key=lambda e: e[0]):
            slot = entry[0]
            # Slots follow one another every SLOT cycles, and the scrub
            # takes every one that no lookup or command has.
            if self.model_slot is not None:
                if (slot - self.model_slot) % SLOT:
                    errors.append(f"slot {slot} off the grid of slot {self.model_slot}")
                for scrub in range(self.model_slot + SLOT, slot, SLOT):
                    self.model.other_slot(*self.slot_times(scrub), scrub=True)
            self.model_slot = slot
            if entry[1] == "cmd":
                (target, op, addr, wdata), status, rdata = entry[2], entry[3], entry[4]
                exp_status, exp_rdata, full = self.model.command(target, op, addr, wdata)
                self.model.other_slot(*self.slot_times(slot))
                results.append((slot, "cmd", status, rdata))
                if (status, rdata) != (exp_status, exp_rdata):
                    errors.append(f"slot {slot} command {entry[2][:3]}: got {status} "
                                  f"{rdata:x}, expected {exp_status} {exp_rdata:x}")
                if full:
                    got = self.eev.get(slot + LATENCY)
                    seen_eev.add(slot + LATENCY)
                    if got is None or m.error_event_unpack(got) != (P["EEV_HASH_FULL"], 0, 0):
                        errors.append(f"slot {slot}: EEV_HASH_FULL missing")
                continue
            local3, local4 = self.slot_times(slot)
            req, cfg, tb = entry[2], entry[3], dict(entry[4], local3=local3, local=local4)
            exp, cev, eev = self.model.lookup(req, cfg, tb)
            at = slot + LATENCY
            seen_lkr.add(at)
            got = self.lkr.get(at)
            results.append((slot, "lookup", req, got and m.lookup_result_unpack(got)))
            if got is None:
                errors.append(f"slot {slot}: no response at {at}")
            elif m.lookup_result_unpack(got) != exp:
                g = m.lookup_result_unpack(got)
                diff = {k: (g[k], exp[k]) for k in exp if g[k] != exp[k]}
                errors.append(f"slot {slot} port {req['port']}: (got, expected) {diff}")
            if cev is not None:
                seen_cev.add(at)
                g = self.cev.get(at)
                if g is None or m.counter_event_unpack(g) != cev + (0,):
                    errors.append(f"slot {slot}: counter {g and m.counter_event_unpack(g)} != {cev}")
            if eev is not None:
                seen_eev.add(at)
                g = self.eev.get(at)
                if g is None or m.error_event_unpack(g) != eev:
                    errors.append(f"slot {slot}: error event {g and m.error_event_unpack(g)} != {eev}")
        for name, got, seen in (("response", self.lkr, seen_lkr), ("counter", self.cev, seen_cev),
                                ("error", self.eev, seen_eev)):
            extra = sorted(set(got) - seen)
            if extra:
                errors.append(f"unexpected {name} events at {extra[:5]}")
        self.log.clear()
        self.lkr.clear()
        self.cev.clear()
        self.eev.clear()
        for line in errors[:20]:
            self.dut._log.error(line)
        assert not errors, f"{len(errors)} mismatches"
        return results


def he(dmac, vid=0, cls=m.BE, mask=0, flow=None, reason=0, valid=0):
    return m.pack(m.HE, dmac=dmac, vid=vid, cls=cls, mask=mask, valid=valid,
                  flow_valid=int(flow is not None), flow=flow or 0, reason=reason)


def tt_entry(start, end, log2=0, lag=0, tt=0, race=0, reserved=0, max_len=1500):
    return m.pack(m.FE_TT, max_len=max_len, win_start=start, win_end=end, log2=log2, lag=lag,
                  tt_mask=tt, race_mask=race, reserved=reserved)


def rc_entry(gap, burst, max_len=1500):
    return m.pack(m.FE_RC, max_len=max_len, gap=gap, burst=burst)


@cocotb.test()
async def test_table_commands(dut):
    """Insert, delete and search with collisions, CAM overflow, FULL and index access."""
    env = Env(dut)
    await env.start()
    rng = random.Random(1)
    base = 0x0010_2030_4050
    deltas = m.colliding_deltas()
    keys = [base] + [base ^ d for d in rng.sample(deltas, 17)]
    assert len({(m.h0(k), m.h1(k)) for k in keys}) == 1
    for i, key in enumerate(keys):
        env.command(m.TBL_HASH, m.INSERT, 0, he(key, cls=m.BE, mask=1 << (i % 10)))
    for key in keys + [base ^ 0x55]:
        env.command(m.TBL_HASH, m.SEARCH, 0, he(key))
    for i in (0, 5, 9, 12):
        env.command(m.TBL_HASH, m.DELETE, 0, he(keys[i]))
    env.command(m.TBL_HASH, m.DELETE, 0, he(keys[0]))
    env.command(m.TBL_HASH, m.INSERT, 0, he(keys[16], mask=0x3))
    env.command(m.TBL_HASH, m.INSERT, 0, he(keys[17], mask=0x5))
    env.command(m.TBL_HASH, m.INSERT, 0, he(keys[0], mask=0x7))
    for index in list(range(0, 8)) + [m.h0(base) << 2, 1 << 10 | m.h1(base) << 2 | 3,
                                      2048, 2055, 2056, 4000]:
        env.command(m.TBL_HASH, m.READ, index)
    env.command(m.TBL_HASH, m.WRITE, 2050, he(0x0A0B0C0D0E0F, vid=5, mask=0x100, valid=1))
    env.command(m.TBL_HASH, m.WRITE, 1 << 10 | 77 << 2 | 2, he(0x0A0B0C0D0E10, mask=0x80, valid=1))
    env.command(m.TBL_HASH, m.WRITE, 2056, 0)
    env.command(m.TBL_HASH, 7)
    env.command(m.TBL_FLOW, m.WRITE, 0x7FF, tt_entry(1, 2, tt=3))
    env.command(m.TBL_FLOW, m.READ, 0x7FF)
    env.command(m.TBL_FLOW, m.READ, 0x800)
    env.command(m.TBL_FLOW, m.INSERT, 0)
    await env.drain()
    for key in keys:
        env.send(rng.randrange(10), dmac=key)
    env.send(3, dmac=0x0A0B0C0D0E0F, vid=5, vlan=1)
    await env.drain()
    results = env.check()
    statuses = [r[2] for r in results if r[1] == "cmd"]
    assert statuses.count(m.FULL) >= 1 and statuses.count(m.NOT_FOUND) >= 2


@cocotb.test()
async def test_bank1_first_way(dut):
    """Rewrite and delete a key held in way 0 of bank 1, whose bank 0 bucket differs."""
    env = Env(dut)
    await env.start()
    key = 0x0A1B2C3D4E5F
    # same bank 0 bucket, another bank 1 bucket
    other = key ^ 0x0505
    b0, b1 = m.h0(key), m.h1(key)
    assert m.h0(other) == b0 and m.h1(other) != b1 and b0 != b1
    rows = [b0 << 2 | way for way in range(4)]
    rows += [1 << 10 | bucket << 2 | way for bucket in (b0, b1) for way in range(4)]

    # a neighbour in bank 1 under the key's bank 0 bucket number
    env.command(m.TBL_HASH, m.WRITE, 1 << 10 | b0 << 2 | 1,
                he(0x0F0000000001, mask=0x040, valid=1))
    env.command(m.TBL_HASH, m.INSERT, 0, he(other, mask=0x001))
    env.command(m.TBL_HASH, m.INSERT, 0, he(key, mask=0x002))
    env.command(m.TBL_HASH, m.INSERT, 0, he(key, mask=0x004))
    env.command(m.TBL_HASH, m.SEARCH, 0, he(key))
    for index in rows:
        env.command(m.TBL_HASH, m.READ, index)
    await env.drain()
    env.send(1, dmac=key)
    env.send(2, dmac=other)
    await env.drain()

    env.command(m.TBL_HASH, m.DELETE, 0, he(key))
    env.command(m.TBL_HASH, m.SEARCH, 0, he(key))
    env.command(m.TBL_HASH, m.SEARCH, 0, he(other))
    env.command(m.TBL_HASH, m.DELETE, 0, he(key))
    for index in rows:
        env.command(m.TBL_HASH, m.READ, index)
    await env.drain()
    env.send(1, dmac=key)
    env.send(2, dmac=other)
    await env.drain()
    results = env.check()

    # the key went to way 0 of bank 1, the second delete found nothing
    cmds = [r for r in results if r[1] == "cmd"]
    loc = (cmds[2][3] >> m.HE["loc"][0]) & 0xFFF
    assert loc == 1 << 10 | b1 << 2, f"key placed at {loc:#x}"
    assert cmds[-len(rows) - 1][2] == m.NOT_FOUND


@cocotb.test()
async def test_ignored_target(dut):
    """A command for another target gets no table_done."""
    env = Env(dut)
    await env.start()
    env.cmds.append((m.P["TBL_SEQ"], m.READ, 0, 0))
    await ClockCycles(dut.clk, 30)
    assert not [e for e in env.log if e[1] == "cmd"]
    env.cmd_inflight = None
    env.command(m.TBL_HASH, m.SEARCH, 0, he(1))
    await env.drain()
    env.check()


async def install_random(env, rng, count, flows=True):
    keys = []
    for i in range(count):
        dmac = rng.getrandbits(47) << 1
        vid = rng.choice([0, 0, rng.randrange(4096)])
        cls = rng.choice([m.BE, m.RC, m.TT]) if flows else m.BE
        flow = rng.randrange(1024) if cls != m.BE and rng.random() < 0.8 else None
        env.command(m.TBL_HASH, m.INSERT, 0,
                    he(dmac, vid, cls, rng.getrandbits(11), flow, rng.randrange(4)))
        if flow is not None:
            for bank in (0, 1):
                if cls == m.TT:
                    fe = tt_entry(rng.randrange(50000), rng.randrange(150000),
                                  rng.randrange(8), rng.randrange(2), rng.getrandbits(11),
                                  rng.getrandbits(11), rng.getrandbits(11), rng.randrange(2048))
                else:
                    fe = rc_entry(rng.randrange(1, 5000), rng.randrange(6), rng.randrange(2048))
                env.command(m.TBL_FLOW, m.WRITE, bank << 10 | flow, fe)
        keys.append((dmac, vid))
    await env.drain()
    return keys


def rc_flow_keys(env, keys):
    rc_keys = []
    for dmac, vid in keys:
        found = env.model.find(m.hash_key(dmac, vid))
        entry = found[2] if found else 0
        if m.field(m.HE, entry, "cls") == m.RC and m.field(m.HE, entry, "flow_valid"):
            rc_keys.append((dmac, vid))
    return rc_keys


@cocotb.test()
async def test_full_rate(dut):
    """Every port sends back to back; lookups get 15 slots in 16, latency eight."""
    env = Env(dut)
    rng = random.Random(2)
    env.tb.update(offset=ns(5000), cycle_start=ns(300000), cycle_num=3)
    env.cfg["port_es"] = 0x0F0
    await env.start()
    keys = await install_random(env, rng, 60)
    env.check()
    rc_keys = rc_flow_keys(env, keys)
    # Each frame started up to 3,000 ns before its request, so every RC
    # frame is judged within the lookup limit, and frames of one flow from
    # several ports are judged out of start order.
    env.advance_to(300000)
    for _ in range(30):
        for port in range(PORTS):
            pick = rng.random()
            if pick < 0.4:
                dmac, vid = rng.choice(rc_keys)
            elif pick < 0.8:
                dmac, vid = rng.choice(keys)
            else:
                dmac, vid = rng.getrandbits(48), 0
            env.send(port, dmac=dmac, vid=vid, vlan=int(vid != 0), kind=rng.randrange(2),
                     age=rng.randrange(20, 3000), ended=int(rng.random() < 0.2))
    await env.drain()
    slots = [e[0] for e in env.log if e[1] == "lookup"]
    # Near the end too few ports are left to fill every slot, because each
    # asks again only REQUEST_GAP cycles after its grant.
    thin = [e[0] for e in env.log if e[1] == "lookup" and bin(e[5]).count("1") < 3]
    busy = [slot for slot in slots if not thin or slot < thin[0]]
    gaps = [b - a for a, b in zip(busy, busy[1:])]
    # the scrub takes one slot in SCRUB_SHARE
    assert set(gaps) <= {SLOT, 2 * SLOT}, f"slot spacing {set(gaps)}"
    scrubbed = gaps.count(2 * SLOT)
    assert scrubbed <= len(slots) // (m.SCRUB_SHARE - 1) + 1, f"{scrubbed} slots lost to the scrub"
    assert len(slots) == sum(1 for _ in slots) and len(slots) > 250
    results = env.check()
    reasons = env.model.policer.reasons
    judged = policed_list(results)
    dut._log.info("full rate: %d RC lookups, %d policed, %d passed after a later frame of "
                  "their flow, model %s", len(judged), sum(e[3] for e in judged),
                  overtaken(results), dict(reasons))
    assert not reasons["late"] and reasons["passed"] > 30 and reasons["rule"] > 30
    assert overtaken(results) >= 3


def expected_pick(valid, ended, last, cmd=False):
    fast = valid & 0x300
    end = valid & ended & ~0x300
    rest = valid & ~ended & ~0x300
    for level in (fast, end, rest):
        if level:
            for step in range(1, PORTS + 1):
                port = (last + step) % PORTS
                if level >> port & 1:
                    return port
    return None


@cocotb.test()
async def test_priority(dut):
    """10G and ended requests go ahead of the round robin; 10G waits at most eight cycles."""
    env = Env(dut)
    rng = random.Random(3)
    await env.start()
    for round_ in range(40):
        for port in range(PORTS):
            if rng.random() < 0.7:
                env.send(port, dmac=rng.getrandbits(48), ended=int(rng.random() < 0.3))
        await ClockCycles(dut.clk, rng.randrange(4, 30))
    await env.drain()
    for entry in env.log:
        slot, kind, req, cfg, tb, valid, ended, last = entry
        exp = expected_pick(valid, ended, last)
        assert req["port"] == exp, f"slot {slot}: granted {req['port']}, expected {exp}"
    worst = max(wait for port, wait in env.waits if port in (8, 9))
    dut._log.info("worst 10G wait %d cycles", worst)
    assert worst <= 8
    env.check()


@cocotb.test()
async def test_window_and_bank(dut):
    """Receive window of originals, clones skip it, bank chosen by arrival cycle."""
    env = Env(dut)
    rng = random.Random(4)
    length = 100000
    env.tb.update(offset=ns(2500), cycle_start=ns(7 * length), cycle_num=7,
                  bank_active=0, switch_cycle=0)
    await env.start()
    dmac = 0x0A0000000010
    env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.TT, 0x001, 5))
    env.command(m.TBL_FLOW, m.WRITE, 5, tt_entry(300000, 300500, log2=2, lag=1, tt=0x006,
                                                   race=0x3F0, reserved=0x00C))
    env.command(m.TBL_FLOW, m.WRITE, 1 << 10 | 5, tt_entry(200000, 200100, log2=1, tt=0x300,
                                                            race=0x001, reserved=0x7FF))
    env.command(m.TBL_HASH, m.INSERT, 0, he(dmac + 2, 0, m.TT, 0x001, 6))
    env.command(m.TBL_FLOW, m.WRITE, 6, tt_entry(90000, 10000, log2=0, tt=0x010))
    env.command(m.TBL_FLOW, m.WRITE, 1 << 10 | 6, tt_entry(90000, 10000, log2=0, tt=0x020))
    await env.drain()
    env.check()

    async def burst():
        cluster_start = 7 * length
        for offset in (-100, -1, 0, 30, 250, 499, 500, 501, 600, 99999, 100030, -length - 5,
                       2 * length, 5 * length + 30):
            for kind in (0, 1):
                for key in (dmac, dmac + 2):
                    ts = ns(cluster_start + offset - 2500) + rng.getrandbits(16)
                    env.send(rng.randrange(11), dmac=key, kind=kind, ts=max(ts, 0))
        await env.drain()
        env.check()

    # arrival offset in cycle 7 lands at 3 * length into a period of 4 cycles
    await burst()
    # a switch to bank 1 decided for cycle 8: frames of cycle 7 keep bank 0
    env.tb.update(bank_active=1, switch_cycle=8)
    env.apply()
    await ClockCycles(dut.clk, 8)
    await burst()
    # the switch is reached: cycle 8 and later use bank 1, cycle 7 still bank 0
    env.tb.update(cycle_start=ns(8 * length), cycle_num=8)
    env.apply()
    await ClockCycles(dut.clk, 8)
    await burst()
    # switch cycle long past
    env.tb.update(switch_cycle=8, cycle_num=8 + 300, cycle_start=ns((8 + 300) * length))
    env.apply()
    await ClockCycles(dut.clk, 8)
    await burst()


HOST_MASK = 1 << 10
# how long a frame has been started when it is sent, ns
LEAD = 50
FLUSH_DMAC = 0x0E0F00000000
FILL_DMAC, FILL_FLOW = 0x0E1000000000, 1000


def stamp(start):
    return ns(start % m.NS_MOD)


async def install_rc_flows(env, flows):
    """RC flows {dmac: (flow, gap, burst)}, with the host in the mask, the
    same in both banks."""
    for dmac, (flow, gap, burst) in flows.items():
        env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, HOST_MASK | 0x003, flow))
        for bank in (0, 1):
            env.command(m.TBL_FLOW, m.WRITE, bank << 10 | flow, rc_entry(gap, burst))
    await env.drain()
    env.check()


def policed_list(results, dmacs=None):
    """RC lookups in slot order as (slot, port, start in ns, policed)."""
    return [(slot, req["port"], req["ts"] >> 16, int(got["why"] == P["LKR_DROP_POLICED"]))
            for slot, kind, req, got in results
            if kind == "lookup" and got["cls"] == m.RC and got["flow_valid"]
            and (dmacs is None or req["dmac"] in dmacs)]


def verdicts(results, dmacs=None):
    return [entry[3] for entry in policed_list(results, dmacs)]


def overtaken(results):
    """Passed RC frames looked up after a later-started passed frame of
    their flow."""
    latest = {}
    count = 0
    for _, kind, req, got in results:
        if kind != "lookup" or got["cls"] != m.RC or not got["flow_valid"] or got["drop"]:
            continue
        start = req["ts"] >> 16
        count += latest.get(got["flow"], start) > start
        latest[got["flow"]] = max(latest.get(got["flow"], start), start)
    return count


async def send_in_order(env, dmac, starts, port=1):
    """One lookup after the other in the order given, each start a time in
    ns or (port, time). Local time moves on to just after each start."""
    for start in starts:
        port_used, start = start if isinstance(start, tuple) else (port, start)
        env.advance_to(start + LEAD)
        env.send(port_used, dmac=dmac, ts=stamp(start))
        await env.drain(REQUEST_GAP)


def round_base(env, latest=0):
    """Base of a round of frames whose offsets run up to latest; local time
    moves on so that every one of them has started."""
    base = env.now_ns() + 1000
    env.advance_to(base + latest + LEAD)
    return base


async def flush(env):
    """Age every kept policer entry past the release limit and give each a
    lookup slot of its own, so the window is empty afterwards.

    Tests flush before local time jumps far, because the window keeps
    starts modulo 2^16 ns."""
    now = env.now_ns() + m.LATE_NS + 1000
    env.set_local(now)
    for i in range(m.WINDOW + 1):
        env.send(i % PORTS, dmac=FLUSH_DMAC + i, ts=stamp(now))
    await env.drain(REQUEST_GAP)


async def age_out(env):
    """Let local time run until every kept entry is 4,096 ns old and has
    had a slot since, so that scrub steps alone empty the window."""
    cycles = (m.LATE_NS + 500) * LOCAL_STEP[1] // LOCAL_STEP[0] + (m.WINDOW + 8) * SLOT
    await ClockCycles(env.dut.clk, cycles)


async def install_filler(env):
    await install_rc_flows(env, {FILL_DMAC: (FILL_FLOW, 10, 1)})


async def fill(env, count, base=None):
    """count passed frames of the filler flow from ports 1 to 10, 20 ns
    apart and after every earlier one, so any order of lookups passes them."""
    first = env.now_ns() - 100 if base is None else base
    first = max(first, getattr(env, "fill_next", 0))
    env.fill_next = first + 20 * count
    env.advance_to(env.fill_next + LEAD)
    for i in range(count):
        env.send(1 + i % 10, dmac=FILL_DMAC, ts=stamp(first + 20 * i))
    await env.drain(REQUEST_GAP)


async def fill_and_follow(env, count, base, frames):
    """count passed frames of the filler flow, the last from port 8 with
    frames (dmac, port, start) or (dmac, port, start, fields) in the slots
    right after it, in that order. Their ports must follow port 8 in round
    robin order (9, 10, 0, 1 and on)."""
    await fill(env, count - 1, base)
    last = env.fill_next
    env.fill_next += 20
    env.advance_to(max([last] + [frame[2] for frame in frames]) + LEAD)
    seen = len(env.log)
    env.send(8, dmac=FILL_DMAC, ts=stamp(last))
    for dmac, port, start, *fields in frames:
        env.send(port, dmac=dmac, ts=stamp(start), **(fields[0] if fields else {}))
    await env.drain(REQUEST_GAP)
    slots = [(entry[0], entry[2]["port"]) for entry in env.log[seen:] if entry[1] == "lookup"]
    assert [port for _, port in slots] == [8] + [frame[1] for frame in frames], slots
    assert all(b[0] - a[0] == SLOT for a, b in zip(slots, slots[1:])), \
        f"not in consecutive slots: {slots}"


@cocotb.test()
async def test_policer(dut):
    """Minimum gap with burst allowance, same flow in back-to-back slots."""
    env = Env(dut)
    rng = random.Random(5)
    await env.start()
    flows = {0x0B0000000001: (11, 1000, 3), 0x0B0000000002: (12, 500, 1),
             0x0B0000000003: (13, 2000, 0), 0x0B0000000004: (14, 300, 8)}
    for dmac, (flow, gap, burst) in flows.items():
        env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, 0x0F0, flow))
        env.command(m.TBL_FLOW, m.WRITE, flow, rc_entry(gap, burst, 1200))
        env.command(m.TBL_FLOW, m.WRITE, 1 << 10 | flow, rc_entry(1, 1, 100))
    await env.drain()
    env.check()

    # a burst from one port, every frame in back-to-back slots
    now = env.now_ns() + 1000
    for _ in range(12):
        dmac = rng.choice(list(flows))
        starts = [now + i * rng.choice([0, 10, 100, 300]) for i in range(rng.randrange(1, 10))]
        env.advance_to(max(starts) + LEAD)
        for start in starts:
            env.send(2, dmac=dmac, ts=ns(start))
        await env.drain(2)
        now = max(now + rng.randrange(0, 6000), env.now_ns() - 1000)

    # all flows at once from every port, nondecreasing times per flow
    now = env.now_ns() + 100
    starts = []
    for i in range(60):
        now += rng.randrange(0, 40)
        starts.append((i % 11, rng.choice(list(flows)), now))
    env.advance_to(now + LEAD)
    for port, dmac, start in starts:
        env.send(port, dmac=dmac, ts=ns(start))
    await env.drain()
    results = env.check()
    policed = sum(1 for r in results if r[1] == "lookup" and r[3]["why"] == P["LKR_DROP_POLICED"])
    passed = sum(1 for r in results if r[1] == "lookup" and not r[3]["drop"])
    dut._log.info("policer: %d passed, %d policed, model %s", passed, policed,
                  dict(env.model.policer.reasons))
    assert policed > 5 and passed > 20


@cocotb.test()
async def test_policer_out_of_order(dut):
    """Frames of a flow looked up out of start order: a frame from a 1G port
    whose lookup comes after that of a later-started frame from a 10G port."""
    env = Env(dut)
    await env.start()
    # dmac: (flow, gap, burst)
    flows = {0x0B1000000000: (40, 0, 0), 0x0B1000000001: (41, 0, 1), 0x0B1000000002: (42, 0, 2),
             0x0B1000000003: (43, 1000, 1), 0x0B1000000004: (44, 1000, 2)}
    await install_rc_flows(env, flows)

    async def pair(dmac, slow_start, fast_start):
        # Both ask in the same cycle, so the 10G port is taken first
        env.advance_to(max(slow_start, fast_start) + LEAD)
        env.send(0, dmac=dmac, ts=ns(slow_start))
        env.send(8, dmac=dmac, ts=ns(fast_start), ended=1)
        await env.drain(2)

    # gap 0: every frame conforms, whatever the offset and burst
    now = env.now_ns() + 1000
    for dmac in list(flows)[:3]:
        for offset in (0, 30, 60, 90, 120, 150, 180, 210):
            await pair(dmac, now, now + offset)
            now += 1000
    # starts 1,500 ns apart against a gap of 1,000: both conform
    for dmac in list(flows)[3:]:
        for _ in range(4):
            await pair(dmac, now, now + 1500)
            now += 3000
    # starts 400 ns apart: the 1G frame is policed without burst only
    for dmac in list(flows)[3:]:
        await pair(dmac, now, now + 400)
        now += 3000
    # in start order, 400 ns apart: policed without burst only
    for dmac in list(flows)[3:]:
        await send_in_order(env, dmac, ((0, now), (0, now + 400)))
        now += 3000
    await env.drain()
    lookups = policed_list(env.check())

    expected = [0] * (3 * 8 * 2 + 2 * 4 * 2)
    expected += [0, 1, 0, 0]
    expected += [0, 1, 0, 0]
    got = [entry[3] for entry in lookups]
    assert got == expected, f"policed {got}, expected {expected}"
    for (slot_a, port_a, start_a, _), (slot_b, port_b, start_b, _) in \
            zip(lookups[:-4:2], lookups[1:-4:2]):
        assert slot_a < slot_b and port_a == 8 and port_b == 0
        assert start_a >= start_b, "pair looked up in start order"


@cocotb.test()
async def test_policer_wide_times(dut):
    """Policing across the bit 16, 24 and 36 boundaries of the local time,
    in and out of start order, where differences borrow from one part of a
    word into the next."""
    env = Env(dut)
    rng = random.Random(8)
    await env.start()
    dmac = 0x0B2000000000
    await install_rc_flows(env, {dmac: (45, 1000, 2)})
    for base in (1 << 16, 1 << 24, 1 << 36, (1 << 36) + (1 << 24), (1 << 40) - 1):
        await flush(env)
        env.advance_to(base - 12000 - 3000)
        for i in range(12):
            # pairs step over the boundary halfway through
            first = base + 2000 * (i - 6) + rng.randrange(-300, 300)
            second = first + rng.choice((-1500, -900, -1, 0, 1, 400, 999, 1000, 2500))
            env.advance_to(max(first, second) + LEAD)
            env.send(0, dmac=dmac, ts=ns(first) + rng.getrandbits(16))
            env.send(8, dmac=dmac, ts=ns(second))
            await env.drain(2)
    await env.drain()
    lookups = policed_list(env.check(), {dmac})
    policed = sum(entry[3] for entry in lookups)
    dut._log.info("policer across wide times: %d of %d policed, model %s", policed,
                  len(lookups), dict(env.model.policer.reasons))
    assert 0 < policed < len(lookups)


@cocotb.test()
async def test_policer_late_slow_frame(dut):
    """Gap 10,000 ns, burst 2, flow idle for 40 us: a 1G frame and a 10G
    frame that started up to 100 ns before or after it, with the 10G frame
    looked up first, both pass."""
    env = Env(dut)
    await env.start()
    dmac = 0x0B3000000000
    await install_rc_flows(env, {dmac: (46, 10000, 2)})
    offsets = [0, 1, 10, 19, 20, 21, 50, 99, 100, -1, -10, -20, -21, -50, -100]
    now = 100000
    for base in (0, (1 << 24) - 60, (1 << 36) - 40):
        for offset in offsets:
            start = base + now
            await flush(env)
            env.advance_to(start + max(offset, 0) + LEAD)
            env.send(0, dmac=dmac, ts=ns(start))
            env.send(8, dmac=dmac, ts=ns(start + offset), ended=1)
            await env.drain(REQUEST_GAP)
            now += 40000 + 100
    lookups = policed_list(env.check(), {dmac})
    assert len(lookups) == 6 * len(offsets)
    for fast, slow in zip(lookups[::2], lookups[1::2]):
        assert fast[1] == 8 and slow[1] == 0 and slow[0] - fast[0] == SLOT, (fast, slow)
    policed = [entry for entry in lookups if entry[3]]
    assert not policed, f"policed {policed}"


@cocotb.test()
async def test_policer_late_after_two(dut):
    """Gap 100 ns, burst 0 and 1: A (10G) at T, C (1G) at T + 20 and D (10G)
    at T + 200, looked up A, D, C. C does not conform in its place after A
    and is dropped, while A and D pass."""
    env = Env(dut)
    await env.start()
    flows = {0x0B3000000001: (47, 100, 0), 0x0B3000000002: (48, 100, 1)}
    await install_rc_flows(env, flows)
    now = 100000
    for base in (0, (1 << 24) - 100, (1 << 36) - 150):
        await flush(env)
        for dmac in flows:
            start = base + now
            env.advance_to(start + 200 + LEAD)
            env.send(8, dmac=dmac, ts=ns(start))
            await env.drain(REQUEST_GAP)
            env.send(9, dmac=dmac, ts=ns(start + 200))
            env.send(0, dmac=dmac, ts=ns(start + 20))
            await env.drain(REQUEST_GAP)
            now += 5000
    lookups = policed_list(env.check())
    assert [entry[1] for entry in lookups] == [8, 9, 0] * 6
    got = [entry[3] for entry in lookups]
    assert got == [0, 0, 1] * 6, f"policed {got}"


@cocotb.test()
async def test_policer_late_leaves_latest_short(dut):
    """A late frame that conforms in its place but would leave the latest
    passed frame short of its gap is dropped and leaves nothing behind: the
    next frame in start order is judged without it."""
    env = Env(dut)
    await env.start()
    flows = {0x0B3000000003: (49, 1000, 2), 0x0B3000000004: (50, 1000, 1)}
    await install_rc_flows(env, flows)
    # burst 2: X and X + 600 pass (TAT X + 2000); X + 300 conforms after X
    # (TAT X + 1000) but would move the TAT before X + 600 to X + 2000
    # burst 1: X and X + 2500 pass; X + 1600 conforms after X but would
    # leave X + 2500 900 ns after it
    cases = {0x0B3000000003: (600, 300, 1500), 0x0B3000000004: (2500, 1600, 3500)}
    now = 100000
    for base in (0, (1 << 24) - 700, (1 << 36) - 2000):
        await flush(env)
        for dmac, (second, late, probe) in cases.items():
            start = base + now
            await send_in_order(env, dmac, (start, start + second, start + late, start + probe))
            now += 20000
    got = verdicts(env.check())
    assert got == [0, 0, 1, 0] * 6, f"policed {got}"


@cocotb.test()
async def test_policer_late_before_two(dut):
    """A late frame that started before two passed frames of its flow is
    judged in its place: it passes when it conforms there and the later
    frames still keep the rule after it, even more than the gap before them
    or by the burst alone. With a gap of zero every frame passes."""
    env = Env(dut)
    await env.start()
    flows = {0x0B3000000005: (51, 1000, 3), 0x0B3000000006: (52, 1000, 1),
             0x0B3000000007: (63, 0, 1), 0x0B3000000008: (64, 1000, 1)}
    await install_rc_flows(env, flows)
    # offsets in lookup order, and the verdicts of judging in start order
    cases = {0x0B3000000005: ((0, 500, -100, -1500), [0, 0, 0, 0]),
             0x0B3000000006: ((0, 1000, -1, -2000), [0, 0, 1, 0]),
             0x0B3000000007: ((0, 500, -100, 200), [0, 0, 0, 0]),
             0x0B3000000008: ((0, 1000, -1000, -1001), [0, 0, 0, 1])}
    expected = []
    now = 100000
    for base in (0, (1 << 24) - 600, (1 << 36) - 1000):
        await flush(env)
        for dmac, (offsets, passes) in cases.items():
            start = base + now
            await send_in_order(env, dmac, [start + offset for offset in offsets])
            expected += passes
            now += 20000
    got = verdicts(env.check())
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_late_after_one(dut):
    """A late frame of a flow with one passed frame passes when that frame
    still conforms after it."""
    env = Env(dut)
    await env.start()
    # dmac: (flow, gap, burst, offset of the late frame, policed)
    cases = {0x0B3100000000: (53, 1000, 1, -1000, 0), 0x0B3100000001: (54, 1000, 1, -999, 1),
             0x0B3100000002: (55, 1000, 0, -1500, 0), 0x0B3100000003: (56, 1000, 0, -1, 1),
             0x0B3100000004: (57, 1000, 2, -1, 0), 0x0B3100000005: (58, 1000, 2, -3000, 0),
             0x0B3100000006: (59, 0, 1, -1, 0), 0x0B3100000007: (60, 1 << 31, 4, -7, 0)}
    await install_rc_flows(env, {dmac: case[:3] for dmac, case in cases.items()})
    await flush(env)
    env.set_local((1 << 36) - 500)
    start = env.now_ns() + 4000
    expected = []
    for dmac, (_, _, _, offset, policed) in cases.items():
        await send_in_order(env, dmac, (start, start + offset))
        expected += [0, policed]
        start += 10000
    got = verdicts(env.check())
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_back_to_back(dut):
    """Two and three lookups of one flow in back-to-back slots, started
    before, with or after one another, against a flow with two kept frames
    and a fresh flow: each lookup sees what the one before it wrote."""
    env = Env(dut)
    await env.start()
    kept = {0x0B3200000000: (61, 1000, 1), 0x0B3200000001: (62, 1000, 2)}
    await install_rc_flows(env, kept)
    offsets = (-1500, -1000, -400, -1, 0, 1, 400, 1000, 1500)
    now = env.now_ns() + 2000
    pairs = 0
    triples = 0
    for dmac in kept:
        for first in offsets:
            for second in offsets:
                # kept frames at X - 1200 and X before the pair
                await send_in_order(env, dmac, (now - 1200, now))
                env.advance_to(now + max(first, second, 0) + LEAD)
                env.send(8, dmac=dmac, ts=ns(now + first))
                env.send(0, dmac=dmac, ts=ns(now + second))
                await env.drain(REQUEST_GAP)
                now += 10000
                pairs += 1
        for first, second, third in ((-400, 0, 400), (400, 0, -400), (0, 1000, -1000),
                                     (1000, -1, 1), (-1500, 1500, 0), (1, 1, 1)):
            await send_in_order(env, dmac, (now - 1200, now))
            env.advance_to(now + max(first, second, third, 0) + LEAD)
            env.send(8, dmac=dmac, ts=ns(now + first))
            env.send(9, dmac=dmac, ts=ns(now + second))
            env.send(0, dmac=dmac, ts=ns(now + third))
            await env.drain(REQUEST_GAP)
            now += 10000
            triples += 1
    lookups = policed_list(env.check())
    fresh = {0x0B3300000000 + i: (70 + i, 1000, 1 + i % 2) for i in range(10)}
    await install_rc_flows(env, fresh)
    now = env.now_ns() + 2000
    for i, dmac in enumerate(fresh):
        second = (-1000, -400, 0, 400, 1000)[i // 2]
        env.advance_to(now + max(second, 0) + LEAD)
        env.send(8, dmac=dmac, ts=ns(now))
        env.send(0, dmac=dmac, ts=ns(now + second))
        await env.drain(REQUEST_GAP)
        now += 10000
        pairs += 1
    lookups += policed_list(env.check())

    # consecutive lookups of one flow from ports 8, 0 and 8, 9, 0
    runs = []
    for i, entry in enumerate(lookups):
        if entry[1] == 8:
            run = [entry]
            for other in lookups[i + 1:i + 3]:
                if other[0] - run[-1][0] != SLOT or other[1] == 8:
                    break
                run.append(other)
            runs.append([e[1] for e in run])
    assert runs.count([8, 0]) == pairs and runs.count([8, 9, 0]) == triples, runs
    policed = sum(entry[3] for entry in lookups)
    dut._log.info("back to back: %d pairs, %d triples, %d of %d lookups policed, model %s",
                  pairs, triples, policed, len(lookups), dict(env.model.policer.reasons))
    assert 0 < policed < len(lookups)


async def age_summaries(env, age):
    """Move local time on by age and wait for one scrub pass over every flow,
    which takes 4,096 idle cycles."""
    later = env.now_ns() + age
    env.set_local(later)
    env.tb.update(cycle_start=ns(later))
    env.apply()
    await ClockCycles(env.dut.clk, 4200)


# An age between 2^41 and 2^43 ns: the scrub clears such a summary, and a
# summary kept modulo 2^43 would put the next frame 2^42 ns or more before it
SUMMARY_OLD_NS = (1 << 42) + (1 << 40)


@cocotb.test()
async def test_policer_idle_flow_late(dut):
    """After the scrub has cleared a flow, its next frame is judged as the
    first, and a late frame after it is judged with no older frame."""
    env = Env(dut)
    await env.start()
    dmac = 0x0E0000000002
    await install_rc_flows(env, {dmac: (31, 1000, 2)})
    base = round_base(env)
    await send_in_order(env, dmac, (base + 1000, base + 1500, base + 1200))
    await flush(env)
    await age_summaries(env, SUMMARY_OLD_NS)
    later = env.now_ns() + 1000
    await send_in_order(env, dmac, (later + 1000, later - 500, later + 1100, later + 1200))
    got = verdicts(env.check())
    assert got == [0, 0, 1, 0, 0, 0, 1], f"policed {got}"


@cocotb.test()
async def test_policer_overtaken(dut):
    """A 1G frame looked up after 2, 5, 25, 30 and 31 later frames of its
    flow from the 10G ports, the host and other 1G ports gets the verdict of
    judging in start order: it passes when every frame conforms in start
    order, and is dropped when it does not conform in its place or would
    leave the next frame short of its gap. It comes in the slot right after
    the last later frame, so with 31 kept its own slot holds back the
    release of the oldest later frame."""
    env = Env(dut)
    await env.start()
    flows = {0x0B4000000000: (80, 20, 2), 0x0B4000000001: (81, 20, 1)}
    await install_rc_flows(env, flows)
    burst2, burst1 = flows
    order = (8, 9, 10, 2, 3, 4, 5, 6, 7, 1)
    # (dmac, later frames, earlier frame's offset, first later offset, X passes)
    cases = [(burst2, 2, -100, 30, True), (burst2, 5, -100, 30, True),
             (burst2, 25, -100, 30, True), (burst2, 25, None, 30, True),
             (burst2, 30, -100, 30, True), (burst2, 31, -100, 30, True),
             (burst1, 5, -10, 30, False), (burst1, 5, -20, 30, True),
             (burst1, 5, None, 10, False), (burst1, 25, None, 20, True)]
    expected = []
    for dmac, count, earlier, first, passes in cases:
        await flush(env)
        laters = [first + 25 * i for i in range(count)]
        base = round_base(env, laters[-1])
        if earlier is not None:
            await send_in_order(env, dmac, [(1, base + earlier)])
            expected.append(0)
        for i, offset in enumerate(laters[:-1]):
            env.send(order[i % len(order)], dmac=dmac, ts=ns(base + offset))
        await env.drain(REQUEST_GAP)
        env.send(8, dmac=dmac, ts=ns(base + laters[-1]))
        env.send(0, dmac=dmac, ts=ns(base))
        await env.drain(REQUEST_GAP)
        expected += [0] * count + [int(not passes)]
    lookups = policed_list(env.check())
    got = [entry[3] for entry in lookups]
    assert got == expected, f"policed {got}, expected {expected}"
    late = [i for i, entry in enumerate(lookups) if entry[1] == 0]
    assert len(late) == len(cases)
    for i in late:
        assert lookups[i][0] - lookups[i - 1][0] == SLOT, "late frame not right after the last"


@cocotb.test()
async def test_policer_late_spanning(dut):
    """A late frame that keeps the rule with every frame before and after it
    but breaks it between a frame before and one after it (or between two
    after it) is dropped; moved so that the spanning pair keeps the rule, it
    passes. Gap 100 ns and burst 2, so frames k apart need (k - 1) x 100 ns."""
    env = Env(dut)
    await env.start()
    flows = {0x0B5000000000 + i: (90 + i, 100, 2) for i in range(6)}
    await install_rc_flows(env, flows)
    dmacs = list(flows)
    # lookup order, then the verdicts
    cases = [
        # before 0 and 10, after 210 and 215: 0 and 215 would be four apart
        (dmacs[0], (0, 10, 210, 215, 110), [0, 0, 0, 0, 1]),
        (dmacs[1], (210, 215, 0, 10, 110), [0, 0, 0, 0, 1]),
        (dmacs[2], (0, 10, 210, 310, 110), [0, 0, 0, 0, 0]),
        # 0 and 99 would be two apart
        (dmacs[3], (0, 99, 50), [0, 0, 1]),
        (dmacs[4], (0, 100, 50), [0, 0, 0]),
        # after 50 and 90: the late frame and 90 would be two apart, and
        # 100 is too close to 50 two before it
        (dmacs[5], (50, 90, 0, 200, 300, 100, -10), [0, 0, 1, 0, 0, 1, 0]),
    ]
    expected = []
    ports = (8, 9, 10, 2, 3, 4, 0)
    for dmac, offsets, passes in cases:
        base = round_base(env) + 1000
        await send_in_order(env, dmac, [(ports[i], base + offset)
                                        for i, offset in enumerate(offsets)])
        expected += passes
        await flush(env)
    got = verdicts(env.check())
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_gap_zero(dut):
    """With a gap of zero every frame passes, with burst 0, 1 and 3: in any
    lookup order, with equal starts, 4,096 ns or more late, started before
    the latest released frame, and with the window full."""
    env = Env(dut)
    rng = random.Random(12)
    await env.start()
    flows = {0x0B6000000000: (100, 0, 0), 0x0B6000000001: (101, 0, 1),
             0x0B6000000002: (102, 0, 3)}
    await install_rc_flows(env, flows)
    await install_filler(env)
    for dmac in flows:
        # any order, equal starts
        base = round_base(env, 400)
        offsets = [0, 0, 30, 30, 31, 200, 400, 150, 10]
        rng.shuffle(offsets)
        await send_in_order(env, dmac, [(i % PORTS, base + o) for i, o in enumerate(offsets)])
        # late lookup
        await send_in_order(env, dmac, [(0, env.now_ns() - m.LATE_NS - 500)])

        # before the latest released frame
        await flush(env)
        base = round_base(env, 300)
        await send_in_order(env, dmac, [(8, base + 300)])
        await fill(env, m.RELEASE_KEPT - 1, base + 400)
        env.command(m.TBL_FLOW, m.READ, 0)
        await env.drain(REQUEST_GAP)
        await send_in_order(env, dmac, [(0, base + 100)])

        # window full: a frame of the flow before the oldest entry fills it,
        # and the two right after it find it full
        await flush(env)
        base = round_base(env, 500)
        await send_in_order(env, dmac, [(8, base + 500)])
        await fill_and_follow(env, m.RELEASE_KEPT - 1, base + 600,
                              [(dmac, 0, base + 200), (dmac, 1, base + 300), (dmac, 2, base + 310)])
        await flush(env)
    got = verdicts(env.check(), set(flows))
    assert got and not any(got), f"policed {got}"
    reasons = env.model.policer.reasons
    assert all(reasons[case] >= len(flows) for case in ("late", "before released")), dict(reasons)
    assert reasons["window full"] == 2 * len(flows), dict(reasons)


@cocotb.test()
async def test_policer_burst_zero_and_one(dut):
    """Burst 0 acts as burst 1: two flows with a gap of 100 ns get the same
    frames in the same orders and the same verdicts."""
    env = Env(dut)
    await env.start()
    flows = {0x0B7000000000: (110, 100, 0), 0x0B7000000001: (111, 100, 1)}
    await install_rc_flows(env, flows)
    # (port, offset) in lookup order, and the verdicts
    sequences = [
        (((1, 0), (1, 100), (1, 199), (1, 300), (1, 400)), [0, 0, 1, 0, 0]),
        (((8, 200), (0, 0), (1, 100), (2, 50)), [0, 0, 0, 1]),
        (((8, 0), (9, 150), (0, 50), (1, 75)), [0, 0, 1, 1]),
        (((8, 0), (9, 250), (0, 160), (1, 150)), [0, 0, 1, 0]),
        (((8, 300), (9, 400), (0, 200), (1, 100), (2, 0)), [0, 0, 0, 0, 0]),
        (((8, 300), (9, 400), (0, 201), (1, 101)), [0, 0, 1, 0]),
    ]
    expected = []
    for frames, passes in sequences:
        for dmac in flows:
            base = round_base(env) + 1000
            await send_in_order(env, dmac, [(port, base + offset) for port, offset in frames])
            expected += passes
            await flush(env)
    got = verdicts(env.check())
    assert got == expected, f"policed {got}, expected {expected}"


async def jump(env, edge):
    """Empty the window, age every summary so that the scrub clears it, and
    move local time to 3,000 ns before edge."""
    await flush(env)
    env.set_local(env.now_ns() + SUMMARY_OLD_NS)
    await ClockCycles(env.dut.clk, 4200)
    env.set_local(edge - 3000)
    return edge


@cocotb.test()
async def test_policer_wrap(dut):
    """Frames, kept entries and summaries on either side of multiples of
    2^43 ns, where ranks wrap, and of 2^48 ns, where local time wraps. Gap
    100 ns and burst 2, a fresh flow and edge for each case."""
    env = Env(dut)
    await env.start()
    flows = {0x0B8000000000 + i: (120 + i, 100, 2) for i in range(8)}
    await install_rc_flows(env, flows)
    await install_filler(env)
    dmacs = iter(flows)
    expected = []
    for unit in (1 << 43, m.NS_MOD):
        edges = iter(unit * k for k in range(1, 5))
        # a late frame before the edge after two frames beyond it, and the
        # same where it would leave the second one short
        for frames, passes in ((((8, 40), (9, 140), (0, -60)), [0, 0, 0]),
                               (((8, 40), (9, 90), (0, -5)), [0, 0, 1])):
            edge = await jump(env, next(edges))
            await send_in_order(env, next(dmacs), [(p, edge + o) for p, o in frames])
            expected += passes

        # summary before the edge, frames after it
        edge = await jump(env, next(edges))
        dmac = next(dmacs)
        await send_in_order(env, dmac, (edge - 1000, edge - 950))
        await flush(env)
        now = env.now_ns()
        await send_in_order(env, dmac, (now - 100, now - 80, now - 75))
        expected += [0, 0, 0, 0, 1]

        # summary beyond the edge, a late frame before it
        edge = await jump(env, next(edges))
        dmac = next(dmacs)
        await send_in_order(env, dmac, [(8, edge + 10)])
        await fill(env, m.RELEASE_KEPT - 1, edge + 20)
        env.command(m.TBL_FLOW, m.READ, 0)
        await env.drain(REQUEST_GAP)
        await send_in_order(env, dmac, ((0, edge - 10), (1, edge + 600)))
        expected += [0, 1, 0]
    got = verdicts(env.check(), set(flows))
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_two_flows(dut):
    """Two flows interleaved in the window, each looked up out of start
    order: alone, behind 28 filler entries that are released between their
    lookups, and with their own entries released between them, which leaves
    the late frames of both before their latest released frames. Their own
    entries go in the slots of the other flow's late frames, or in the scrub
    steps before the late frames."""
    env = Env(dut)
    await env.start()
    f_dmac, h_dmac = 0x0B9000000000, 0x0B9000000001
    await install_rc_flows(env, {f_dmac: (130, 100, 2), h_dmac: (131, 100, 1)})
    await install_filler(env)
    # (dmac, port, offset) in lookup order, and the verdicts
    rounds = [
        ([(f_dmac, 8, 100), (h_dmac, 9, 120), (f_dmac, 0, 0), (h_dmac, 1, 10),
          (f_dmac, 2, 40), (h_dmac, 3, 60)], [0, 0, 0, 0, 0, 1]),
        ([(f_dmac, 8, 60), (h_dmac, 9, 250), (f_dmac, 0, 0), (h_dmac, 1, 0),
          (h_dmac, 2, 125), (f_dmac, 3, 30)], [0, 0, 0, 0, 0, 1]),
    ]
    expected = []
    for filled in (0, m.RELEASE_KEPT - 3):
        for frames, passes in rounds:
            await flush(env)
            base = round_base(env, 300)
            if filled:
                await fill(env, filled, base - 1000)
            for dmac, port, offset in frames:
                await send_in_order(env, dmac, [(port, base + offset)])
                if filled:
                    await fill(env, 1)
            expected += passes

    # 31 kept after the first two, and the late frames in the slots right
    # after the last filler: the first blocks the release of f at 100, the
    # next releases it, the third releases h at 120
    frames = rounds[0][0]
    await flush(env)
    base = round_base(env, 300)
    for dmac, port, offset in frames[:2]:
        await send_in_order(env, dmac, [(port, base + offset)])
    await fill_and_follow(env, m.RELEASE_KEPT - 2, base + 200,
                          [(dmac, port, base + offset) for dmac, port, offset in frames[2:]])
    expected += [0, 0, 0, 0, 1, 1]

    # The same with scrub steps before each late frame: they release f at
    # 100 before the first late frame and h at 120 before the third.
    await flush(env)
    base = round_base(env, 300)
    for dmac, port, offset in frames[:2]:
        await send_in_order(env, dmac, [(port, base + offset)])
    await fill(env, m.RELEASE_KEPT - 2, base + 200)
    for dmac, port, offset in frames[2:]:
        await send_in_order(env, dmac, [(port, base + offset)])
    expected += [0, 0, 1, 0, 1, 1]
    got = verdicts(env.check(), {f_dmac, h_dmac})
    assert got == expected, f"policed {got}, expected {expected}"


async def lookup_with_step(env, port, dmac, ts, step):
    """One lookup under held local time, which moves on by step ns from the
    lookup's fourth cycle."""
    seen = len(env.log)
    env.send(port, dmac=dmac, ts=ts)
    while len(env.log) == seen:
        await RisingEdge(env.dut.clk)
    slot = env.log[seen][0]
    first, value, running = env.local_from[-1]
    assert not running and first <= slot and env.cycle < slot + LOCAL_CYCLE
    env.local_from.append((slot + LOCAL_CYCLE, value + ns(step), False))
    await env.drain(REQUEST_GAP)


@cocotb.test()
async def test_policer_lookup_late(dut):
    """A frame whose lookup's third cycle comes 4,096 ns or more after its
    start is dropped, even where it would conform, and one just under that
    is judged; with a gap of zero the late frame passes. Where local time
    steps over the limit between the third and the fourth cycle, the third
    decides."""
    env = Env(dut)
    await env.start()
    flows = {0x0BA000000000 + i: (140 + i, 1000, 1) for i in range(10)}
    flows[0x0BA0000000FF] = (159, 0, 1)
    await install_rc_flows(env, flows)
    dmacs = list(flows)

    # local time held still, so the age does not depend on the slot
    await flush(env)
    held = env.now_ns() + 10000
    env.set_local(held, running=False)
    late = m.LATE_NS
    expected = []
    for dmac, ts, passes in ((dmacs[0], ns(held - late + 1), True),
                             (dmacs[1], ns(held - late), False),
                             (dmacs[2], ns(held - late + 1) + 0xFFFF, True),
                             (dmacs[3], ns(held - late) + 0xFFFF, False),
                             (dmacs[-1], ns(held - late - 5000), True)):
        env.send(0, dmac=dmac, ts=ts)
        await env.drain(REQUEST_GAP)
        expected.append(int(not passes))
    # a flow with a passed frame: the late one would conform before it
    await send_in_order(env, dmacs[4], ((8, held - 100), (0, held - late), (1, held - late + 1)))
    expected += [0, 1, 0]
    # 4,095 and 4,096 ns in the third cycle, 4,098 and 4,099 in the fourth
    for dmac, age, passes in ((dmacs[7], late - 1, True), (dmacs[8], late, False)):
        await lookup_with_step(env, 0, dmac, ns(env.now_ns() - age), 3)
        expected.append(int(not passes))
    got = verdicts(env.check(), set(dmacs))
    assert got == expected, f"policed {got}, expected {expected}"

    # running local time, a frame about 30 ns either side of the limit
    await flush(env)
    expected = []
    for dmac, age, passes in ((dmacs[5], late - 50, True), (dmacs[6], late - 5, False)):
        env.send(0, dmac=dmac, ts=ns(env.now_ns() - age))
        await env.drain(REQUEST_GAP)
        expected.append(int(not passes))
    got = verdicts(env.check(), set(dmacs))
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_start_ahead(dut):
    """A start after local time is not late: frames 1 ns and 3,000 ns ahead
    of local time pass. An entry that started after local time is not old
    either, so it stays through scrub steps, and a frame of its flow that
    started before it is judged in its place, not dropped as started before
    a released frame."""
    env = Env(dut)
    await env.start()
    flows = {0x0BA100000000 + i: (190 + i, 1000, 1) for i in range(3)}
    await install_rc_flows(env, flows)
    near, far, ahead = flows
    await flush(env)
    held = env.now_ns() + 10000
    env.set_local(held, running=False)
    for dmac, start in ((near, held + 1), (far, held + 3000), (ahead, held + 3000)):
        env.send(8, dmac=dmac, ts=ns(start))
        await env.drain(REQUEST_GAP)
    # scrub steps, then a frame 1,500 ns before the kept one
    await ClockCycles(dut.clk, 40 * SLOT)
    env.send(0, dmac=ahead, ts=ns(held + 1500))
    await env.drain(REQUEST_GAP)
    results = env.check()
    got = verdicts(results, set(flows))
    assert got == [0, 0, 0, 0], f"policed {got}"
    reasons = env.model.policer.reasons
    assert not reasons["late"] and not reasons["before released"], dict(reasons)


@cocotb.test()
async def test_policer_before_released(dut):
    """With 31 entries kept, a lookup or a command releases the oldest, so a
    late frame of its flow that started before it is dropped while one with
    the same start passes."""
    env = Env(dut)
    await env.start()
    flows = {0x0BB000000000 + i: (150 + i, 10, 2) for i in range(2)}
    await install_rc_flows(env, flows)
    await install_filler(env)
    expected = []
    for step, dmac in zip(("lookup", "command"), flows):
        await flush(env)
        base = round_base(env, 300)
        await send_in_order(env, dmac, [(8, base + 300)])
        await fill(env, m.RELEASE_KEPT - 1, base + 400)
        if step == "lookup":
            env.send(5, dmac=FLUSH_DMAC, ts=ns(env.now_ns()))
        else:
            env.command(m.TBL_FLOW, m.READ, 0)
        await env.drain(REQUEST_GAP)
        await send_in_order(env, dmac, ((0, base + 299), (1, base + 300)))
        expected += [0, 1, 0]
    got = verdicts(env.check(), set(flows))
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_scrub_release(dut):
    """With 31 entries kept, a scrub step releases the oldest as well, so a
    late frame of its flow that started before it and comes after scrub
    steps is dropped, while one with the same start passes. In the slot
    right after the one that brought the window to 31 the late frame's own
    slot holds the release back, and the frame is judged in its place."""
    env = Env(dut)
    await env.start()
    flows = {0x0BB100000000 + i: (156 + i, 10, 2) for i in range(2)}
    await install_rc_flows(env, flows)
    await install_filler(env)
    scrubbed, follow = flows
    expected = []

    # scrub steps between the 30th filler and the late frame
    await flush(env)
    base = round_base(env, 300)
    await send_in_order(env, scrubbed, [(8, base + 300)])
    await fill(env, m.RELEASE_KEPT - 1, base + 400)
    await send_in_order(env, scrubbed, ((0, base + 299), (1, base + 300)))
    expected += [0, 1, 0]

    # the late frame in the next slot; kept, the frame at 299 leaves the
    # second one at 300 short
    await flush(env)
    base = round_base(env, 300)
    await send_in_order(env, follow, [(8, base + 300)])
    await fill_and_follow(env, m.RELEASE_KEPT - 1, base + 400, [(follow, 0, base + 299)])
    await send_in_order(env, follow, [(1, base + 300)])
    expected += [0, 0, 1]

    results = env.check()
    got = verdicts(results, set(flows))
    assert got == expected, f"policed {got}, expected {expected}"
    lookups = [(slot, req) for slot, kind, req, _ in results if kind == "lookup"]
    first = next(i for i, (_, req) in enumerate(lookups)
                 if req["dmac"] == scrubbed and req["port"] == 0)
    assert lookups[first][0] - lookups[first - 1][0] > SLOT, "no scrub step before the late frame"


@cocotb.test()
async def test_policer_release_unpoliced(dut):
    """Only a policed lookup holds back the release of a later frame of its
    flow. With 31 kept and a frame H the oldest, a lookup of H's flow that
    started before H but is not policed, from a disabled port or with the
    PCF type, releases H, so a late frame in the next slot that started
    before H is dropped."""
    env = Env(dut)
    env.cfg["port_en"] = 0x7FF & ~1
    await env.start()
    flows = {0x0BB200000000 + i: (165 + i, 10, 2) for i in range(2)}
    await install_rc_flows(env, flows)
    await install_filler(env)
    disabled, pcf = flows
    # port 0 is disabled
    for dmac, port, fields in ((disabled, 0, {}), (pcf, 1, dict(etype=env.cfg["pcf_etype"]))):
        await flush(env)
        base = round_base(env, 300)
        await send_in_order(env, dmac, [(8, base + 300)])
        await fill_and_follow(env, m.RELEASE_KEPT - 1, base + 400,
                              [(dmac, port, base + 250, fields), (dmac, port + 1, base + 299)])
    results = env.check()
    # the lookup from the disabled port is an RC lookup dropped as disabled
    assert verdicts(results, {disabled}) == [0, 0, 1], verdicts(results, {disabled})
    assert verdicts(results, {pcf}) == [0, 1], verdicts(results, {pcf})
    assert env.model.policer.reasons["before released"] == 2


@cocotb.test()
async def test_policer_scrub_clear(dut):
    """A scrub step that clears a summary releases nothing. Every flow gets
    a summary and local time then moves on 2^41 ns and a little and stays,
    so that each of the next 1,024 scrub steps clears one. In that pass the
    window is brought to 31 with a frame H the oldest, and a late frame of
    H's flow that started before it comes after scrub steps: they hold the
    release back, so the late frame is judged in its place and passes. Once
    the pass is over, scrub steps release again and the same late frame is
    dropped as started before a released frame."""
    env = Env(dut)
    rng = random.Random(14)
    await env.start()
    flow_dmac = 0x0C1000000000
    await install_rc_flows(env, {flow_dmac: (150, 10, 2)})
    await install_filler(env)
    # RC entries for every other flow, whose flow entries stay zero (gap 0)
    dmacs = {150: flow_dmac, FILL_FLOW: FILL_DMAC}
    for flow in range(m.FLOWS):
        if flow not in dmacs:
            dmacs[flow] = rng.getrandbits(46) << 2
            env.command(m.TBL_HASH, m.INSERT, 0, he(dmacs[flow], 0, m.RC, 0x003, flow))
    await env.drain()
    statuses = [r[2] for r in env.check() if r[1] == "cmd"]
    assert statuses == [m.OK] * (m.FLOWS - 2), "an insert failed"

    # a frame of every flow, released by later lookups and scrub steps
    held = env.now_ns() + 1000
    env.set_local(held, running=False)
    for flow, dmac in dmacs.items():
        env.send(flow % PORTS, dmac=dmac, ts=ns(held - 100))
    await env.drain(REQUEST_GAP)
    env.set_local(env.now_ns())
    await flush(env)
    got = verdicts(env.check(), {flow_dmac})
    summaries = sum(frames.valid for frames in env.model.policer.flows.values())
    assert summaries == m.FLOWS and not env.model.policer.window, summaries

    # every summary just old, local time held
    held = env.now_ns() + m.SUMMARY_AGE_NS + 100000
    env.set_local(held, running=False)
    await ClockCycles(dut.clk, 2 * SLOT)
    base = held - 2000
    await send_in_order(env, flow_dmac, [(8, base + 300)])
    await fill(env, m.RELEASE_KEPT - 1, base + 400)
    await ClockCycles(dut.clk, 8 * SLOT)
    await send_in_order(env, flow_dmac, [(0, base + 299)])
    await ClockCycles(dut.clk, 8 * SLOT)
    # The frame at 300 releases H and a miss in the next slot the oldest
    # filler, so that no release is due in the rest of the pass.
    seen = len(env.log)
    env.send(1, dmac=flow_dmac, ts=ns(base + 300))
    env.send(2, dmac=FLUSH_DMAC, ts=ns(held))
    await env.drain(REQUEST_GAP)
    slots = [entry[0] for entry in env.log[seen:]]
    assert len(slots) == 2 and slots[1] - slots[0] == SLOT, slots
    held_back = env.model.policer.reasons["held by a clear"]
    got += verdicts(env.check(), {flow_dmac})
    held_back = env.model.policer.reasons["held by a clear"] - held_back
    dut._log.info("releases held by a clearing scrub step: %d", held_back)
    assert held_back >= 2

    # the rest of the pass, then the same frames with released summaries
    await ClockCycles(dut.clk, (m.FLOWS + 20) * SLOT)
    env.set_local(env.now_ns())
    await flush(env)
    base = round_base(env, 300)
    await send_in_order(env, flow_dmac, [(8, base + 300)])
    await fill(env, m.RELEASE_KEPT - 1, base + 400)
    await send_in_order(env, flow_dmac, ((0, base + 299), (1, base + 300)))
    got += verdicts(env.check(), {flow_dmac})
    assert got == [0] + [0, 0, 1] + [0, 1, 0], f"policed {got}"


@cocotb.test()
async def test_policer_window_full(dut):
    """The oldest of 31 kept entries is a later frame of the lookup's flow,
    so it stays and the window fills to 32; the next such lookup finds the
    window full with nothing released and is dropped, though it conforms,
    or passes without going in with a gap of zero. Scrub steps and a lookup
    of another flow then release the oldest again. Both late lookups come
    in the slots right after the one that brought the window to 31, except
    for the last flow, whose second late lookup comes after scrub steps that
    release the oldest, so that it is dropped as started before it."""
    env = Env(dut)
    await env.start()
    flows = {0x0BC000000000: (160, 10, 1), 0x0BC000000001: (161, 0, 1),
             0x0BC000000002: (162, 10, 1)}
    await install_rc_flows(env, flows)
    await install_filler(env)
    for flow_dmac in flows:
        await flush(env)
        base = round_base(env, 500)
        await send_in_order(env, flow_dmac, [(8, base + 500)])
        late = [(flow_dmac, 0, base + 200), (flow_dmac, 1, base + 350)]
        if flow_dmac == list(flows)[-1]:
            await fill_and_follow(env, m.RELEASE_KEPT - 1, base + 600, late[:1])
            await send_in_order(env, flow_dmac, [late[1][1:]])
        else:
            await fill_and_follow(env, m.RELEASE_KEPT - 1, base + 600, late)
        await fill(env, 1)
        await send_in_order(env, flow_dmac, [(9, base + 700)])
    results = env.check()
    got = verdicts(results, set(flows))
    assert got == [0, 0, 1, 0] + [0, 0, 0, 0] + [0, 0, 1, 0], f"policed {got}"
    assert not any(verdicts(results, {FILL_DMAC})), "filler policed"
    reasons = env.model.policer.reasons
    assert reasons["window full"] == 2 and reasons["before released"] == 1, dict(reasons)


@cocotb.test()
async def test_policer_idle_window(dut):
    """Kept entries leave the window in scrub steps once they are 4,096 ns
    old, so a window that only scrub steps see empties while local time
    runs. After 40 us, 65,536 ns plus a little and 70 us of that, the next
    frames of the flow are judged against the summary, and pass, even where
    they land between two released starts modulo 2^16 ns. The idle time
    runs in full in the middle case; in the others it runs until the window
    is empty and the rest passes at once."""
    env = Env(dut)
    await env.start()
    idles = (40000, (1 << 16) + 30, 70000)
    flows = {}
    for i in range(len(idles)):
        flows[0x0BD000000000 + i] = (170 + i, 10000, 2)
        flows[0x0BD000000010 + i] = (174 + i, 100, 1)
    await install_rc_flows(env, flows)
    expected = []
    for i, idle in enumerate(idles):
        slow, fast = 0x0BD000000000 + i, 0x0BD000000010 + i
        await flush(env)
        base = env.now_ns() + 1000
        await send_in_order(env, slow, ((8, base), (9, base + 50)))
        await send_in_order(env, fast, ((8, base), (9, base + 150)))
        later = base + idle
        if i == 1:
            await ClockCycles(dut.clk, (later - env.now_ns()) * LOCAL_STEP[1] // LOCAL_STEP[0])
        else:
            await age_out(env)
        env.advance_to(later + 100 + LEAD)
        env.send(0, dmac=slow, ts=ns(later))
        env.send(8, dmac=slow, ts=ns(later + 20), ended=1)
        await env.drain(REQUEST_GAP)
        await send_in_order(env, fast, [(1, later + 100)])
        expected += [0, 0, 0, 0, 0, 0, 0]
    got = verdicts(env.check(), set(flows))
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_random_order(dut):
    """Random RC traffic of six flows from every port, each port in start
    order with the lookup delay of its kind, so that frames are overtaken by
    later ones of their flow, against the model."""
    env = Env(dut)
    rng = random.Random(13)
    await env.start()
    shapes = [(0, 0), (20, 1), (40, 2), (100, 0), (60, 3), (300, 8)]
    flows = {0x0BE000000000 + i: (180 + i, gap, burst) for i, (gap, burst) in enumerate(shapes)}
    await install_rc_flows(env, flows)
    dmacs = list(flows)
    last = [0] * PORTS
    now = env.now_ns() + 1000
    for _ in range(40):
        frames = []
        for port in range(PORTS):
            if port < 8:
                spread = (0, 200)
            elif port < 10:
                spread = (200, 500)
            else:
                spread = (0, 500)
            for start in sorted(now + rng.randrange(*spread) for _ in range(rng.randrange(4))):
                last[port] = max(start, last[port] + 1)
                frames.append((port, last[port]))
        env.advance_to(max([now + 500] + [start for _, start in frames]) + LEAD)
        for port, start in frames:
            env.send(port, dmac=rng.choice(dmacs), ts=ns(start) + rng.getrandbits(16))
        await env.drain(rng.choice((0, 2, REQUEST_GAP)))
        now = max(now + rng.randrange(100, 2000), env.now_ns() - 1000)
    await env.drain()
    results = env.check()

    lookups = [(req["dmac"], req["ts"] >> 16, got["why"] == P["LKR_DROP_POLICED"])
               for _, kind, req, got in results if kind == "lookup" and req["dmac"] in flows]
    overtaken = 0
    for i, (dmac, start, policed) in enumerate(lookups):
        if not policed and any(o[0] == dmac and o[1] > start and not o[2]
                               for o in lookups[max(0, i - 30):i]):
            overtaken += 1
    policed = sum(entry[2] for entry in lookups)
    dut._log.info("random order: %d lookups, %d policed, %d passed after a later frame, "
                  "model %s", len(lookups), policed, overtaken, dict(env.model.policer.reasons))
    assert 0 < policed < len(lookups) and overtaken > 0


@cocotb.test()
async def test_write_against_lookup(dut):
    """A table write against lookups of the same entry, in every slot around it."""
    env = Env(dut)
    await env.start()
    dmac = 0x0C0000000001
    env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, 0x00F, 20))
    env.command(m.TBL_FLOW, m.WRITE, 20, rc_entry(10, 1, 111))
    await env.drain()
    env.check()
    for delay in range(0, 12):
        base = round_base(env, 1100)
        for i in range(12):
            env.send(i % 10, dmac=dmac, ts=ns(base + 100 * i))
        await ClockCycles(dut.clk, 6 + delay)
        env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, 0x0F0 ^ delay, 20))
        env.command(m.TBL_FLOW, m.WRITE, 20, rc_entry(10, 1, 200 + delay))
        await env.drain()
        results = env.check()
        done = [r[0] + 4 for r in results if r[1] == "cmd"]
        for slot, kind, req, got in results:
            if kind != "lookup":
                continue
            if slot >= done[0]:
                assert got["mask"] == 0x0F0 ^ delay, f"slot {slot} after done {done[0]}"
            if slot <= done[0] - 8:
                assert got["mask"] != 0x0F0 ^ delay or delay == 0xFF
    # delete against lookups
    base = round_base(env, 1100)
    for i in range(12):
        env.send(i % 10, dmac=dmac, ts=ns(base + 100 * i))
    await ClockCycles(dut.clk, 9)
    env.command(m.TBL_HASH, m.DELETE, 0, he(dmac))
    await env.drain()
    env.check()


@cocotb.test()
async def test_classes(dut):
    """PCF, local, flood, disabled and end-system ports, TT without flow, host copies."""
    env = Env(dut)
    rng = random.Random(6)
    env.cfg.update(port_en=0x7FF & ~(1 << 4), port_es=0x00F, pcf_to_host=1,
                   flood=[rng.getrandbits(11) for _ in range(PORTS)])
    await env.start()
    keys = await install_random(env, rng, 40)
    env.command(m.TBL_HASH, m.INSERT, 0, he(0x0D0000000001, 0, m.TT, 0x0FF, None, 3))
    env.command(m.TBL_HASH, m.INSERT, 0, he(0x0D0000000002, 0, m.PCF, 0x0FF, None, 1))
    env.command(m.TBL_HASH, m.INSERT, 0, he(0x0D0000000003, 0, m.BE, 0x6FF, 7, 0))
    env.command(m.TBL_HASH, m.INSERT, 0, he(env.cfg["switch_mac"], 0, m.RC, 0x0FF, 1, 0))
    await env.drain()
    keys += [(0x0D0000000001, 0), (0x0D0000000002, 0), (0x0D0000000003, 0),
             (env.cfg["switch_mac"], 0)]
    env.check()
    rc_keys = rc_flow_keys(env, keys)
    # Each frame started up to 3,000 ns before its request, and local time
    # moves on between the phases, so that TT frames land at many offsets
    # into the cycle.
    for phase in range(3):
        await flush(env)
        env.advance_to(rng.randrange(1 << 18) + (phase << 18))
        for _ in range(120):
            pick = rng.random()
            if pick < 0.2:
                dmac, vid = rng.choice(rc_keys)
            elif pick < 0.8:
                dmac, vid = rng.choice(keys)
            else:
                dmac, vid = rng.getrandbits(48), 0
            etype = rng.choice([0x0800, 0x88B6, 0x88B5, 0x8100])
            env.send(rng.randrange(11), dmac=dmac, vid=vid, vlan=int(vid != 0), etype=etype,
                     kind=rng.randrange(2), age=rng.randrange(20, 3000))
        await env.drain()
        judged = policed_list(env.check())
        dut._log.info("phase %d: %d RC lookups judged, %d policed, model %s", phase,
                      len(judged), sum(e[3] for e in judged), dict(env.model.policer.reasons))
        env.cfg.update(pcf_to_host=phase & 1 ^ 1, port_en=rng.getrandbits(11) | 0x100,
                       port_es=rng.getrandbits(11), pcf_etype=0x0800 if phase == 1 else 0x88B6)
        env.apply()
        await ClockCycles(dut.clk, 10)
    reasons = env.model.policer.reasons
    assert not reasons["late"] and reasons["passed"] > 20 and reasons["rule"] > 10, dict(reasons)


@cocotb.test()
async def test_policer_idle_flow(dut):
    """A flow whose latest released frame lies 2^41 ns or more before local
    time is cleared by the scrub, and its next frame conforms as the first."""
    env = Env(dut)
    await env.start()
    dmac = 0x0E0000000001
    env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, 0x002, 30))
    env.command(m.TBL_FLOW, m.WRITE, 30, rc_entry(1000, 1))
    await env.drain()
    base = round_base(env)
    await send_in_order(env, dmac, ((0, base + 1000), (0, base + 1500)))
    await flush(env)
    await age_summaries(env, SUMMARY_OLD_NS)
    later = env.now_ns() + 1000
    await send_in_order(env, dmac, ((0, later + 1000), (0, later + 1100)))
    got = verdicts(env.check(), {dmac})
    assert got == [0, 1, 0, 1], f"policed {got}"


@cocotb.test()
async def test_scrub_full_load(dut):
    """At full slot use the scrub still reaches every flow within its bound."""
    env = Env(dut)
    rng = random.Random(7)
    await env.start()
    flow = 1023
    dmac = 0x0F0000000001
    env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, 0x004, flow))
    env.command(m.TBL_FLOW, m.WRITE, flow, rc_entry(1000, 1))
    await env.drain()
    env.send(0, dmac=dmac, ts=ns(env.now_ns()))
    await env.drain()
    await flush(env)
    env.check()

    # The summary of the flow is now 2^41 ns or more old, so the next frame
    # of the flow conforms only if the scrub has cleared it.
    later = env.now_ns() + SUMMARY_OLD_NS
    env.set_local(later)
    env.tb.update(cycle_start=ns(later))
    env.apply()

    # Ports 0 to 7 and the host always wait; a 10G port asks again ten
    # cycles after its grant, the earliest an ingress can.
    bound = m.FLOWS * m.SCRUB_SLOTS_MAX * SLOT
    fast_grant = {8: -100, 9: -100}
    scrub_cycles = []
    start = env.cycle
    seen = len(env.log)
    probe_sent = False
    while env.cycle < start + bound + 200:
        await RisingEdge(dut.clk)
        if int(dut.take_scrub.value):
            scrub_cycles.append(env.cycle)
        for entry in env.log[seen:]:
            if entry[1] == "lookup" and entry[2]["port"] in fast_grant:
                fast_grant[entry[2]["port"]] = entry[0]
        seen = len(env.log)
        for port in range(PORTS):
            if port in fast_grant:
                if not env.queues[port] and env.cycle >= fast_grant[port] + 10:
                    env.send(port, dmac=rng.getrandbits(47), ts=ns(later))
                    fast_grant[port] = env.cycle + 1000
            elif len(env.queues[port]) < 2:
                env.send(port, dmac=rng.getrandbits(47), ts=ns(later),
                         ended=int(rng.random() < 0.3))
        if not probe_sent and env.cycle >= start + bound:
            env.send(3, dmac=dmac, ts=ns(env.now_ns() - 100))
            probe_sent = True
    await env.drain()

    assert scrub_cycles, "no scrub step at full slot use"
    gaps = [b - a for a, b in zip([start] + scrub_cycles, scrub_cycles)]
    lookups = [e[0] for e in env.log if e[1] == "lookup" and e[0] > start + 100]
    slots = (lookups[-1] - lookups[0]) // SLOT + 1
    dut._log.info("scrub steps %d, longest gap %d cycles, %d lookups in %d slots",
                  len(scrub_cycles), max(gaps), len(lookups), slots)
    assert max(gaps) <= m.SCRUB_SLOTS_MAX * SLOT, f"scrub gap {max(gaps)} cycles"
    assert len(lookups) * m.SCRUB_SHARE >= slots * (m.SCRUB_SHARE - 1), "lookup rate"
    results = env.check()
    probe = [r for r in results if r[1] == "lookup" and r[2]["dmac"] == dmac]
    assert probe and not probe[-1][3]["drop"], "idle flow not scrubbed within the bound"


@cocotb.test()
async def test_arrival_two_cycles_old(dut):
    """A frame looked up more than an integration cycle after its start gets
    its own arrival cycle, not the one after it."""
    env = Env(dut)
    length = 100000
    env.tb.update(offset=0, cycle_start=ns(10 * length), cycle_num=10)
    await env.start()
    for offset in (1000, 50000):
        env.send(2, dmac=0x0F0000000002, ts=ns(8 * length + offset))
    await env.drain()
    for slot, got in sorted(env.lkr.items()):
        # cycle 0 starts at time 0 here, so the arrival cycle is A // L
        true_cycle = 8
        assert m.lookup_result_unpack(got)["cycle"] == true_cycle, \
            f"arrival cycle {m.lookup_result_unpack(got)['cycle']}, frame started in cycle {true_cycle}"
    assert env.lkr, "no response"


@cocotb.test()
async def test_arrival_oldest_start(dut):
    """A frame that started exactly at the start of the third cycle before the
    current one gets that cycle; one that started a fraction of a ns earlier
    is dropped without a reason (counted RX_DROP by its ingress), counted
    nowhere else and not policed."""
    env = Env(dut)
    length = 100000
    offset = 2500
    now_cycle = 20
    env.tb.update(offset=ns(offset), cycle_start=ns(now_cycle * length), cycle_num=now_cycle)
    await env.start()
    tt_dmac, rc_dmac, miss_dmac = 0x0A0000000020, 0x0A0000000021, 0x0A0000000022
    env.command(m.TBL_HASH, m.INSERT, 0, he(tt_dmac, 0, m.TT, 0x001, 7))
    env.command(m.TBL_FLOW, m.WRITE, 7, tt_entry(0, length - 1, tt=0x002))
    env.command(m.TBL_HASH, m.INSERT, 0, he(rc_dmac, 0, m.RC, 0x004, 8))
    env.command(m.TBL_FLOW, m.WRITE, 8, rc_entry(1 << 31, 1))
    await env.drain()
    env.check()

    # local stamp of the oldest start that is handled
    oldest = ns((now_cycle - 3) * length - offset)
    env.set_local((oldest >> 16) + 1000)
    for dmac in (tt_dmac, miss_dmac, rc_dmac):
        env.send(4, dmac=dmac, ts=oldest - 1)
        env.send(4, dmac=dmac, ts=oldest)
        if dmac != rc_dmac:
            env.send(4, dmac=dmac, ts=oldest + ns(length) - 1)
    await env.drain()
    # The last RC frame a cycle later, within the lookup limit of its start
    await flush(env)
    env.set_local((oldest >> 16) + length + 1000)
    env.send(4, dmac=rc_dmac, ts=oldest + ns(length) - 1)
    await env.drain()
    results = env.check()

    # The RC frame at the oldest start conforms only if the old one before it
    # left the policer alone; the one after it falls inside the 2^31 ns gap.
    lookups = [r for r in results
               if r[1] == "lookup" and r[2]["dmac"] in (tt_dmac, rc_dmac, miss_dmac)]
    assert len(lookups) == 9, len(lookups)
    for _, _, req, got in lookups:
        age = req["ts"] - oldest
        if age < 0:
            assert got["drop"] and got["why"] == 0, f"old frame {req['dmac']:x}: {got}"
            continue
        assert got["cycle"] == now_cycle - 3 + (age >= ns(length)), f"frame at {age}: {got}"
        policed = req["dmac"] == rc_dmac and age > 0
        assert got["drop"] == policed, f"frame {req['dmac']:x} at {age}: {got}"


@cocotb.test()
async def test_arrival_grid_moves(dut):
    """Offset, cycle number, start and length of the grid move together, as
    after a backward step of four cycles and 300 ns that the time base derives
    with a new length, and back again, forty times while frames are looked up.
    Each frame must get the arrival cycle of the grid before or of the grid
    after the move, never one mixed from both."""
    env = Env(dut)
    rng = random.Random(11)
    length_a, length_b = 100000, 120000
    offset_a = 2500
    offset_b = offset_a - (4 * length_a + 300)
    # local time "now": 60,000 ns into cycle 20 of grid A
    local_now = 20 * length_a + 60000 - offset_a
    number_b = (local_now + offset_b) // length_b
    grid_a = dict(offset=ns(offset_a), cycle_start=ns(20 * length_a), cycle_num=20,
                  icycle_len=length_a)
    grid_b = dict(offset=ns(offset_b), cycle_start=ns(number_b * length_b),
                  cycle_num=number_b, icycle_len=length_b)
    env.tb.update(grid_a)
    await env.start()

    # stamps just after the starts of the current cycle of grid B and the
    # three before it, and one just after local time now
    stamps = [ns(local_now - 100)]
    for back in range(4):
        stamps.append(ns((number_b - back) * length_b + 50 - offset_b))
    for n in range(400):
        env.send(n % PORTS, dmac=0x0E0000000000 + n, ts=rng.choice(stamps) + rng.getrandbits(16))

    for toggle in range(40):
        env.tb.update(grid_b if toggle % 2 == 0 else grid_a)
        env.apply()
        await ClockCycles(dut.clk, 9 + toggle % 4)
    await env.drain()

    lookups = [e for e in env.log if e[1] == "lookup"]
    assert len(lookups) == 400, len(lookups)
    errors = []
    for slot, _, req, _, _, _, _, _ in lookups:
        got = env.lkr.get(slot + LATENCY)
        if got is None:
            errors.append(f"slot {slot}: no response")
            continue
        got = m.lookup_result_unpack(got)
        seen = (got["cycle"], bool(got["drop"] and got["why"] == 0))
        allowed = []
        for grid in (grid_a, grid_b):
            tb = dict(env.tb, **grid)
            c, _, _, _, old = m.ClsModel.arrival(req["ts"], tb)
            allowed.append((c & 0xFFFF, old))
        if seen not in allowed:
            errors.append(f"slot {slot}: stamp {req['ts']:#x} got {seen}, grid A or B gives {allowed}")
    assert not errors, "\n".join(errors[:10]) + f"\n({len(errors)} in all)"
    assert env.errors == [], env.errors
