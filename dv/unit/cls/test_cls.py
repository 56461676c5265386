"""Lookup engine unit tests against the model in cls_model.py."""

import random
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
            valid = ended = 0
            data = 0
            for p, queue in enumerate(self.queues):
                if queue and self.cycle >= self.next_ask[p]:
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
            if entry[1] == "cmd":
                (target, op, addr, wdata), status, rdata = entry[2], entry[3], entry[4]
                exp_status, exp_rdata, full = self.model.command(target, op, addr, wdata)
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
            req, cfg, tb = entry[2], entry[3], entry[4]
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
    for _ in range(30):
        for port in range(PORTS):
            if rng.random() < 0.8:
                dmac, vid = rng.choice(keys)
            else:
                dmac, vid = rng.getrandbits(48), 0
            env.send(port, dmac=dmac, vid=vid, vlan=int(vid != 0), kind=rng.randrange(2),
                     ts=ns(295000 + rng.randrange(100000)) + rng.getrandbits(16),
                     ended=int(rng.random() < 0.2))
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
    env.check()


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
    now = 10000
    for _ in range(12):
        # a burst from one port, every frame in back-to-back slots
        dmac = rng.choice(list(flows))
        for i in range(rng.randrange(1, 10)):
            env.send(2, dmac=dmac, ts=ns(now + i * rng.choice([0, 10, 100, 400])))
        await env.drain(2)
        now += rng.randrange(0, 6000)
    # all flows at once from every port, nondecreasing times per flow
    for i in range(60):
        dmac = rng.choice(list(flows))
        now += rng.randrange(0, 300)
        env.send(i % 11, dmac=dmac, ts=ns(now))
    await env.drain()
    results = env.check()
    policed = sum(1 for r in results if r[1] == "lookup" and r[3]["why"] == P["LKR_DROP_POLICED"])
    passed = sum(1 for r in results if r[1] == "lookup" and not r[3]["drop"])
    dut._log.info("policer: %d passed, %d policed", passed, policed)
    assert policed > 5 and passed > 20


@cocotb.test()
async def test_policer_out_of_order(dut):
    """Frames of a flow looked up out of start order: a frame from a 1G port
    whose lookup comes after that of a later-started frame from a 10G port."""
    env = Env(dut)
    await env.start()
    host = 1 << 10
    # dmac: (flow, gap, burst)
    flows = {0x0B1000000000: (40, 0, 0), 0x0B1000000001: (41, 0, 1), 0x0B1000000002: (42, 0, 2),
             0x0B1000000003: (43, 1000, 1), 0x0B1000000004: (44, 1000, 2)}
    for dmac, (flow, gap, burst) in flows.items():
        env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, host | 0x003, flow))
        env.command(m.TBL_FLOW, m.WRITE, flow, rc_entry(gap, burst))
    await env.drain()
    env.check()

    async def pair(dmac, slow_start, fast_start):
        # Both ask in the same cycle, so the 10G port is taken first
        env.send(0, dmac=dmac, ts=ns(slow_start))
        env.send(8, dmac=dmac, ts=ns(fast_start), ended=1)
        await env.drain(2)

    # gap 0: every frame conforms, whatever the offset and burst
    now = 50000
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
        env.send(0, dmac=dmac, ts=ns(now))
        await env.drain(2)
        env.send(0, dmac=dmac, ts=ns(now + 400))
        await env.drain(2)
        now += 3000
    await env.drain()
    results = env.check()

    lookups = [(slot, req, got) for slot, kind, req, got in results if kind == "lookup"]
    expected = [0] * (3 * 8 * 2 + 2 * 4 * 2)
    expected += [0, 1, 0, 0]
    expected += [0, 1, 0, 0]
    got = [int(g["why"] == P["LKR_DROP_POLICED"]) for _, _, g in lookups]
    assert got == expected, f"policed {got}, expected {expected}"
    for (slot_a, req_a, _), (slot_b, req_b, _) in zip(lookups[:-4:2], lookups[1:-4:2]):
        assert slot_a < slot_b and req_a["port"] == 8 and req_b["port"] == 0
        assert req_a["ts"] >= req_b["ts"], "pair looked up in start order"


@cocotb.test()
async def test_policer_wide_times(dut):
    """Policing across the bit 24 and bit 36 boundaries of the local time,
    in and out of start order, where the differences borrow from one part
    of the word into the next."""
    env = Env(dut)
    rng = random.Random(8)
    await env.start()
    dmac, flow = 0x0B2000000000, 45
    env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, 0x003, flow))
    env.command(m.TBL_FLOW, m.WRITE, flow, rc_entry(1000, 2))
    await env.drain()
    env.check()
    for base in (1 << 24, 1 << 36, (1 << 36) + (1 << 24), (1 << 40) - 1):
        for _ in range(12):
            first = base + rng.randrange(-3000, 3000)
            second = first + rng.choice((-1500, -900, -1, 0, 1, 400, 999, 1000, 2500))
            env.send(0, dmac=dmac, ts=ns(first) + rng.getrandbits(16))
            env.send(8, dmac=dmac, ts=ns(max(second, 0)))
            await env.drain(2)
    await env.drain()
    lookups = [r[3] for r in env.check() if r[1] == "lookup"]
    policed = sum(1 for got in lookups if got["why"] == P["LKR_DROP_POLICED"])
    dut._log.info("policer across wide times: %d of %d policed", policed, len(lookups))
    assert 0 < policed < len(lookups)


HOST_MASK = 1 << 10


async def install_rc_flows(env, flows):
    """RC flows {dmac: (flow, gap, burst)}, with the host in the mask, the
    same in both banks."""
    for dmac, (flow, gap, burst) in flows.items():
        env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, HOST_MASK | 0x003, flow))
        for bank in (0, 1):
            env.command(m.TBL_FLOW, m.WRITE, bank << 10 | flow, rc_entry(gap, burst))
    await env.drain()
    env.check()


def policed_list(results):
    """Lookups in slot order as (slot, port, start in ns, policed)."""
    return [(slot, req["port"], req["ts"] >> 16, int(got["why"] == P["LKR_DROP_POLICED"]))
            for slot, kind, req, got in results if kind == "lookup"]


async def send_in_order(env, dmac, starts):
    for start in starts:
        env.send(1, dmac=dmac, ts=ns(start))
        await env.drain(REQUEST_GAP)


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
            env.send(0, dmac=dmac, ts=ns(start))
            env.send(8, dmac=dmac, ts=ns(start + offset), ended=1)
            await env.drain(REQUEST_GAP)
            now += 40000 + 100
    lookups = policed_list(env.check())
    assert len(lookups) == 6 * len(offsets)
    for fast, slow in zip(lookups[::2], lookups[1::2]):
        assert fast[1] == 8 and slow[1] == 0 and slow[0] - fast[0] == SLOT, (fast, slow)
    policed = [entry for entry in lookups if entry[3]]
    assert not policed, f"policed {policed}"


@cocotb.test()
async def test_policer_late_after_two(dut):
    """Gap 100 ns, burst 0 and 1: A (10G) at T, C (1G) at T + 20 and D (10G)
    at T + 200, looked up A, D, C. C is dropped and A and D pass."""
    env = Env(dut)
    await env.start()
    flows = {0x0B3000000001: (47, 100, 0), 0x0B3000000002: (48, 100, 1)}
    await install_rc_flows(env, flows)
    now = 100000
    for base in (0, (1 << 24) - 100, (1 << 36) - 150):
        for dmac in flows:
            start = base + now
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
    """A late frame between S0 and S1 that conforms in its place but would
    leave the frame at S1 short of its gap is dropped, and the state stays
    as it was: the next frame in start order is judged against the old T1."""
    env = Env(dut)
    await env.start()
    flows = {0x0B3000000003: (49, 1000, 2), 0x0B3000000004: (50, 1000, 1)}
    await install_rc_flows(env, flows)
    # burst 2: S0 = X, S1 = X + 600, T0 = X + 1000, T1 = X + 2000; at
    # X + 300 the frame conforms against T0 and would set T1 = X + 3000
    # burst 1: S0 = X, S1 = X + 2500, T0 = X + 1000, T1 = X + 3500; at
    # X + 1600 the frame conforms against T0 and would set T1 = X + 3600
    cases = {0x0B3000000003: (600, 300, 1500), 0x0B3000000004: (2500, 1600, 3500)}
    now = 100000
    for base in (0, (1 << 24) - 700, (1 << 36) - 2000):
        for dmac, (second, late, probe) in cases.items():
            start = base + now
            await send_in_order(env, dmac, (start, start + second, start + late, start + probe))
            now += 20000
    got = [entry[3] for entry in policed_list(env.check())]
    assert got == [0, 0, 1, 0] * 6, f"policed {got}"


@cocotb.test()
async def test_policer_late_before_previous(dut):
    """A late frame that started before S0 is dropped, even where it lies
    more than the gap before S1 or conforms by the burst. With a gap of
    zero it passes and leaves the state alone."""
    env = Env(dut)
    await env.start()
    flows = {0x0B3000000005: (51, 1000, 3), 0x0B3000000006: (52, 1000, 1),
             0x0B3000000007: (63, 0, 1)}
    await install_rc_flows(env, flows)
    cases = {0x0B3000000005: (500, -100, -1500), 0x0B3000000006: (1000, -1, -2000),
             0x0B3000000007: (500, -100, 200)}
    now = 100000
    for base in (0, (1 << 24) - 600, (1 << 36) - 1000):
        for dmac, (second, late, later_still) in cases.items():
            start = base + now
            await send_in_order(env, dmac, (start, start + second, start + late,
                                            start + later_still))
            now += 20000
    got = [entry[3] for entry in policed_list(env.check())]
    assert got == [0, 0, 1, 1, 0, 0, 1, 1, 0, 0, 0, 0] * 3, f"policed {got}"


@cocotb.test()
async def test_policer_late_without_previous(dut):
    """A late frame of a flow with one passed frame and no S0 passes when the
    frame at S1 still conforms after it."""
    env = Env(dut)
    await env.start()
    # dmac: (flow, gap, burst, offset of the late frame, policed)
    cases = {0x0B3100000000: (53, 1000, 1, -1000, 0), 0x0B3100000001: (54, 1000, 1, -999, 1),
             0x0B3100000002: (55, 1000, 0, -1500, 0), 0x0B3100000003: (56, 1000, 0, -1, 1),
             0x0B3100000004: (57, 1000, 2, -1, 0), 0x0B3100000005: (58, 1000, 2, -5000, 0),
             0x0B3100000006: (59, 0, 1, -1, 0), 0x0B3100000007: (60, 1 << 31, 4, -7, 0)}
    await install_rc_flows(env, {dmac: case[:3] for dmac, case in cases.items()})
    start = (1 << 36) - 500
    expected = []
    for dmac, (_, _, _, offset, policed) in cases.items():
        await send_in_order(env, dmac, (start, start + offset))
        expected += [0, policed]
        start += 100000
    got = [entry[3] for entry in policed_list(env.check())]
    assert got == expected, f"policed {got}, expected {expected}"


@cocotb.test()
async def test_policer_back_to_back(dut):
    """Two lookups of one flow in back-to-back slots, the second started
    before, with or after the first, against a state with and without S0:
    the second lookup sees the state that the first wrote."""
    env = Env(dut)
    await env.start()
    kept = {0x0B3200000000: (61, 1000, 1), 0x0B3200000001: (62, 1000, 2)}
    await install_rc_flows(env, kept)
    offsets = (-1500, -1000, -400, -1, 0, 1, 400, 1000, 1500)
    now = 100000
    pairs = 0
    for dmac in kept:
        for first in offsets:
            for second in offsets:
                # S0 = X - 1200 and S1 = X before the pair
                await send_in_order(env, dmac, (now - 1200, now))
                env.send(8, dmac=dmac, ts=ns(now + first))
                env.send(0, dmac=dmac, ts=ns(now + second))
                await env.drain(REQUEST_GAP)
                now += 10000
                pairs += 1
    lookups = policed_list(env.check())
    fresh = {0x0B3300000000 + i: (70 + i, 1000, 1 + i % 2) for i in range(10)}
    await install_rc_flows(env, fresh)
    for i, dmac in enumerate(fresh):
        second = (-1000, -400, 0, 400, 1000)[i // 2]
        env.send(8, dmac=dmac, ts=ns(now))
        env.send(0, dmac=dmac, ts=ns(now + second))
        await env.drain(REQUEST_GAP)
        now += 10000
        pairs += 1
    lookups += policed_list(env.check())
    pair_list = [(a, b) for a, b in zip(lookups, lookups[1:]) if a[1] == 8 and b[1] == 0]
    assert len(pair_list) == pairs
    for a, b in pair_list:
        assert b[0] - a[0] == SLOT, f"slots {a[0]} and {b[0]} not back to back"
    policed = sum(entry[3] for entry in lookups)
    dut._log.info("back to back: %d pairs, %d of %d lookups policed", pairs, policed,
                  len(lookups))
    assert 0 < policed < len(lookups)


@cocotb.test()
async def test_policer_idle_flow_previous(dut):
    """After the scrub has cleared a flow with S0 and S1, the next frame is
    the first, and a late frame after it is judged with no S0."""
    env = Env(dut)
    await env.start()
    dmac = 0x0E0000000002
    await install_rc_flows(env, {dmac: (31, 1000, 2)})
    await send_in_order(env, dmac, (1000, 1500, 1200))
    later = 1000 + (1 << 47) + 5000
    env.tb.update(cycle_start=ns(later))
    env.apply()
    # one scrub pass over every flow takes 4,096 idle cycles
    await ClockCycles(dut.clk, 4200)
    await send_in_order(env, dmac, (later + 1000, later - 500, later + 1100, later + 1200))
    got = [entry[3] for entry in policed_list(env.check())]
    assert got == [0, 0, 1, 0, 0, 0, 1], f"policed {got}"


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
        for i in range(12):
            env.send(i % 10, dmac=dmac, ts=ns(100000 * (delay + 1) + 1000 * i))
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
    for i in range(12):
        env.send(i % 10, dmac=dmac, ts=ns(5000000 + 1000 * i))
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
    for phase in range(3):
        for _ in range(120):
            dmac, vid = rng.choice(keys) if rng.random() < 0.7 else (rng.getrandbits(48), 0)
            etype = rng.choice([0x0800, 0x88B6, 0x88B5, 0x8100])
            env.send(rng.randrange(11), dmac=dmac, vid=vid, vlan=int(vid != 0), etype=etype,
                     kind=rng.randrange(2), ts=ns(rng.randrange(1 << 20)))
        await env.drain()
        env.check()
        env.cfg.update(pcf_to_host=phase & 1 ^ 1, port_en=rng.getrandbits(11) | 0x100,
                       port_es=rng.getrandbits(11), pcf_etype=0x0800 if phase == 1 else 0x88B6)
        env.apply()
        await ClockCycles(dut.clk, 10)


@cocotb.test()
async def test_policer_idle_flow(dut):
    """A flow idle for more than 2^47 ns still conforms, through the scrub."""
    env = Env(dut)
    await env.start()
    dmac = 0x0E0000000001
    env.command(m.TBL_HASH, m.INSERT, 0, he(dmac, 0, m.RC, 0x002, 30))
    env.command(m.TBL_FLOW, m.WRITE, 30, rc_entry(1000, 1))
    await env.drain()
    env.send(0, dmac=dmac, ts=ns(1000))
    env.send(0, dmac=dmac, ts=ns(1500))
    await env.drain()
    later = 1000 + (1 << 47) + 5000
    env.tb.update(cycle_start=ns(later))
    env.apply()
    # one scrub pass over every flow takes 4,096 idle cycles
    await ClockCycles(dut.clk, 4200)
    env.send(0, dmac=dmac, ts=ns(later + 1000))
    env.send(0, dmac=dmac, ts=ns(later + 1100))
    await env.drain()
    results = env.check()
    verdicts = [r[3]["why"] for r in results if r[1] == "lookup"]
    assert verdicts == [0, P["LKR_DROP_POLICED"], 0, P["LKR_DROP_POLICED"]], verdicts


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
    env.send(0, dmac=dmac, ts=ns(1000))
    await env.drain()
    env.check()

    # The state of the flow is now more than 2^47 ns old, so the next frame
    # of the flow conforms only if the scrub has cleared it.
    later = 1000 + (1 << 47) + 5000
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
            env.send(3, dmac=dmac, ts=ns(later + 1000))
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
    for dmac in (tt_dmac, miss_dmac, rc_dmac):
        env.send(4, dmac=dmac, ts=oldest - 1)
        env.send(4, dmac=dmac, ts=oldest)
        env.send(4, dmac=dmac, ts=oldest + ns(length) - 1)
    await env.drain()
    results = env.check()

    # The RC frame at the oldest start conforms only if the old one before it
    # left the policer alone; the one after it falls inside the 2^31 ns gap.
    lookups = [r for r in results if r[1] == "lookup"]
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
