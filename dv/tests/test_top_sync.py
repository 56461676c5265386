"""The synchronization unit at the switch's pins: registers, coldstart with
TT traffic on the synchronized time, precision under drift, the acceptance
window, the filter, cliques, resets, the host, the transparent clock under
a long frame, a full relay queue, host stalls and the rate correction.
Expected counters, states and corrections come from the synchronization
model running the same masters."""

import math
import os

from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from top_common import (HOST, P, add_tt_flow, add_unicast, cocotb, frames, load_schedule,
                        station, tt_frame)
from als_env import CORE_PS, H, port_period_ps, rate_word
import sync_model as sm
from sync_common import (AW, CD, D, L, bring_up_sync, host_beats, pcf_wire, precision_limit,
                         sync_config)
from test_top_regs import core_reset, raw_access

OKAY, SLVERR = 0, 2
RATE_READING_ERROR_NS = 2.0
CYCLE_CORE = int(L / 2.778) + 1
LOG_ENTRIES = 32


async def wait_ns(ns):
    if ns > 0.001:
        await Timer(int(ns * 1000), "ps")


def budget(cycles, extra=20_000):
    return int(cycles * CYCLE_CORE + extra)


def pcf(sender, ptype=sm.INT, icycle=0, membership=None, **kw):
    if membership is None:
        membership = 1 << sender if sender < 16 else 0
    return sm.Pcf(ptype=ptype, icycle=icycle, sender=sender, membership=membership,
                  src=0x020000001000 + (sender & 0xFF), **kw)


def irq_sync_bit():
    return 1 << H.get("IRQ_SYNC_STATE_BIT", 4)


# Registers

@cocotb.test()
async def sync_registers_and_table(dut):
    env, run = await bring_up_sync(dut, seed=100, budget=30_000, cfg=sync_config())
    acc = run.acc
    chk = env.check
    rows = sm.register_table()
    for addr, name, reset, mask, access in rows:
        value, resp = await acc.read_resp(addr)
        chk(resp == OKAY and value == reset,
            f"SYNC {name} at {addr:#05x}: reset read {value:#x} resp {resp}, expected {reset:#x}")
    for addr, name, reset, mask, access in rows:
        if name == "CTRL":
            # every bit but EN, which would start the unit, and RESTART
            pattern = want = 0x1E
        else:
            pattern, want = 0xFFFFFFFF, mask if access == "RW" else reset
        resp = await acc.write_resp(addr, pattern)
        value, rresp = await acc.read_resp(addr)
        chk(resp == OKAY and rresp == OKAY and value == want,
            f"SYNC {name}: wrote {pattern:#x} ({resp}), read {value:#x}, expected {want:#x}")
        await acc.write(addr, 0)
        value = await acc.read(addr)
        chk(value == (0 if access == "RW" else reset), f"SYNC {name}: wrote 0, read {value:#x}")
        await acc.write(addr, reset)
    # byte lanes
    ident = sm.reg("ID")
    await env.axil.write(ident + 1, bytes([0xAB]))
    value = await acc.read(ident)
    want = (P["SYNC_RST_ID"] & ~0xFF00) | 0xAB00
    chk(value == want, f"SYNC_ID after a write of byte 1: {value:#x}, expected {want:#x}")
    await acc.write(ident, P["SYNC_RST_ID"])
    # unlisted addresses
    for addr in sm.unlisted_addresses():
        value, rresp = await acc.read_resp(addr)
        bresp = await acc.write_resp(addr, 0xFFFFFFFF)
        chk(rresp == SLVERR and bresp == SLVERR and value == 0,
            f"unlisted {addr:#05x}: read {value:#x} ({rresp}), write ({bresp}), expected SLVERR")
    # table target 5
    for slot in range(sm.SLOT_CM + 1):
        result, data = await acc.diag(slot)
        chk(result == P["TBL_OK"] and data == 0,
            f"SYNC table slot {slot} after reset: status {result} data {data:#x}")
    result, _ = await acc.diag(sm.SLOT_CM + 1)
    chk(result == P["TBL_ERROR"], f"SYNC table slot 17: status {result}, expected ERROR")
    result, _ = await env.table(P["TBL_SYNC"], P["TBL_OP_WRITE"], 0, 0x1234)
    chk(result == P["TBL_ERROR"], f"SYNC table WRITE: status {result}, expected ERROR")
    # enable, restart reads zero, and a state change sets IRQ_STATUS.SYNC_STATE
    await env.write("REG_IRQ_STATUS", 0xFFFFFFFF)
    await acc.write(sm.reg("CTRL"), 1 | (1 << P["SYNC_CTRL_RESTART_BIT"]))
    ctrl = await acc.read(sm.reg("CTRL"))
    status = await acc.status()
    irq = await env.read("REG_IRQ_STATUS")
    chk(ctrl == 1, f"SYNC_CTRL after EN and RESTART: {ctrl:#x}, expected 0x1")
    chk(status & 7 == sm.LISTEN, f"SYNC_STATUS.STATE {status & 7} after EN, expected listening")
    chk(irq & irq_sync_bit(), f"IRQ_STATUS {irq:#x} without SYNC_STATE after enabling")
    await acc.write(sm.reg("CTRL"), 0)
    status = await acc.status()
    chk(status == 0, f"SYNC_STATUS {status:#x} after EN cleared, expected 0")
    count = await acc.counter("SYNC_STATE", sm.LISTEN)
    chk(count == 1, f"SYNC_STATE[listening] = {count}, expected 1")
    env.finish()


# Coldstart and TT traffic

@cocotb.test()
async def coldstart_four_masters_then_tt(dut):
    # D leaves the fourth of four coldstart relays built one after another
    # well inside the relay lead (D + 3*AW/2 + CD = 2,300 < L/4)
    cfg = sync_config(masters=0xF, ports=0x0F, max_delay=1_900, accept=200, comp_delay=100)
    env, run = await bring_up_sync(dut, seed=101, budget=budget(16), cfg=cfg)
    ppm = [40, -60, 100, -100]
    for i in range(4):
        run.add_master(i, i, ppm=ppm[i], clock0=977.0 * i)
    await run.enable()
    # master 0 coldstarts on a cycle start of the switch, 200 ns in, so the
    # switch takes the time line of the first acknowledge in its first quarter
    t_on = env.cluster_ns()
    t_b = (int(t_on // L) + 1) * L + 200
    for m in run.pairs[0]:
        m.clock0 = L - (t_b - t_on) * (1 + ppm[0] * 1e-6)
    run.power_up(t=t_on)
    run.start()
    await run.run_cycles(8)
    run.model_to_now()
    env.log.info("switch model states %s", run.switch.states)
    env.log.info("masters %s", run.master_states())
    status = await run.check_state("after coldstart: ")
    for a, b in run.pairs:
        env.check(a.state == b.state == sm.STABLE,
                  f"master {a.id}: {sm.STATE_NAMES[a.state]}, model {sm.STATE_NAMES[b.state]}")
    if status & 7 != sm.STABLE:
        # without a synchronized switch there is no time for TT to follow
        env.finish()
        return

    # TT from an end system on port 4 to port 5, dispatched at 6 us
    flow = 40
    dst = station(0x140)
    await add_tt_flow(env, flow, dst, hold=1 << 5, win=(0, L - 1))
    await load_schedule(env, [am_entry(5, flow, 0, 6_000)])
    m0 = run.pairs[0][0]
    sent = 0
    for k in range(3):
        c = int(m0.cluster(env.cluster_ns()) // L) + 1
        # the end system follows master 0's clock
        while m0.cluster(env.cluster_ns()) < c * L + 1_000:
            await Timer(50, "ns")
        env.send(4, tt_frame(dst, 100 + k, c & 0xFF), model=False)
        sent += 1
    await run.run_cycles(1.5)
    tt = [s for s in env.seen[5] if frames.parse(s.data).rtag]
    env.check(len(tt) == sent, f"{len(tt)} TT frames on port 5, expected {sent}")
    worst = 0.0
    for s in tt:
        t = env.cluster_ns(s.start_ps)
        cl = m0.cluster(t)
        err = cl - (round((cl - 6_000) / L) * L + 6_000)
        worst = max(worst, abs(err))
        env.log.info("TT launch at master 0's cluster time %.1f, error %.1f ns", cl, err)
    t, cluster = await run.acc.cluster_sample()
    env.log.info("switch cluster time minus master 0's after the launches: %.1f ns",
                 cluster - m0.cluster(t))
    limit = port_period_ps(5) / 1000 + precision_limit()
    env.check(worst <= limit, f"TT launch {worst:.1f} ns off the schedule in the masters' "
                              f"time, limit {limit:.1f} (switch cluster time "
                              f"{cluster - m0.cluster(t):+.1f} ns from master 0's)")
    await run.quiet()
    await run.check_counters(slack={"SYNC_ACCEPT": 1})
    await run.check_log()
    env.finish()


def am_entry(port, flow, cycle, offset):
    import als_model as am
    return am.SchedEntry(port, flow, cycle, offset)


# Precision

@cocotb.test()
async def sixteen_masters_drift_precision(dut):
    cycles = int(os.environ.get("ALS_SYNC_CYCLES", "8"))
    cfg = sync_config(masters=0xFFFF, ports=0x3FF, int_min=3, sync_min=3)
    env, run = await bring_up_sync(dut, seed=102, budget=budget(cycles + 6), cfg=cfg)
    # masters 0 to 7 alone on ports 0 to 7, 8 to 13 second on ports 0 to 5
    # (their wait on the link is in their transparent clock), 14 and 15 on
    # the 10G ports
    for i in range(16):
        ppm = -100 + 200 * i / 15
        if i < 8:
            port, delay = i, 0.0
        elif i < 14:
            port, delay = i - 8, 800.0
        else:
            port, delay = i - 6, 0.0
        run.add_master(i, port, ppm=ppm, send_delay=delay)
    await run.enable()
    run.start_stable()
    run.start()
    await run.run_cycles(2)
    await run.check_state("after integration: ")
    spreads = []
    for k in range(cycles):
        # sample near the end of the cycle
        now = env.cluster_ns()
        target = (int((now + 1_000) // L) + 1) * L - 500
        await wait_ns(target - now)
        t, cluster = await run.acc.cluster_sample()
        spread = run.bench.spread(t, cluster)
        synced = [a.id for a, _ in run.pairs if a.state in (sm.TENTATIVE, sm.STABLE)]
        if len(synced) < len(run.pairs):
            # a clock that has left the time line has no place in the figure
            env.check(False, f"cycle {k}: only masters {synced} synchronized")
            spread = None
        run.model_to_now()
        model_spread = run.net.spread(t)
        spreads.append(spread)
        shown = "not measured" if spread is None else f"{spread:.2f} ns"
        print(f"PRECISION cycle {k}: {shown} (model {model_spread:.2f} ns)", flush=True)
    worst = None if not spreads or None in spreads else max(spreads)
    limit = precision_limit()
    print(f"PRECISION worst over {cycles} cycles: "
          f"{worst if worst is None else round(worst, 2)} ns, limit {limit:.1f} ns", flush=True)
    env.check(worst is not None and worst <= limit,
              f"precision {worst} ns, limit {limit:.1f} ns")
    await run.check_state("after the drift run: ")
    await run.quiet()
    await run.check_counters(names=("SYNC_STATE", "SYNC_CLIQUE", "SYNC_WINDOW", "SYNC_REJECT"))
    env.finish()


# Acceptance window

@cocotb.test()
async def master_outside_window_early_and_late(dut):
    cfg = sync_config(masters=0x3F, ports=0x1F)
    env, run = await bring_up_sync(dut, seed=103, budget=budget(12), cfg=cfg)
    for i in range(5):
        run.add_master(i, i)
    await run.enable()
    run.start_stable()
    run.start()
    await run.run_cycles(2)
    await run.check_state("integrated: ")
    a4, b4 = run.pairs[4]
    # the second move is from late to early
    for shift, label in ((-(AW / 2 + 150), "late"), (2 * (AW / 2 + 150), "early")):
        t = env.cluster_ns()
        run.model_to_now()
        a4.go_rogue(t, shift)
        b4.go_rogue(t, shift)
        await run.run_cycles(1)
        for _ in range(2):
            # just after the compression point: the unit's own readings of the
            # others give the median it must have used
            now = env.cluster_ns()
            m0 = run.pairs[0][0]
            c = int(m0.cluster(now) // L) + 1
            while m0.cluster(env.cluster_ns()) < c * L + D + AW / 2 + 300:
                await Timer(100, "ns")
            devs = []
            for slot in range(4):
                result, data = await run.acc.diag(slot)
                devs.append(sm.s32(data & 0xFFFFFFFF))
            corr = sm.s32(await run.acc.read(sm.reg("LAST_CORR")))
            seen = await run.acc.read(sm.reg("SEEN"))
            m = sm.ft_median(devs)
            env.log.info("%s: deviations %s, median %s, SYNC_LAST_CORR %s, SYNC_SEEN %#x",
                         label, devs, m, corr, seen)
            env.check(corr == -m, f"{label}: SYNC_LAST_CORR {corr}, expected minus the median "
                                  f"{m} of the other masters' deviations {devs}")
            env.check(seen == 0xF | (0x10 << 16), f"{label}: SYNC_SEEN {seen:#x}, expected "
                                                   f"0xF in schedule and master 4 only out")
            await Timer(int(L * 500), "ps")
    # an outdated integration frame while stable
    run.model_to_now()
    c = int(run.pairs[0][0].cluster(env.cluster_ns()) // L)
    rec = run.bench.send_now(5, pcf(5, icycle=c - 1))
    await Timer(3_000, "ns")
    run.model_to_now()
    run.switch.receive(rec["t_sof"], 5, pcf(5, icycle=c - 1).data())
    await run.check_state("after the window cases: ")
    await run.quiet()
    await run.check_counters(slack={"SYNC_ACCEPT": 1})
    await run.check_log()
    env.finish()


# Filter

@cocotb.test()
async def filter_rejects_each_reason_and_bad_fcs(dut):
    cfg = sync_config(masters=0x0F, ports=0)
    cfg.sender_ports[3] = 1 << 3
    env, run = await bring_up_sync(dut, seed=104, budget=60_000, cfg=cfg)
    await run.enable()
    vlan = bytearray(pcf(1).data())
    vlan = bytes(vlan[:12]) + bytes([0x81, 0x00, 0x00, 0x05]) + bytes(vlan[12:56])
    cases = [
        ("LENGTH", 1, pcf(1).data() + bytes(4)),
        ("LENGTH", 1, vlan),
        ("TYPE", 1, pcf(1, ptype=5).data()),
        ("DOMAIN", 1, pcf(1, domain=3).data()),
        ("PRIORITY", 1, pcf(1, priority=1).data()),
        ("SENDER", 1, pcf(6).data()),
        ("SENDER", 1, pcf(0x22, membership=1).data()),
        ("PORT", 0, pcf(3).data()),
        ("MEMBERSHIP", 1, pcf(2, membership=0x6).data()),
        ("AGE", 1, pcf(2, tc=(D + 1) << 16).data()),
        ("AGE", 1, pcf(2, tc=-(5 << 16)).data()),
        (None, 2, pcf(2).data()),
        ("DUPLICATE", 1, pcf(2).data()),
        (None, 3, pcf(3).data()),
    ]
    recs = []
    for reason, port, data in cases:
        recs.append((env.send(port, data, model=False), port, data))
        # the duplicate follows its first copy within D
        await Timer(200 if reason is None and port == 2 else 900, "ns")
    await Timer(3_000, "ns")
    for rec, port, data in sorted(recs, key=lambda r: r[0]["t_sof"]):
        run.switch.receive(rec["t_sof"], port, data)
    run.model_to_now()
    # a good PCF with a bad FCS never reaches the unit
    _, diag_before = await run.acc.diag(3)
    env.send(3, pcf(3, icycle=99).data(), fcs_bad=True, model=False)
    await Timer(4_000, "ns")
    run.model_to_now()
    got = [r for _, _, r in run.switch.results]
    want = [c[0] for c in cases]
    env.check(got == want, f"model's reasons {got} differ from the cases {want}")
    await run.check_counters()
    rx_fcs, _ = await env.read_counter(P["CEV_RX_FCS"], 3)
    env.check(rx_fcs == 1, f"RX_FCS[3] = {rx_fcs}, expected 1 for the PCF with a bad FCS")
    _, data = await run.acc.diag(3)
    env.check(data == diag_before and (data >> 32) & 0xFFFFFFFF == 0,
              f"SYNC table slot 3 {diag_before:#x} became {data:#x} after a PCF with a bad FCS")
    await run.check_state()
    await run.check_log(codes=("PCF_REJECT",))
    env.finish()


# Cliques

@cocotb.test()
async def cliques_restart_and_reintegration(dut):
    cfg = sync_config(masters=0x1F, ports=0x1F, int_min=3, sync_min=3)
    env, run = await bring_up_sync(dut, seed=105, budget=budget(22), cfg=cfg)
    for i in range(5):
        run.add_master(i, i)
    await run.enable()
    run.start_stable()
    for a, b in run.pairs:
        a.go_rogue(env.cluster_ns(), 0.0)
        b.go_rogue(env.cluster_ns(), 0.0)
    run.start()
    await run.run_cycles(2)
    await run.check_state("integrated: ")

    async def event(label, action, cycles=2):
        await env.write("REG_IRQ_STATUS", 0xFFFFFFFF)
        run.model_to_now()
        action(env.cluster_ns())
        await run.run_cycles(cycles)
        irq = await env.read("REG_IRQ_STATUS")
        env.check(irq & irq_sync_bit(), f"{label}: IRQ_STATUS {irq:#x} without SYNC_STATE")
        env.log.info("%s: model states %s", label, run.switch.states[-4:])

    def silence(on):
        def act(t):
            for a, b in run.pairs[:3]:
                a.silent = b.silent = on
        return act

    # synchronous clique: two masters left in schedule, SYNC_MIN is three
    await event("synchronous clique", silence(True), cycles=2)
    await run.check_state("synchronous clique: ")
    await event("reintegration", silence(False), cycles=2)
    await run.check_state("reintegrated: ")

    # no master at all: a stable switch that receives nothing restarts too
    def all_silent(on):
        def act(t):
            for a, b in run.pairs:
                a.silent = b.silent = on
        return act
    await event("nothing received", all_silent(True), cycles=2)
    await run.check_state("after a cycle without frames: ")
    await event("reintegration after silence", all_silent(False), cycles=2)
    await run.check_state("reintegrated after silence: ")

    # asynchronous clique: three masters move 700 ns ahead
    def move(t):
        for a, b in run.pairs[2:]:
            a.corr += 700
            b.corr += 700
    await event("asynchronous clique", move, cycles=3)
    await run.check_state("after the asynchronous clique: ")

    # restart by the host
    async def restart():
        await run.acc.ctrl(cfg, restart=True)
    await env.write("REG_IRQ_STATUS", 0xFFFFFFFF)
    run.model_to_now()
    await restart()
    run.switch.restart(env.cluster_ns())
    await run.run_cycles(2)
    await run.check_state("after RESTART: ")

    await run.quiet()
    await run.check_counters(slack={"SYNC_ACCEPT": 1})
    await run.check_log()
    env.finish()


# A PCF that becomes ready during a long frame

@cocotb.test()
async def pcf_ready_during_long_frame(dut):
    # a long cycle and D so that a relay can wait for a 1,522-byte frame at
    # 1G (12.3 us); D + 3*AW/2 + CD < L/4 still holds
    cfg = sync_config(masters=0x0F, ports=(1 << 0) | (1 << 1) | (1 << 9),
                      icycle_len=100_000, max_delay=16_000, accept=1_000, comp_delay=256)
    env, run = await bring_up_sync(dut, seed=106, budget=120_000, cfg=cfg)
    await run.enable()
    dst = station(0x1F0)
    await add_unicast(env, dst, (1 << 1) | (1 << 9))
    for mode, shuffle in (("timely block", 0), ("shuffling", (1 << 1) | (1 << 9))):
        await env.write("REG_PORT_SHUFFLE", shuffle)
        for p in (1, 9):
            env.seen[p].clear()
        env.send(2, frames.build(dst, station(0x302), length=1518), model=False)
        # the CS arrives once the long frame is on the 10G wire, so its relay
        # becomes ready while both ports are sending it
        clk = env.dut.xgmii9_tx_clk
        for _ in range(20_000):
            await RisingEdge(clk)
            if int(env.dut.xgmii9_txc.value) != 0xFF:
                break
        sender = 1 if shuffle else 2
        frame = pcf(sender, ptype=sm.CS, icycle=0, tc=1_000 << 16)
        rec = env.send(0, frame.data(), model=False)
        await Timer(16_000, "ns")
        for p in (1, 9):
            longs = [s for s in env.seen[p] if len(s.data) == 1518]
            relays = [(t, x, s) for t, x, s in pcf_wire(env, p) if x.sender == sender]
            env.check(len(longs) == 1 and len(relays) == 1,
                      f"{mode}, port {p}: {len(longs)} long frames and {len(relays)} relays")
            if not (longs and relays):
                continue
            t_out, out, s = relays[0]
            long_end = env.cluster_ns(longs[0].start_ps) + sm.wire_ns(p, 1518) - 12 * (
                8.0 if p < 8 else 0.8)
            residence = (out.tc - frame.tc) / 65536.0
            actual = t_out - rec["t_sof"]
            tol = (port_period_ps(p) + port_period_ps(0)) / 1000.0 + 3.0
            env.log.info("%s port %d: relay waited until %.1f (long frame ends %.1f), residence "
                         "%.1f ns in the field, %.1f ns on the wire", mode, p, t_out, long_end,
                         residence, actual)
            env.check(t_out >= long_end - 1.0, f"{mode}, port {p}: relay started at {t_out:.1f}"
                                               f" inside the long frame ending {long_end:.1f}")
            env.check(abs(residence - actual) <= tol,
                      f"{mode}, port {p}: residence {residence:.1f} ns in the transparent "
                      f"clock, {actual:.1f} ns between the wire times")
            expect = sm.Pcf.parse(frame.data())
            expect.dst, expect.src = cfg.dmac, cfg.switch_mac
            env.check(out.same_except_tc(expect), f"{mode}, port {p}: relay {out} differs from "
                                                  f"{expect} outside the transparent clock")
    env.finish()


# Resets

@cocotb.test()
async def core_and_port_reset_in_round(dut):
    cfg = sync_config(masters=0x0F, ports=0x0F)
    env, run = await bring_up_sync(dut, seed=107, budget=budget(14), cfg=cfg)
    for i in range(4):
        run.add_master(i, i)
    await run.enable()
    run.start_stable()
    for a, b in run.pairs:
        a.go_rogue(env.cluster_ns(), 0.0)
        b.go_rogue(env.cluster_ns(), 0.0)
    run.start()
    await run.run_cycles(2)
    await run.check_state("integrated: ")
    m0 = run.pairs[0][0]

    async def to_phase(offset):
        c = int(m0.cluster(env.cluster_ns()) // L) + 1
        while m0.cluster(env.cluster_ns()) < c * L + offset:
            await Timer(20, "ns")

    # core reset while every master's frame is held for permanence
    control = await raw_access(env, sm.reg("STATUS"), sm.reg("MEMBERS"), 0x0F)
    await to_phase(D - 200)
    await core_reset(env)
    out = await raw_access(env, sm.reg("STATUS"), sm.reg("MEMBERS"), 0x0F)
    env.log.info("first cycle after core reset: %s (normal %s)", out, control)
    env.check(out.get("rresp") == OKAY and out.get("rdata") == 0 and out.get("bresp") == OKAY,
              f"SYNC_STATUS read and SYNC_MEMBERS write in the first cycle after core reset: "
              f"{out}")
    t_reset = env.cluster_ns()
    await env.wait_ready()
    # local time starts again at zero; the environment keeps its time, which
    # is the masters' real time, and the model learns the new offset
    rate = rate_word(CORE_PS)
    await env.write("REG_TB_RATE_LO", rate & 0xFFFFFFFF)
    await env.write("REG_TB_RATE_HI", rate >> 32)
    await env.configure(icycle_len=cfg.icycle_len)
    t_sample, cluster = await run.acc.cluster_sample()
    env.log.info("core reset at %.1f; switch time %.1f at %.1f", t_reset, cluster, t_sample)
    members = await run.acc.read(sm.reg("MEMBERS"))
    env.check(members == 0x0F, f"SYNC_MEMBERS {members:#x} after the write in the first cycle")
    status = await run.acc.status()
    env.check(status == 0, f"SYNC_STATUS {status:#x} after core reset, expected disabled")
    for slot in range(4):
        result, data = await run.acc.diag(slot)
        env.check(data == 0, f"SYNC table slot {slot} = {data:#x} after core reset")
    # the unit starts again and integrates on the masters
    run.model_to_now()
    run.switch.core_reset(env.cluster_ns())
    run.switch.cfg.__dict__.update(cfg.__dict__)
    await run.acc.configure(cfg)
    run.switch.tb.off = cluster - t_sample
    run.switch.tb.t_ref = t_sample
    run.switch.tb.next_boundary = None
    run.switch.enable(env.cluster_ns())
    await run.run_cycles(3)
    await run.check_state("after core reset: ")

    # receive reset of master 0's port while its frame arrives, transmit
    # reset of port 1 at the compressed frame's dispatch
    for port, side, phase in ((0, "rx", 200), (1, "tx", D + AW / 2 + CD)):
        await to_phase(phase)
        name = f"gmii{port}_{side}_rst_n"
        env.sig(name).value = 0
        await Timer(300, "ns")
        await RisingEdge(env.sig(f"gmii{port}_{side}_clk"))
        env.sig(name).value = 1
        await RisingEdge(env.dut.clk)
        value, resp = await run.acc.read_resp(sm.reg("STATUS"))
        env.check(resp == OKAY and value & 7 == sm.STABLE,
                  f"SYNC_STATUS {value:#x} ({resp}) right after the {side} reset of port {port}")
        await run.run_cycles(2)
    clique = await run.acc.counter("SYNC_CLIQUE", 0) + await run.acc.counter("SYNC_CLIQUE", 1)
    env.check(clique == 0, f"{clique} cliques after the port resets")
    await run.check_state("after the port resets: ")
    env.finish()


# Host

@cocotb.test()
async def host_pcf_copies_and_diagnostic(dut):
    cfg = sync_config(masters=0x0F, ports=0x0F)
    env, run = await bring_up_sync(dut, seed=108, budget=40_000, cfg=cfg, pcf_to_host=1)
    await run.enable()
    sent = []
    for port, sender in ((0, 0), (8, 1), (2, 2)):
        frame = pcf(sender, ptype=sm.CS, tc=(100 + sender) << 16)
        sent.append((port, frame, env.send(port, frame.data(), model=False)))
        await Timer(2_000, "ns")
    await Timer(3_000, "ns")
    copies = [s for s in env.seen[HOST]]
    env.check(len(copies) == len(sent), f"{len(copies)} host copies, expected {len(sent)}")
    for (port, frame, rec), s in zip(sent, copies):
        user = s.tuser[0] if s.tuser else 0
        t_rx = (user >> 16) & (2**64 - 1)
        want = rec["t_sof"]
        err = t_rx / 65536.0 - want
        env.log.info("host copy from port %d: tuser %#x, receive time error %.1f ns",
                     port, user, err)
        env.check(user & 0xF == port and (user >> 4) & 3 == P["HOST_REASON_PCF"],
                  f"host copy from port {port}: tuser[5:0] {user & 0x3F:#x}")
        env.check(abs(err) <= port_period_ps(port) / 1000 + 3.0,
                  f"host copy from port {port}: receive time {t_rx / 65536.0:.1f} ns, "
                  f"first preamble byte at {want:.1f}")
        o = P["PCF_OFS_TC"]
        env.check(s.data[:o] == frame.data()[:o] and s.data[o + 8:] == frame.data()[o + 8:],
                  f"host copy from port {port} differs from the frame received")
    # a diagnostic PCF from the host, directed to port 3 only
    accept = await run.acc.counters(("SYNC_ACCEPT", "SYNC_REJECT"))
    diag = pcf(9, ptype=7, icycle=0x1234, tc=55 << 16)
    env.seen[3].clear()
    env.send(HOST, diag.data(), tuser=(1 << P["HRX_DIRECTED_BIT"]) | (1 << 3), model=False)
    await Timer(3_000, "ns")
    out = pcf_wire(env, 3)
    env.check(len(out) == 1 and out[0][1].same_except_tc(diag),
              f"directed diagnostic PCF on port 3: {[x for _, x, _ in out]}, expected {diag}")
    for p in (0, 1, 2, 9):
        stray = [x for _, x, _ in pcf_wire(env, p) if x.sender == 9]
        env.check(not stray, f"diagnostic PCF seen on port {p}: {stray}")
    after = await run.acc.counters(("SYNC_ACCEPT", "SYNC_REJECT"))
    env.check(after == accept, f"the unit saw the host's PCF: counters {accept} -> {after}")
    if out:
        env.log.info("diagnostic PCF transparent clock %d -> %d", diag.tc, out[0][1].tc)
    env.finish()


# Relay queue and host ingress

def directed(port):
    return (1 << P["HRX_DIRECTED_BIT"]) | (1 << port)


def check_relays(env, run, recs, ports):
    """Relays on every port of ports against the model's relays: the same
    frames (sender, type, cycle) and content, and a transparent clock that
    matches the wire times of the received frame and its relay."""
    cfg = run.cfg
    want = {p: [] for p in ports}
    for s in run.switch.sent:
        if s.kind == "relay":
            for p in ports:
                if (s.ports >> p) & 1:
                    want[p].append((s.pcf.sender, s.pcf.ptype, s.pcf.icycle))
    by_key = {(x.sender, x.ptype, x.icycle): (rec, x) for rec, x in recs}
    out = {}
    errors = []
    for p in ports:
        seen = [(t, x) for t, x, _ in pcf_wire(env, p)]
        got = sorted((x.sender, x.ptype, x.icycle) for _, x in seen)
        env.check(got == sorted(want[p]), f"port {p}: relays {got}, model {sorted(want[p])}")
        tol = (port_period_ps(p) + port_period_ps(0)) / 1000.0 + 3.0
        for t_out, x in seen:
            key = (x.sender, x.ptype, x.icycle)
            if key not in by_key:
                continue
            rec, frame = by_key[key]
            expect = sm.Pcf.parse(frame.data())
            expect.dst, expect.src = cfg.dmac, cfg.switch_mac
            env.check(x.same_except_tc(expect), f"port {p}: relay {x} differs from {expect} "
                                                f"outside the transparent clock")
            residence = (x.tc - frame.tc) / 65536.0
            actual = t_out - rec["t_sof"]
            env.check(abs(residence - actual) <= tol,
                      f"port {p}: relay of {key} has residence {residence:.1f} ns in the "
                      f"field, {actual:.1f} ns between the wire times")
            out.setdefault(key, []).append((p, t_out, actual))
            errors.append(residence - actual)
    if errors:
        env.log.info("relay residence in the field minus the wire times: %.2f to %.2f ns, "
                     "mean %.2f over %d relays", min(errors), max(errors),
                     sum(errors) / len(errors), len(errors))
    return out


@cocotb.test()
async def relay_queue_full_losses_and_later_relays(dut):
    """Back-to-back 1,500-byte host frames to the switch's own address hold
    the frame builder for up to a host frame per relay. Twelve relays with a
    long permanence time wait their turn at the head, one a host frame,
    while relays of a short permanence time die behind them (RELAY_LATE)
    but keep their places until the queue of 32 is full (RELAY_FULL).
    Once the host frames stop, later relays go out at once. The host frames
    that a relay waited 224 core cycles for are cut (RX_ABORT on port 10)."""
    life = 550
    cfg = sync_config(masters=0xFFFF, ports=0xFF, icycle_len=200_000, max_delay=30_000)
    delay = cfg.max_delay
    env, run = await bring_up_sync(dut, seed=114, budget=60_000, cfg=cfg)
    await run.enable()
    host = []

    async def host_stream(until_ns):
        n = 0
        while env.cluster_ns() < until_ns:
            while env.src[HOST].count() < 2:
                data = frames.build(env.cfg.switch_mac, station(0x1E1), length=1500,
                                    payload=frames.filler(n, 64))
                host.append(env.send(HOST, data, model=False))
                n += 1
            await Timer(100, "ns")
    host_task = cocotb.start_soon(host_stream(env.cluster_ns() + 12_000))
    recs = []

    def send(sender, port, tc, icycle):
        frame = pcf(sender, ptype=sm.CS, icycle=icycle, tc=tc << 16)
        recs.append((env.send(port, frame.data(), model=False), frame))

    await Timer(300, "ns")
    # twelve long-lived relays, then short-lived ones from four senders, each
    # sender again only once its last one has become permanent
    for k in range(12):
        send(k, k % 8, 0, 100 + k)
        await Timer(90, "ns")
    await Timer(300, "ns")
    for j in range(50):
        send(12 + j % 4, j % 8, delay - life, 200 + j)
        await Timer(150, "ns")
    await host_task
    await env.idle_sources()
    await Timer(5_000, "ns")
    for sender, port in ((12, 0), (13, 1)):
        send(sender, port, 100, 300 + sender)
        await Timer(300, "ns")
    await Timer(3_000, "ns")

    done = [r for r in host if "t_eof" in r]
    for r in done:
        run.switch.host_frame(r["t_sof"], r["t_eof"])
    for rec, frame in sorted(recs, key=lambda r: r[0]["t_sof"]):
        run.switch.receive(rec["t_sof"], rec["port"], frame.data())
    run.model_to_now()
    full = run.switch.counters[("SYNC_REJECT", sm.REJ["RELAY_FULL"])]
    late = run.switch.counters[("SYNC_REJECT", sm.REJ["RELAY_LATE"])]
    env.log.info("model: %d RELAY_FULL, %d RELAY_LATE, %d host frames cut", full, late,
                 len(run.switch.host_cuts))
    env.check(full > 0 and late > 0, f"the plan must fill the queue with dead relays: model "
                                     f"gives {full} RELAY_FULL and {late} RELAY_LATE")

    aborts, _ = await env.read_counter(P["CEV_RX_ABORT"], HOST)
    whole = [r for r in done if any(s.data == r["data"] for s in env.seen[HOST])]
    env.log.info("%d host frames, %d delivered, RX_ABORT[10] %d", len(done), len(whole), aborts)
    env.check(len(whole) + aborts == len(done), f"{len(whole)} host frames delivered and "
                                                f"RX_ABORT[10] {aborts} of {len(done)} sent")
    out = check_relays(env, run, recs, range(8))
    for sender in (12, 13):
        for p, t_out, actual in out.get((sender, sm.CS, 300 + sender), []):
            env.check(actual < 2_000, f"later relay of sender {sender} on port {p} left "
                                      f"{actual:.1f} ns after it arrived")
    # Every short-lived relay is lost. Which of them finds the queue full
    # and which dies in it depends on the switch's latency from a frame's
    # end to its relay, for which the specification gives no figure, so the
    # split may differ from the model's by one.
    got = await run.check_counters(slack={"SYNC_REJECT": 1})
    lost = [got.get(("SYNC_REJECT", sm.REJ[r]), 0) for r in ("RELAY_LATE", "RELAY_FULL")]
    env.check(sum(lost) == full + late, f"RELAY_LATE and RELAY_FULL {lost}, model {late} and "
                                        f"{full}; their sum must agree")
    merge = {sm.REJ["RELAY_FULL"]: sm.REJ["RELAY_LATE"]}
    overflow = await env.read("REG_ELOG_OVERFLOW")
    entries = await run.acc.log()
    got_log = sorted((port, flow & ~0xF | merge.get(flow & 0xF, flow & 0xF))
                     for _, code, port, flow in entries if code == P["EEV_PCF_REJECT"])
    want_log = sorted((port & 0xF, flow & 0x3F0 | merge.get(flow & 0xF, flow & 0xF))
                      for _, code, port, flow in run.switch.log if code == "PCF_REJECT")
    # the log keeps 32 entries, so some of the model's find it full
    extra = list(want_log)
    for entry in got_log:
        if entry in extra:
            extra.remove(entry)
    env.check(len(got_log) == min(LOG_ENTRIES, len(want_log)) and
              len(extra) == len(want_log) - len(got_log),
              f"PCF_REJECT log (port, slot and lost relay) {got_log}, model {want_log}")
    env.check(overflow == len(want_log) - len(got_log),
              f"ELOG_OVERFLOW {overflow} with {len(want_log)} entries for a log of "
              f"{LOG_ENTRIES}")
    await run.check_state()
    env.finish()


@cocotb.test()
async def host_stall_while_unit_frame_waits(dut):
    """A relay that becomes ready while a host frame is in progress. With
    stalls of 40 core cycles, each shorter than the stall limit, the host
    frame is cut once the relay has waited 224 cycles for it; with one
    stall of 2,000 cycles it is cut once the relay has waited 64 cycles of
    the stall. Each cut counts RX_ABORT on port 10, the relay leaves that
    much later than an unhindered one, and the host's next frame passes."""
    cfg = sync_config(masters=0x0F, ports=0x0F)
    env, run = await bring_up_sync(dut, seed=115, budget=40_000, cfg=cfg)
    await run.enable()
    relay_ports = (0, 2, 3)
    recs = []

    async def relay_of(icycle, before=None):
        frame = pcf(1, ptype=sm.CS, icycle=icycle)
        rec = env.send(1, frame.data(), model=False)
        recs.append((rec, frame))
        task = cocotb.start_soon(before()) if before else None
        await Timer(5_000, "ns")
        beats = await task if task else None
        starts = {}
        for p in relay_ports:
            mine = [t for t, x, _ in pcf_wire(env, p) if x.icycle == icycle]
            env.check(len(mine) == 1, f"cycle {icycle}: {len(mine)} relays on port {p}")
            if mine:
                starts[p] = mine[0] - rec["t_sof"]
        return starts, beats

    # unhindered
    base, _ = await relay_of(1)
    env.log.info("relay latency without the host: %s", base)

    # stalls of 40 cycles from before the relay is ready until after it
    cycle = CORE_PS / 1000
    short = frames.build(station(0x1E2), station(0x1E3), length=200)

    async def gapped():
        await Timer(400, "ns")
        return await host_beats(env, short, tuser=directed(9), idle_before=lambda i: 40)
    lat, beats = await relay_of(2, gapped)
    env.log.info("with 40-cycle stalls: relay latency %s, host frame from %.1f to %.1f after "
                 "the PCF", lat, env.cluster_ns(beats[0]) - recs[-1][0]["t_sof"],
                 env.cluster_ns(beats[-1]) - recs[-1][0]["t_sof"])
    for p, value in lat.items():
        wait = value - base[p]
        print(f"HOST WAIT port {p}: relay {wait:.1f} ns ({wait / cycle:.1f} core cycles) "
              f"later than unhindered", flush=True)
        env.check(224 * cycle - 8.0 - 3.0 <= wait <= (226 + 16) * cycle + 8.0,
                  f"port {p}: relay {wait:.1f} ns later than unhindered; the host frame must "
                  f"be cut once the relay has waited 224 cycles")
    aborts, _ = await env.read_counter(P["CEV_RX_ABORT"], HOST)
    env.check(aborts == 1, f"RX_ABORT[10] = {aborts} after a host frame with 40-cycle stalls, "
                           f"expected 1")

    # one long stall after two beats: the host frame is cut
    cut = frames.build(station(0x1E4), station(0x1E5), length=200)

    async def stalled():
        await Timer(300, "ns")
        return await host_beats(env, cut, tuser=directed(9),
                                idle_before=lambda i: 2_000 if i == 2 else 0)
    lat, beats = await relay_of(3, stalled)
    for p, value in lat.items():
        wait = value - base[p]
        print(f"HOST STALL port {p}: relay {wait:.1f} ns ({wait / cycle:.1f} core cycles) "
              f"later than unhindered", flush=True)
        env.check(64 * cycle - 8.0 - 3.0 <= wait <= (65 + 16) * cycle + 8.0,
                  f"port {p}: relay {wait:.1f} ns later than unhindered; the host frame must "
                  f"be cut after 64 cycles of its stall")
    aborts, _ = await env.read_counter(P["CEV_RX_ABORT"], HOST)
    env.check(aborts == 2, f"RX_ABORT[10] = {aborts} after a stall of 2,000 cycles, "
                           f"expected 2 with the cut before")
    after = frames.build(station(0x1E6), station(0x1E7), length=120)
    await host_beats(env, after, tuser=directed(9))
    await Timer(2_000, "ns")
    got = [s.data for s in env.seen[9]]
    env.check(got == [after], f"port 9 frames {[len(d) for d in got]} bytes, expected only "
                              f"the one after the cuts ({len(after)})")
    for p in range(8):
        stray = [s for s in env.seen[p] if s.data[12:14] != bytes.fromhex("88b6")]
        env.check(not stray, f"port {p}: frames other than relays {stray}")
    for rec, frame in recs:
        run.switch.receive(rec["t_sof"], 1, frame.data())
    run.model_to_now()
    await run.check_counters()
    env.finish()


# Rate correction

@cocotb.test()
async def rate_correction_follows_drifting_masters(dut):
    """Six masters from +30 to +100 ppm with RATE_EN. Every cycle the change
    of SYNC_RATE_ADJ must be the specification's rule applied to that
    cycle's step in SYNC_LAST_CORR, the switch's cluster time must advance
    at TB_RATE plus the adjustment and the steps, the precision must hold,
    and the rate of the last three cycles must lie within the masters'
    reading error of the model's."""
    cycles = int(os.environ.get("ALS_SYNC_RATE_CYCLES", "10"))
    icycle = int(os.environ.get("ALS_SYNC_RATE_ICYCLE", str(L)))
    # a loop gain of about one half
    shift = round(math.log2(icycle / 2.778) + 1)
    cfg = sync_config(masters=0x3F, ports=0x3F, int_min=3, sync_min=3, rate_en=True,
                      rate_shift=shift, icycle_len=icycle)
    env, run = await bring_up_sync(dut, seed=116, budget=int((cycles + 6) * icycle / 2.778) +
                                   20_000, cfg=cfg)
    ppm = [30, 50, 60, 70, 90, 100]
    for i in range(6):
        run.add_master(i, i, ppm=ppm[i])
    await run.enable()
    run.start_stable()
    run.start()
    await run.run_cycles(2)
    await run.check_state("integrated: ")
    acc = run.acc
    adj = sm.s32(await acc.read(sm.reg("RATE_ADJ")))
    model_adj = run.switch.tb.adj
    env.log.info("after integration: SYNC_RATE_ADJ %d, model %d", adj, model_adj)
    samples = []                          # (local ns, cluster ns, adjustment in force)
    history = []                          # (cycle, step q8, adj, model step, model adj)
    spreads = []
    ppm_of = lambda a: a / cfg.tb_rate * 1e6  # noqa: E731
    for k in range(cycles):
        # after this cycle's compression point and the rate update
        now = env.cluster_ns()
        after = D + AW / 2 + 1_000
        n = int((run.switch.tb.cluster(now) - after) // icycle) + 1
        target = n * icycle + after
        await wait_ns(run.switch.tb.real(target) - now)
        step = sm.s32(await acc.read(sm.reg("LAST_CORR")))
        new = sm.s32(await acc.read(sm.reg("RATE_ADJ")))
        want = sm.rate_after(adj, step, cfg)
        env.check(new == want, f"cycle {k}: SYNC_RATE_ADJ {new}, expected {want} from "
                               f"{adj} and the step {step} in SYNC_LAST_CORR")
        adj = new
        run.model_to_now()
        model_step = run.switch.corrections[-1][1] if run.switch.corrections else None
        model_adj = run.switch.tb.adj
        history.append((k, step, adj, model_step, model_adj))
        # near the cycle's end: precision and the clock's advance
        now = env.cluster_ns()
        target = run.switch.tb.real((n + 1) * icycle - 500)
        await wait_ns(target - now)
        t, cluster = await acc.cluster_sample()
        samples.append((t, cluster, adj, step))
        spread = run.bench.spread(t, cluster)
        synced = [a.id for a, _ in run.pairs if a.state in (sm.TENTATIVE, sm.STABLE)]
        env.check(len(synced) == len(run.pairs), f"cycle {k}: only masters {synced} "
                                                 f"synchronized")
        spreads.append(spread)
        print(f"RATE cycle {k}: step {step / 256:+.3f} ns (model "
              f"{(model_step or 0) / 256:+.3f}), SYNC_RATE_ADJ {adj} = {ppm_of(adj):.2f} ppm "
              f"(model {ppm_of(model_adj):.2f}), precision {spread:.2f} ns", flush=True)

    # the clock's advance over the run: local time, the steps and the rate
    if len(samples) > 2:
        t1, c1, _, _ = samples[0]
        t2, c2, _, _ = samples[-1]
        # each interval runs at the old rate until its compression point
        before = (D + AW / 2 + 500) / icycle
        predicted = 0.0
        for (ta, _, a, _), (tb_, _, b, s) in zip(samples, samples[1:]):
            span = tb_ - ta
            predicted += span * (1 + (before * a + (1 - before) * b) / cfg.tb_rate) + s / 256
        error = (c2 - c1) - predicted
        plain = (c2 - c1) - sum(s / 256 for _, _, _, s in samples[1:]) - (t2 - t1)
        env.log.info("cluster time advanced %.1f ns over %.1f ns of local time: %.1f ns from "
                     "the rate, %.2f ns off the prediction", c2 - c1, t2 - t1, plain, error)
        env.check(abs(error) <= 2.5, f"cluster time {error:+.2f} ns off TB_RATE plus "
                                     f"SYNC_RATE_ADJ and the steps over {len(samples) - 1} "
                                     f"cycles")
    worst = max(spreads) if spreads else None
    limit = precision_limit(icycle)
    print(f"PRECISION with rate correction, L = {icycle} ns, worst over {cycles} cycles: "
          f"{worst if worst is None else round(worst, 2)} ns, limit {limit:.1f} ns", flush=True)
    env.check(worst is not None and worst <= limit,
              f"precision {worst} ns with rate correction, limit {limit:.1f} ns")
    # The model's transparent clocks are exact, the switch's only to a port
    # cycle, and relays at 1G were seen up to 1.3 ns off. A reading error of
    # up to 2 ns in the median moves the rate by up to 2 ns / L through the
    # loop, which bounds how far the switch's rate may lie from the model's.
    if len(history) >= 3:
        got = sum(h[2] for h in history[-3:]) / 3
        want = sum(h[4] for h in history[-3:]) / 3
        tolerance = RATE_READING_ERROR_NS / icycle * 1e6
        print(f"RATE mean of the last three cycles {ppm_of(got):.2f} ppm, model "
              f"{ppm_of(want):.2f} ppm, tolerance {tolerance:.1f} ppm", flush=True)
        env.check(abs(ppm_of(got - want)) <= tolerance,
                  f"rate {ppm_of(got):.2f} ppm over the last three cycles, model "
                  f"{ppm_of(want):.2f} ppm, tolerance {tolerance:.1f} ppm")
    await run.check_state("after the rate run: ")
    await run.quiet()
    await run.check_counters(names=("SYNC_STATE", "SYNC_CLIQUE", "SYNC_WINDOW", "SYNC_REJECT"))
    env.finish()


# Protocol model cases

@cocotb.test()
async def sync_ack_while_listening(dut):
    """An acknowledge of someone else's coldstart reaches the switch just
    after it sent its own coldstart; it is relayed and changes nothing."""
    cfg = sync_config(masters=0x0F, ports=0x0F, cs_en=True, listen=1, own=5)
    env, run = await bring_up_sync(dut, seed=110, budget=budget(5), cfg=cfg)
    await run.enable()
    ok = await run.wait_state(sm.CS_SENT, cycles=3)
    env.check(ok, "the switch never sent its own coldstart frame")
    run.model_to_now()
    await Timer(1_000, "ns")
    c = pcf(1, ptype=sm.CA, icycle=7)
    rec = env.send(1, c.data(), model=False)
    await Timer(3_000, "ns")
    run.model_to_now()
    run.switch.receive(rec["t_sof"], 1, c.data())
    run.model_to_now()
    env.log.info("model: %s, filter results %s, states %s", dict(run.switch.counters),
                 run.switch.results, run.switch.states)
    status = await run.acc.status()
    env.check(status & 7 == sm.CS_SENT, f"state {sm.STATE_NAMES.get(status & 7)} after an "
                                        f"acknowledge in coldstart sent, expected unchanged")
    own = [x for _, x, _ in pcf_wire(env, 0) if x.ptype == sm.CS]
    env.check(len(own) == 1 and own[0].sender == 5 and own[0].icycle == 0 and
              own[0].membership == 1 << 5, f"own coldstart frames on port 0: {own}")
    relayed = [x for p in (0, 2, 3) for _, x, _ in pcf_wire(env, p) if x.ptype == sm.CA]
    env.check(len(relayed) == 3, f"{len(relayed)} relays of the acknowledge, expected 3")
    await run.check_counters(names=("SYNC_STATE", "SYNC_ACCEPT", "SYNC_REJECT"))
    env.finish()


@cocotb.test()
async def sync_coldstart_after_ack(dut):
    """A switch that has acknowledged a coldstart keeps it when a later one
    comes, acknowledges on the first time line, and once tentative follows a
    newer coldstart."""
    cfg = sync_config(masters=0x0F, ports=0x0F, cs_en=True, listen=20)
    env, run = await bring_up_sync(dut, seed=111, budget=budget(6), cfg=cfg)
    await run.enable()
    t = env.cluster_ns()
    await Timer(int(((int(t // L) + 1) * L + 100 - t) * 1000), "ps")
    first = env.send(1, pcf(1, ptype=sm.CS).data(), model=False)
    await Timer(3_000, "ns")
    second = env.send(2, pcf(2, ptype=sm.CS).data(), model=False)
    await Timer(int((L + 2_000) * 1000), "ps")
    run.model_to_now()
    for rec, port, s in ((first, 1, 1), (second, 2, 2)):
        run.switch.receive(rec["t_sof"], port, pcf(s, ptype=sm.CS).data())
    run.model_to_now()
    status = await run.acc.status()
    env.check(status & 7 == sm.TENTATIVE, f"state {sm.STATE_NAMES.get(status & 7)} a cycle "
                                          f"after the acknowledge, expected tentative")
    acks = [(t, x) for t, x, _ in pcf_wire(env, 3) if x.ptype == sm.CA]
    env.check(len(acks) == 1, f"{len(acks)} acknowledge frames on port 3, expected 1")
    if acks:
        t_out, x = acks[0]
        perm = t_out + D - x.tc_ns()
        want = first["t_sof"] + L + D
        env.log.info("acknowledge of cycle %d permanent at %.1f; first time line %.1f, second "
                     "%.1f", x.icycle, perm, want, second["t_sof"] + L + D)
        env.check(x.icycle == 1 and abs(perm - want) <= AW / 2,
                  f"acknowledge {x} permanent at {perm:.1f}, first coldstart's time line puts "
                  f"it at {want:.1f}")
    # tentative: a newer coldstart is followed
    newer = env.send(3, pcf(3, ptype=sm.CS).data(), model=False)
    await Timer(3_000, "ns")
    run.model_to_now()
    run.switch.receive(newer["t_sof"], 3, pcf(3, ptype=sm.CS).data())
    run.model_to_now()
    await run.check_state("after a newer coldstart: ")
    await run.check_counters(names=("SYNC_STATE", "SYNC_ACCEPT", "SYNC_REJECT"))
    env.finish()


@cocotb.test()
async def sync_coldstart_while_synchronized(dut):
    """A stable switch relays coldstart and acknowledge frames and drops
    them."""
    cfg = sync_config(masters=0x1F, ports=0x1F)
    env, run = await bring_up_sync(dut, seed=112, budget=budget(7), cfg=cfg)
    for i in range(4):
        run.add_master(i, i)
    await run.enable()
    run.start_stable()
    run.start()
    await run.run_cycles(2)
    await run.check_state("integrated: ")
    for ptype in (sm.CS, sm.CA):
        frame = pcf(4, ptype=ptype, icycle=0 if ptype == sm.CS else 1)
        rec = env.send(4, frame.data(), model=False)
        await Timer(int(L * 1000), "ps")
        run.model_to_now()
        run.switch.receive(rec["t_sof"], 4, frame.data())
    await run.run_cycles(1)
    await run.check_state("after coldstart and acknowledge: ")
    for p in range(4):
        kinds = sorted(x.ptype for _, x, _ in pcf_wire(env, p) if x.sender == 4)
        env.check(kinds == [sm.CS, sm.CA], f"port {p}: relays of sender 4 {kinds}")
    await run.quiet()
    await run.check_counters(names=("SYNC_STATE", "SYNC_CLIQUE", "SYNC_REJECT"))
    env.finish()


@cocotb.test()
async def sync_switch_timing_fault(dut):
    """A PCF whose permanence point has passed before its relay could start
    is not forwarded (RELAY_LATE) but is kept; one with time to spare is."""
    cfg = sync_config(masters=0x0F, ports=0x0F)
    env, run = await bring_up_sync(dut, seed=113, budget=30_000, cfg=cfg)
    await run.enable()
    late = pcf(1, ptype=sm.CS, tc=(D - 100) << 16)
    # the fine PCF's relay has about 90 ns in hand at the relay lead in the
    # model, whose latency is an estimate
    fine = pcf(2, ptype=sm.CS, tc=0)
    for port, frame in ((1, late), (2, fine)):
        rec = env.send(port, frame.data(), model=False)
        await Timer(3_000, "ns")
        run.model_to_now()
        run.switch.receive(rec["t_sof"], port, frame.data())
    run.model_to_now()
    for p in (0, 3):
        senders = sorted(x.sender for _, x, _ in pcf_wire(env, p))
        env.check(senders == [2], f"port {p}: relays from senders {senders}, expected [2]")
    await run.check_counters(names=("SYNC_REJECT", "SYNC_ACCEPT"))
    await run.check_log(codes=("PCF_REJECT",))
    env.finish()


# CORR_EN, RESTART and the integration cycle

def compressed_on_ports(env, run, ports):
    """(port, cycle, membership) of every compressed frame seen on ports."""
    return sorted((p, x.icycle, x.membership) for p in ports for _, x, _ in pcf_wire(env, p)
                  if x.sender == run.cfg.own and x.ptype == sm.INT)


def compressed_of_model(run, ports, until):
    """The same from the model, for the frames it had sent by until."""
    return sorted((p, s.pcf.icycle, s.pcf.membership) for s in run.switch.sent
                  if s.kind == "compressed" and s.t_in < until for p in ports
                  if (s.ports >> p) & 1)


@cocotb.test()
async def integration_without_corr_en_while_tt_enabled(dut):
    """A write of RESTART while EN is clear changes nothing. With CORR_EN
    clear and TT enabled the switch integrates on four stable masters,
    runs its cycles and compressed frames on their time line, and neither
    loads nor steps its clock: the cluster time stays, no load is refused
    and SYNC_LAST_CORR stays zero. The compressed frames, states and
    counters are compared with the model."""
    cycles = 5
    cfg = sync_config(masters=0xF, ports=0x0F, corr_en=False, tt_en=True)
    env, run = await bring_up_sync(dut, seed=116, budget=budget(cycles + 4), cfg=cfg)
    for i in range(4):
        run.add_master(i, i)

    # RESTART alone while disabled
    await env.write("REG_IRQ_STATUS", 0xFFFFFFFF)
    await run.acc.write(sm.reg("CTRL"), 1 << P["SYNC_CTRL_RESTART_BIT"])
    run.model_to_now()
    run.switch.restart(env.cluster_ns())
    status = await run.acc.status()
    irq = await env.read("REG_IRQ_STATUS")
    env.check(status & 7 == sm.DISABLED and not irq & irq_sync_bit(),
              f"after RESTART with EN clear: state {status & 7}, IRQ_STATUS {irq:#x}; "
              f"expected disabled and no SYNC_STATE")
    count = await run.acc.counter("SYNC_STATE", sm.LISTEN)
    env.check(count == 0, f"SYNC_STATE[listening] = {count} after RESTART with EN clear")

    await env.enable_tt(True)
    await run.enable()
    run.start_stable()
    run.start()
    await run.run_cycles(cycles)
    await run.check_state("without CORR_EN: ")
    t, cluster = await run.acc.cluster_sample()
    env.check(abs(cluster - t) <= 1.0, f"cluster time {cluster:.0f} ns at {t:.1f} ns: the "
                                       f"unit moved it without CORR_EN")
    corr = sm.s32(await run.acc.read(sm.reg("LAST_CORR")))
    env.check(corr == 0, f"SYNC_LAST_CORR {corr} without CORR_EN")
    run.model_to_now()
    env.check(abs(run.switch.tb.unit_ahead + 300.0) < 20.0,
              f"model: the unit's time line {run.switch.tb.unit_ahead:.1f} ns from the cluster "
              f"time, expected the masters' 300 ns")
    for a, b in run.pairs:
        env.check(a.state == b.state == sm.STABLE,
                  f"master {a.id}: {sm.STATE_NAMES[a.state]}, model {sm.STATE_NAMES[b.state]}")
    want = compressed_of_model(run, range(4), run.now() - 2_000)
    got = [c for c in compressed_on_ports(env, run, range(4))
           if c[1] <= max((w[1] for w in want), default=-1)]
    env.check(got == want, f"compressed frames (port, cycle, members) {got}, model {want}")
    env.check(len(want) >= 4 * (cycles - 2), f"model sent only {len(want)} compressed frames")
    await run.quiet()
    await run.check_counters()
    await run.check_log(codes=("PCF_REJECT", "SYNC_WINDOW", "SYNC_CLIQUE", "CORR_REFUSED"))
    env.finish()


@cocotb.test()
async def integration_cycle_members_in_compressed_frame(dut):
    """Five masters that keep their own time lines, with permanence points
    at -300, +40, +90, +205 and +130 ns from a common line. The candidate
    opened by the first has its window up to +100 ns and closes 24 core
    cycles later, so the switch integrates on the first three: the
    compressed frame of that cycle carries exactly their membership. The
    frame at +130, between the window's end and the close, is neither a
    member nor counted, and the one at +205, after the close but within
    AW/2 of the median (+40), is out of schedule on the next cycle's line.
    Every compressed frame's membership, on every master port, and the
    counters are compared with the model."""
    cycles = 4
    cfg = sync_config(masters=0x1F, ports=0x1F)
    env, run = await bring_up_sync(dut, seed=117, budget=budget(cycles + 4), cfg=cfg)
    late = (-300.0, 40.0, 90.0, 205.0, 130.0)
    for i in range(5):
        run.add_master(i, i)
    await run.enable()
    run.start_stable()
    t = env.cluster_ns()
    for (a, b), shift in zip(run.pairs, late):
        for m in (a, b):
            m.go_rogue(t, -shift)
    run.start()
    await run.run_cycles(cycles)
    await run.check_state("after integration: ")
    run.model_to_now()
    first = [s.pcf for s in run.switch.sent if s.kind == "compressed"][:1]
    env.check(first and first[0].membership == 0x7,
              f"model: the first compressed frame is {first}, expected members 0x7")
    want = compressed_of_model(run, range(5), run.now() - 2_000)
    got = [c for c in compressed_on_ports(env, run, range(5))
           if c[1] <= max((w[1] for w in want), default=-1)]
    env.check(got == want, f"compressed frames (port, cycle, members) {got}, model {want}")
    await run.quiet()
    await run.check_counters()
    await run.check_log()
    env.finish()


@cocotb.test()
async def pcfs_permanent_as_a_load_starts(dut):
    """A listening switch takes the time line of an acknowledge the moment
    it becomes permanent. Seven integration frames of the same cycle become
    permanent 3 to 21 ns after it, while that load starts, and every one of
    them must still be judged after it: in schedule on the new line, shown
    in SYNC_SEEN and in the compressed frame of that cycle."""
    cfg = sync_config(masters=0xFF, ports=0xFF)
    env, run = await bring_up_sync(dut, seed=118, budget=budget(4), cfg=cfg)
    await run.enable()
    edges = {}
    for port in range(8):
        await RisingEdge(env.sig(f"gmii{port}_rx_clk"))
        edges[port] = get_sim_time("ps")
    await Timer(1_000, "ns")
    cycle = 7
    period = port_period_ps(0)
    sent = []
    base_ps = get_sim_time("ps")
    for k in range(8):
        # each frame's wait for the first edge of its port goes into its
        # transparent clock, so its permanence point is its queue time + D
        now_ps = get_sim_time("ps")
        start_ps = edges[k] + ((now_ps - edges[k]) // period + 1) * period
        wait = int(round((start_ps - now_ps) / 1000.0 * 65536))
        frame = pcf(k, ptype=sm.CA if k == 0 else sm.INT, icycle=cycle, tc=wait)
        sent.append((env.send(k, frame.data(), model=False), frame, start_ps))
        await Timer(3_000, "ps")
    await Timer(3 * D, "ns")
    perms = []
    for rec, frame, start_ps in sent:
        env.check(abs(env.sim_ps(rec["t_sof"]) - start_ps) < 1.0,
                  f"port {rec['port']}: frame started at {env.sim_ps(rec['t_sof']):.0f} ps, "
                  f"{start_ps} ps expected; its permanence point is not where the test put it")
        perms.append(rec["t_sof"] + D - frame.tc / 65536.0)
    steps = [b - a for a, b in zip(perms, perms[1:])]
    env.log.info("permanence points %.1f ns after the first edge wait, steps %s",
                 perms[0] - env.cluster_ns(base_ps), [round(s, 2) for s in steps])
    for rec, frame, _ in sent:
        run.switch.receive(rec["t_sof"], rec["port"], frame.data())
    run.model_to_now()
    await Timer(L // 2, "ns")
    seen = await run.acc.read(sm.reg("SEEN"))
    run.model_to_now()
    env.check(seen == run.switch.seen_reg == 0xFE,
              f"SYNC_SEEN {seen:#x}, model {run.switch.seen_reg:#x}, expected the seven "
              f"integration senders 0xfe")
    want = compressed_of_model(run, range(8), run.now() - 1_000)
    got = compressed_on_ports(env, run, range(8))
    env.check(got == want and want, f"compressed frames (port, cycle, members) {got}, model "
                                    f"{want}")
    await run.check_state("after the load: ")
    await run.quiet()
    await run.check_counters()
    await run.check_log()
    env.finish()


@cocotb.test()
async def acknowledge_without_corr_en_then_silence(dut):
    """With CORR_EN clear a listening switch takes the time line of an
    acknowledge without moving its cluster time, and no integration frame
    follows. The close of the acknowledge's own cycle counts nothing, so
    the switch returns to listening after SYNC_TIMERS.TENTATIVE further
    closes. The times of its states are compared with the model's within
    the polling interval."""
    cycles = 6
    poll = 500
    cfg = sync_config(masters=0xF, ports=0x0F, corr_en=False)
    env, run = await bring_up_sync(dut, seed=119, budget=budget(cycles + 3), cfg=cfg)
    await run.enable()
    await Timer(2_000, "ns")
    frame = pcf(0, ptype=sm.CA, icycle=5)
    rec = env.send(0, frame.data(), model=False)
    states = [(env.cluster_ns(), sm.LISTEN)]
    end = env.cluster_ns() + cycles * L
    while env.cluster_ns() < end:
        await Timer(poll, "ns")
        state = await run.acc.state()
        if state != states[-1][1]:
            states.append((env.cluster_ns(), state))
    run.switch.receive(rec["t_sof"], 0, frame.data())
    run.model_to_now()
    want = [(t, s) for t, s in run.switch.states if s != sm.DISABLED]
    names = [sm.STATE_NAMES[s] for _, s in states]
    env.log.info("states %s, model %s", [(round(t), sm.STATE_NAMES[s]) for t, s in states],
                 [(round(t), sm.STATE_NAMES[s]) for t, s in want])
    env.check([s for _, s in states] == [s for _, s in want],
              f"states {names}, model {[sm.STATE_NAMES[s] for _, s in want]}")
    for (t_got, s), (t_want, _) in list(zip(states, want))[1:]:
        env.check(t_want <= t_got <= t_want + poll + 500,
                  f"{sm.STATE_NAMES[s]} seen at {t_got:.0f} ns, model at {t_want:.0f} ns")
    t, cluster = await run.acc.cluster_sample()
    env.check(abs(cluster - t) <= 1.0, f"cluster time {cluster:.0f} ns at {t:.1f} ns: the "
                                       f"unit moved it without CORR_EN")
    corr = sm.s32(await run.acc.read(sm.reg("LAST_CORR")))
    env.check(corr == 0, f"SYNC_LAST_CORR {corr} without CORR_EN")
    await run.quiet()
    await run.check_counters()
    await run.check_log(codes=("PCF_REJECT", "SYNC_WINDOW", "SYNC_CLIQUE", "CORR_REFUSED"))
    env.finish()


# Tentative after the switch's own coldstart

ACK_L, ACK_D = 12_000, 2_000


async def own_coldstart_round(dut, seed, tentative, int_senders, cycles):
    """The switch (CS_EN, LISTEN 2, STABLE 2) sends its coldstart in cycle 0,
    three masters on ports 0 to 2 acknowledge it in cycle 1 with their
    permanence points 20 ns after L + D, and int_senders send integration
    frames at the same point from cycle 2 on. The states polled every
    500 ns with the cycle number they were seen in are compared with the
    model's, and returned with the model's."""
    cfg = sync_config(masters=0x7, ports=0x07, cs_en=True, listen=2, tentative=tentative,
                      stable=2, icycle_len=ACK_L, max_delay=ACK_D)
    per_cycle = int(ACK_L / 2.778) + 1
    env, run = await bring_up_sync(dut, seed=seed, budget=(cycles + 6) * per_cycle + 20_000,
                                   cfg=cfg)
    await run.enable()
    model = run.switch
    # the model's states with its cycle number as each is entered, since a
    # later coldstart moves its time line
    want = [(model.tb.cycle, model.state)]
    model_goto = model.goto

    def goto(t, state):
        if state != model.state:
            want.append((model.tb.cycle, state))
        model_goto(t, state)
    model.goto = goto
    ok = await run.wait_state(sm.CS_SENT, cycles=5)
    env.check(ok, "the switch never sent its own coldstart frame")
    run.model_to_now()
    t, cluster = await run.acc.cluster_sample()
    run.model_to_now()
    env.log.info("cluster time %.1f ns at %.1f, model %.1f", cluster, t, model.tb.cluster(t))
    env.check(abs(cluster - model.tb.cluster(t)) <= AW / 4,
              f"cluster time {cluster:.1f} ns after the coldstart, model "
              f"{model.tb.cluster(t):.1f}")

    # states polled with the cycle they are seen in
    seen = []

    async def poll():
        last = None
        while True:
            status = await run.acc.status()
            cycle = await env.read("REG_ICYCLE_NUM")
            if status & 7 != last:
                last = status & 7
                seen.append((cycle, last))
            await Timer(500, "ns")
    poller = cocotb.start_soon(poll())

    # each frame goes to the model as soon as its start is known, before
    # the model runs past its capture
    for n in range(1, cycles):
        ptype, senders = (sm.CA, (0, 1, 2)) if n == 1 else (sm.INT, int_senders)
        target = model.tb.real(n * ACK_L + 20.0)
        await wait_ns(target - env.cluster_ns() - 30.0)
        recs = [(s, pcf(s, ptype=ptype, icycle=n), None) for s in senders]
        recs = [(s, frame, env.send(s, frame.data(), model=False)) for s, frame, _ in recs]
        while not all("t_sof" in rec for _, _, rec in recs):
            await Timer(50, "ns")
        for s, frame, rec in recs:
            model.receive(rec["t_sof"], s, frame.data())
        env.log.info("cycle %d: %s from %s started %s ns from the target", n,
                     "acknowledges" if n == 1 else "integration frames", senders,
                     [round(rec["t_sof"] - target, 1) for _, _, rec in recs])
        await wait_ns(model.tb.real((n + 1) * ACK_L - 500.0) - env.cluster_ns())
        run.model_to_now()
    await Timer(1_000, "ns")
    poller.cancel()
    run.model_to_now()
    names = lambda states: [(c, sm.STATE_NAMES[s]) for c, s in states]  # noqa: E731
    env.log.info("states %s, model %s", names(seen), names(want))
    # the first poll may miss listening
    got = seen if seen[0][1] == sm.LISTEN else [(0, sm.LISTEN)] + seen
    env.check([s for _, s in got] == [s for _, s in want] and
              [c for c, _ in got[2:]] == [c for c, _ in want[2:]],
              f"states {names(got)}, model {names(want)}")
    return env, run, got


async def one_master_after_acknowledge(dut, seed, tentative):
    """TENTATIVE t and one master sending integration frames from cycle 2
    on: cycles 2 to 1 + t are bad, so the switch is listening in cycle
    1 + t, with no clique counted."""
    env, run, got = await own_coldstart_round(dut, seed, tentative, (0,), cycles=tentative + 3)
    states = [s for _, s in got]
    back = [c for c, s in got if s == sm.LISTEN][1:]
    env.check(states[:5] == [sm.LISTEN, sm.CS_SENT, sm.CS_WAIT, sm.TENTATIVE, sm.LISTEN]
              and back[:1] == [1 + tentative],
              f"TENTATIVE {tentative}: listening again in cycle {back[:1]}, expected "
              f"{1 + tentative}")
    await run.quiet()
    await run.check_counters()
    env.finish()


@cocotb.test()
async def tentative_two_counts_from_the_cycle_after_the_acknowledge(dut):
    await one_master_after_acknowledge(dut, 131, 2)


@cocotb.test()
async def tentative_four_counts_from_the_cycle_after_the_acknowledge(dut):
    await one_master_after_acknowledge(dut, 132, 4)


@cocotb.test()
async def tentative_one_keeps_the_acknowledge_cycle(dut):
    """TENTATIVE 1 and all three masters sending integration frames from
    cycle 2 on: the switch stays tentative through cycle 1 and becomes
    stable after STABLE good cycles, in cycle 3."""
    env, run, got = await own_coldstart_round(dut, 133, 1, (0, 1, 2), cycles=5)
    want = [sm.LISTEN, sm.CS_SENT, sm.CS_WAIT, sm.TENTATIVE, sm.STABLE]
    env.check([s for _, s in got] == want and got[3][0] == 1 and got[4][0] == 3,
              f"states {[(c, sm.STATE_NAMES[s]) for c, s in got]}, expected tentative in "
              f"cycle 1 and stable in cycle 3")
    await run.quiet()
    await run.check_counters()
    env.finish()
