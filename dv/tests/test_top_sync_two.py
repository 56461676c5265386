"""Two switches joined by their port 8 links: multi-hop synchronization with
one compression master and one relaying client, and TT clones regenerated
by the downstream switch when the upstream one sends none."""

import logging

import cocotb
from cocotb.triggers import Timer
from cocotbext.eth import XgmiiSink

from top_common import ICYCLE_NS, P, add_tt_flow, am, frames, load_schedule, station, tt_frame
from als_env import port_period_ps
import sync_model as sm
from sync_common import AW, CD, D, master_config
from sync_masters import MasterBench, SwitchEnv, SyncAccess

# A cycle long enough for the relaying switch, which needs
# 2*D + 3*AW/2 + CD = 3,800 ns below a quarter of the cycle
L2 = 16_000
LINK_PS = port_period_ps(8)


class LinkMonitor:
    """Frames on the wires between the switches, with their start times."""

    def __init__(self, dut):
        self.frames = {"a_to_b": [], "b_to_a": []}
        # The sink is clocked by the sending switch's transmit clock pin:
        # Verilator gives no edge callbacks on the testbench's copy of it.
        clocks = {"a_to_b": dut.a_xgmii8_tx_clk, "b_to_a": dut.b_xgmii8_tx_clk}
        for name in self.frames:
            sink = XgmiiSink(getattr(dut, f"{name}_data"), getattr(dut, f"{name}_ctrl"),
                             clocks[name])
            cocotb.start_soon(self._collect(name, sink))

    async def _collect(self, name, sink):
        while True:
            frame = await sink.recv()
            body = bytes(frame.data)[8:]
            ok = len(body) >= 4 and body[-4:] == frames.fcs(body[:-4])
            self.frames[name].append((frame.sim_time_start - LINK_PS, body[:-4], ok))

    def pcfs(self, name):
        return [(t, sm.Pcf.parse(d)) for t, d, ok in self.frames[name]
                if ok and len(d) == P["PCF_LEN"] and
                int.from_bytes(d[12:14], "big") == P["ETYPE_PCF_DEFAULT"]]


async def bring_up_two(dut, seed, budget, icycle):
    a = SwitchEnv(dut, "a_", seed=seed)
    b = SwitchEnv(dut, "b_", seed=seed + 1)
    tasks = [cocotb.start_soon(env.start(budget_cycles=budget)) for env in (a, b)]
    for task in tasks:
        await task
    for name in list(logging.root.manager.loggerDict):
        if name.startswith("cocotb.tb_two_switch."):
            logging.getLogger(name).setLevel(logging.WARNING)
    for env in (a, b):
        await env.configure(icycle_len=icycle)
    return a, b


def two_configs():
    base = dict(icycle_len=L2, max_delay=D, accept=AW, comp_delay=CD, en=True, corr_en=True,
                members=0x0F, ports=(1 << 0) | (1 << 1) | (1 << 8), int_min=2, sync_min=2)
    cfg_a = sm.SyncConfig()
    cfg_b = sm.SyncConfig()
    for cfg in (cfg_a, cfg_b):
        cfg.__dict__.update(base)
    cfg_a.cm, cfg_a.own = True, 0x10
    cfg_b.cm, cfg_b.own, cfg_b.cm_id, cfg_b.cm_ports = False, 0x11, 0x10, 1 << 8
    assert cfg_a.limits_ok() and cfg_b.limits_ok()
    assert 2 * D + 3 * AW / 2 + CD < L2 / 4
    return cfg_a, cfg_b


@cocotb.test()
async def multi_hop_relay_and_transparent_clock(dut):
    cycles = 6
    env_a, env_b = await bring_up_two(dut, seed=130, budget=(cycles + 4) * 5_800 + 40_000,
                                      icycle=L2)
    link = LinkMonitor(dut)
    cfg_a, cfg_b = two_configs()
    acc = {"a": SyncAccess(env_a), "b": SyncAccess(env_b)}
    # the masters' real time is switch a's local time
    bench_a = MasterBench(env_a)
    bench_b = MasterBench(env_b, clock=env_a)
    model = {"a": sm.SyncSwitch(_copy(cfg_a)), "b": sm.SyncSwitch(_copy(cfg_b))}
    model["b"].tb.off = (env_a.t0_ps - env_b.t0_ps) / 1000.0
    net = sm.Network(model)
    net.connect("a", 8, "b", 8)
    mc = master_config(cfg_a)
    pairs = []
    for i, (sw, port) in enumerate((("a", 0), ("a", 1), ("b", 0), ("b", 1))):
        x = sm.Master(i, mc, ppm=(-80, 30, 90, -50)[i])
        y = sm.Master(i, mc, ppm=(-80, 30, 90, -50)[i])
        (bench_a if sw == "a" else bench_b).add(x, port)
        net.add_master(y, sw, port)
        pairs.append((x, y))
    for name, cfg in (("a", cfg_a), ("b", cfg_b)):
        await acc[name].configure(cfg)
        net.run_until(env_a.cluster_ns())
        model[name].enable(env_a.cluster_ns())
    # masters already stable on switch a's cycles, 300 ns in
    t = env_a.cluster_ns()
    net.run_until(t)
    cycle = int(t // L2) + 1
    for x, y in pairs:
        for m in (x, y):
            m.t_on = t
            m.state = sm.STABLE
            m.states.append((t, sm.STABLE))
            m.set_cluster(cycle * L2 + 300, cycle * L2)
            m._realign(t)
    bench_a.start()
    bench_b.start()

    spreads = []
    for k in range(cycles):
        now = env_a.cluster_ns()
        target = (int((now + 1_000) // L2) + 1) * L2 - 600
        if target - now > 0.001:
            await Timer(int((target - now) * 1000), "ps")
        t_a, cl_a = await acc["a"].cluster_sample()
        t_b, cl_b = await acc["b"].cluster_sample()
        # switch b's sample in switch a's time
        t_b_real = env_a.cluster_ns(env_b.sim_ps(t_b))
        clocks = [m.cluster(t_a) for m, _ in pairs if m.state == sm.STABLE]
        clocks += [cl_a, cl_b - (t_b_real - t_a)]
        spread = max(clocks) - min(clocks)
        spreads.append(spread)
        print(f"PRECISION two switches cycle {k}: {spread:.2f} ns", flush=True)
    net.run_until(env_a.cluster_ns())

    # one 10G hop each way adds a port cycle of the link to the reading
    limit = 2 * 8.0 + 2 * 100e-6 * L2 + 1.0 + 2 * LINK_PS / 1000.0
    worst = max(spreads[2:]) if len(spreads) > 2 else None
    env_a.check(worst is not None and worst <= limit,
                f"precision over two switches {worst} ns, limit {limit:.1f} ns")
    for name, env in (("a", env_a), ("b", env_b)):
        status = await acc[name].status()
        want = model[name].state
        env.check(status & 7 == want, f"switch {name}: state {status & 7}, model {want}")
    seen = await acc["a"].read(sm.reg("SEEN"))
    env_a.check(seen & 0xFFFF == 0xF, f"switch a SYNC_SEEN {seen:#x}: the relayed masters "
                                      f"2 and 3 must be in schedule")
    status_b = await acc["b"].status()
    env_b.check((status_b >> 16) & 0xFFFF == 0xF | 0,
                f"switch b SYNC_STATUS.MEMBERS {(status_b >> 16):#x}, expected 0xF")

    # transparent clock of switch b: masters 2 and 3 towards a, measured
    # between b's receive pins and the link
    tol = (port_period_ps(0) + LINK_PS) / 1000.0 + 3.0
    checked = 0
    for ident, port, pcf, rec in bench_b.sent:
        if "t_sof" not in rec:
            continue
        rx_ps = env_b.sim_ps(rec["t_sof"])
        match = [(t, x) for t, x in link.pcfs("b_to_a") if x.sender == ident and
                 x.icycle == pcf.icycle and x.ptype == pcf.ptype]
        if not match:
            env_b.check(False, f"no relay of master {ident} cycle {pcf.icycle} on the link")
            continue
        t_link, x = match[0]
        residence = (x.tc - pcf.tc) / 65536.0
        actual = (t_link - rx_ps) / 1000.0
        env_b.check(abs(residence - actual) <= tol,
                    f"switch b relay of master {ident}: residence {residence:.1f} ns in the "
                    f"field, {actual:.1f} ns on the wires")
        checked += 1
    # the compressed frame from a, relayed by b to its masters
    for port in (0, 1):
        for s in env_b.seen[port]:
            if len(s.data) != P["PCF_LEN"]:
                continue
            out = sm.Pcf.parse(s.data)
            if out.sender != cfg_a.own:
                continue
            match = [(t, x) for t, x in link.pcfs("a_to_b")
                     if x.sender == out.sender and x.icycle == out.icycle]
            if not match:
                env_b.check(False, f"compressed frame {out} on b port {port} never on the link")
                continue
            t_link, x = match[0]
            residence = (out.tc - x.tc) / 65536.0
            actual = (s.start_ps - t_link) / 1000.0
            env_b.check(abs(residence - actual) <= tol,
                        f"switch b relay of the compressed frame to port {port}: residence "
                        f"{residence:.1f} ns in the field, {actual:.1f} ns on the wires")
            checked += 1
    env_a.log.info("%d transparent-clock readings checked", checked)
    env_a.check(checked >= 8, f"only {checked} relays to check the transparent clock on")
    for x, y in pairs:
        env_a.check(x.state == sm.STABLE, f"master {x.id} ends {sm.STATE_NAMES[x.state]}, "
                                          f"model {sm.STATE_NAMES[y.state]}")
    for name, env in (("a", env_a), ("b", env_b)):
        got = await acc[name].counters(("SYNC_STATE", "SYNC_CLIQUE", "SYNC_REJECT"))
        want = {k: v for k, v in model[name].counters.items()
                if k[0] in ("SYNC_STATE", "SYNC_CLIQUE", "SYNC_REJECT")}
        env.check(got == want, f"switch {name} counters {got}, model {want}")
    bench_a.stop()
    bench_b.stop()
    env_a.finish()
    env_b.finish()


def _copy(cfg):
    out = sm.SyncConfig()
    out.__dict__.update(cfg.__dict__)
    out.sender_ports = list(cfg.sender_ports)
    return out


@cocotb.test()
async def lost_clone_is_regenerated(dut):
    """The upstream switch (a) sends its TT originals to b and no clones; b
    races a clone of each to its port 9 and holds the original for port 0."""
    env_a, env_b = await bring_up_two(dut, seed=71, budget=40_000, icycle=ICYCLE_NS)
    link = LinkMonitor(dut)
    flow = 90
    dst = station(0x190)
    await add_tt_flow(env_b, flow, dst, hold=1 << 0, race=1 << 9, lag=1, win=(0, 9_500))
    await load_schedule(env_b, [am.SchedEntry(0, flow, 0, 4_500)])
    await add_tt_flow(env_a, flow, dst, hold=1 << 8, race=0, win=(0, 9_500))
    await load_schedule(env_a, [am.SchedEntry(8, flow, 0, 7_500)])
    c = int(env_a.cluster_ns() // ICYCLE_NS) + 1
    for i in range(4):
        await env_a.wait_until((c + i) * ICYCLE_NS + 500)
        env_a.send(1, tt_frame(dst, 500 + i, (c + i) & 0xFF), model=False)
    await Timer(int(2.5 * ICYCLE_NS * 1000), "ps")
    hops = [(t, d) for t, d, ok in link.frames["a_to_b"] if ok and frames.parse(d).rtag]
    env_a.check(len(hops) == 4, f"switch a sent {len(hops)} originals to b, expected 4")
    for t_ps, data in hops:
        t = env_b.cluster_ns(t_ps)
        env_b.model.receive(8, data, t, t + am.wire_ns(8, len(data)) - 12 * 0.8)
    env_b.scoreboard(ports=[0, 9])
    clones = [s for s in env_b.seen[9] if frames.parse(s.data).kind == P["KIND_CLONE"]]
    env_b.check(len(clones) == 4, f"{len(clones)} regenerated clones on b port 9, expected 4")
    await env_b.check_counters([("CEV_FLOW_ACCEPT", flow), ("CEV_TT_MISS", 0)])
    env_a.finish()
    env_b.finish()
