"""Measurements of the requirements' targets: TT launch error under best-effort
load, race clone start latency, exactly-once in-order delivery through the
filter with release within one cycle, and the buffer calendar at line rate."""

import random

from top_common import (HOST, ICYCLE_NS, P, add_tt_flow, add_unicast, am, bring_up, cocotb,
                        cycle_now, frames, load_schedule, qtype, settle, station,
                        target_line, tt_frame, wait_cycle_offset)
from als_env import CORE_PS, NET_PORTS, port_period_ps

E = am.SchedEntry
LAUNCH_CYCLES = 10
# four flows race to both idle ports, so 32 clones on each
RACE_CYCLES = 8
# stored lengths of the shortest and longest race originals, 64 and 1,522
# bytes on the wire
MINIMUM = P["MIN_FRAME_STORED"]
LONGEST = 1518
# end of port 8's minimum original after port 0's, one pair each
RACE_SKEWS_NS = (-900, 0, 12, -40, 150, 900)


def be_load(env, port, count, length, load=0.9, dst_port=None):
    """Best-effort frames from `port` at `load` of line rate toward dst_port."""
    wire = length + 4 + 8 + 12
    extra = int(wire / load) - wire
    env.src[port].ifg = 12 + extra
    for i in range(count):
        env.send(port, frames.build(station(0x200 + dst_port), station(0x300 + port),
                                    payload=frames.filler(port * 1000 + i, 64), length=length))


def peer(port):
    """Load goes to a port of the same speed, so no egress is oversubscribed."""
    if port < 8:
        return (port + 1) % 8
    return 17 - port


def tt_pairs(env, port):
    """Seen TT frames of a port paired with the model's copies by content."""
    pairs = []
    expected = [c for c in env.model.out[port] if c.launch is not None]
    for s in env.seen[port]:
        for c in expected:
            if c.data == s.data:
                pairs.append((s, c))
                expected.remove(c)
                break
    return pairs


@cocotb.test()
async def tt_launch_error_under_load(dut):
    env = await bring_up(dut, seed=31, budget=40_000)
    for p in NET_PORTS:
        await add_unicast(env, station(0x200 + p), 1 << p)
    # one flow per launch, since a flow holds one frame per period
    launches = {0: (3_000, 8_000), 8: (3_500, 6_000, 8_500)}
    flows = {}
    sched = []
    for port, offsets in launches.items():
        for n, off in enumerate(offsets):
            flow = 50 + 4 * n + (port > 0)
            flows.setdefault(port, []).append(flow)
            await add_tt_flow(env, flow, station(0x100 + flow), hold=1 << port, win=(0, 9_500))
            sched.append(E(port, flow, 0, off))
    await load_schedule(env, sched)
    c = cycle_now(env) + 1
    await wait_cycle_offset(env, c, 0)
    # every network port sends to a port of its speed at 90% of line rate
    for p in NET_PORTS:
        if p < 8:
            be_load(env, p, 8, 400, dst_port=peer(p))
        else:
            be_load(env, p, 34, 1000, dst_port=peer(p))
    cycles = 3
    for i in range(cycles):
        await wait_cycle_offset(env, c + i, 500)
        for port, length in ((0, 100), (8, 200)):
            for n, flow in enumerate(flows[port]):
                env.send(HOST, tt_frame(station(0x100 + flow), i, (c + i) & 0xFF,
                                        length=length + 8 * n))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    for name, port, want in (("1G", 0, 2 * cycles), ("10G", 8, 3 * cycles)):
        errs = [s.start_ps - env.sim_ps(c.launch) for s, c in tt_pairs(env, port)]
        env.check(len(errs) == want, f"{len(errs)} TT launches seen on port {port}, "
                                     f"expected {want}")
        limit = f"{port_period_ps(port) / 1000:.1f} ns (one port cycle)"
        title = f"TT launch error, {name} port under 90% best-effort load"
        if errs:
            target_line(title, f"{max(abs(e) for e in errs) / 1000:.2f}", "ns", limit)
        else:
            target_line(title, None, "ns", limit, why="no TT launch reached the port")
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def tt_launch_error_every_port(dut):
    env = await bring_up(dut, seed=34, budget=120_000)
    rng = random.Random(34)
    for p in NET_PORTS:
        await add_unicast(env, station(0x200 + p), 1 << p)
    # three launches a cycle on every port, one flow each, close together at
    # a seeded offset and spacing so that the guard costs best effort one
    # short frame a cycle; the 90% load still runs over a little, and the
    # best-effort queue limits are raised so that it waits instead of being
    # refused
    plan = {}
    sched = []
    for port in NET_PORTS:
        slow = port < 8
        offset = rng.randrange(3_000, 5_000) if slow else rng.randrange(6_000, 8_000)
        for n in range(3):
            flow = 200 + 3 * port + n
            plan[flow] = (port, offset, (64, 100) if slow else (64, 400))
            await add_tt_flow(env, flow, station(0x100 + flow), hold=1 << port, win=(0, 9_500))
            sched.append(E(port, flow, 0, offset))
            offset += rng.randrange(1_500, 2_000) if slow else rng.randrange(500, 900)
    await load_schedule(env, sched)
    await env.configure(qlim={(p, qtype("BE")): 0x400 for p in NET_PORTS})
    # the backlog reaches about 1,000 cells, so the class quota is raised
    # to keep the test away from the buffer limit, where the model is not exact
    await env.write("REG_QUOTA_BASE", 0x600, index=P["CLASS_BE"])
    env.cfg.quota[P["CLASS_BE"]] = 0x600
    c = cycle_now(env) + 1
    await wait_cycle_offset(env, c, 0)
    for p in NET_PORTS:
        if p < 8:
            be_load(env, p, 92 * LAUNCH_CYCLES // 10, 100, dst_port=peer(p))
        else:
            be_load(env, p, 270 * LAUNCH_CYCLES // 10, 400, dst_port=peer(p))
    order = sorted(plan, key=lambda f: plan[f][1])
    for i in range(LAUNCH_CYCLES):
        await wait_cycle_offset(env, c + i, 200)
        for flow in order:
            low, high = plan[flow][2]
            env.send(HOST, tt_frame(station(0x100 + flow), i, (c + i) & 0xFF,
                                    length=rng.randrange(low, high + 1)))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    worst = {"1G": [], "10G": []}
    for port in NET_PORTS:
        errs = [s.start_ps - env.sim_ps(c.launch) for s, c in tt_pairs(env, port)]
        env.check(len(errs) >= 30, f"{len(errs)} TT launches seen on port {port}, "
                                   f"expected {3 * LAUNCH_CYCLES}")
        worst["1G" if port < 8 else "10G"] += [abs(e) for e in errs]
        env.log.info("port %d: %d launches, worst %.2f ns", port, len(errs),
                     max((abs(e) for e in errs), default=0) / 1000)
    for name, port in (("1G", 0), ("10G", 8)):
        limit = f"{port_period_ps(port) / 1000:.1f} ns (one port cycle)"
        title = (f"TT launch error, every {name} port under 90% best-effort load, "
                 f"{len(worst[name])} launches")
        if worst[name]:
            target_line(title, f"{max(worst[name]) / 1000:.2f}", "ns", limit)
        else:
            target_line(title, None, "ns", limit, why="no TT launch reached a port")
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def race_clone_latency(dut):
    env = await bring_up(dut, seed=32, budget=100_000)
    for p in NET_PORTS:
        await add_unicast(env, station(0x200 + p), 1 << p)
    # flows from ports 0, 1 and 2 race to ports 9 and 3 and wait for port 4;
    # the flow from port 8 only races
    sources = (0, 1, 2, 8)
    for i, src in enumerate(sources):
        await add_tt_flow(env, 60 + i, station(0x160 + i), hold=(1 << 4) if src < 8 else 0,
                          race=(1 << 9) | (1 << 3), win=(0, 9_500))
    await load_schedule(env, [E(4, 60 + i, 0, 4_500 + 2_000 * i) for i in range(3)])
    c = cycle_now(env) + 1
    await wait_cycle_offset(env, c, 0)
    for p in (5, 6, 7):
        be_load(env, p, 5 * RACE_CYCLES, 400, dst_port=peer(p))
    originals = []
    for rep in range(RACE_CYCLES):
        # lengths and starts chosen so that the four frames end together;
        # every other cycle, because the four clones take 17.6 us at 1G
        cycle = c + 2 * rep
        await wait_cycle_offset(env, cycle, 1_000)
        for i, src in enumerate(sources[:3]):
            originals.append(env.send(src, tt_frame(station(0x160 + i), rep, cycle & 0xFF,
                                                    length=200)))
        await wait_cycle_offset(env, cycle, 1_560)
        originals.append(env.send(8, tt_frame(station(0x163), rep, cycle & 0xFF,
                                              length=1500)))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    worst = None
    worst_by_port = {}
    for port in (9, 3):
        clones = 0
        free_ps = 0
        for s in env.seen[port]:
            rec = next((r for r in originals if r["data"][16:18] == s.data[16:18]
                        and r["data"][:6] == s.data[:6]), None)
            end_ps = s.start_ps + am.wire_ns(port, len(s.data)) * 1000
            if rec is None or "t_eof" not in rec:
                free_ps = end_ps
                continue
            # measured from the later of the original's last byte and the
            # end of the clone ahead of it on the same port
            ready_ps = max(env.sim_ps(rec["t_eof"]), free_ps)
            free_ps = end_ps
            cycles = (s.start_ps - ready_ps) / CORE_PS
            worst = cycles if worst is None else max(worst, cycles)
            worst_by_port[port] = max(worst_by_port.get(port, cycles), cycles)
            clones += 1
            env.check(cycles <= 64, f"race clone on port {port} started {cycles:.1f} core "
                                    f"cycles after it could")
        env.check(clones >= 30, f"{clones} race clones measured on port {port}, expected "
                                f"{4 * RACE_CYCLES}")
    env.check(worst is not None, "no race clone seen: latency not measured")
    for name, port in (("1G", 3), ("10G", 9)):
        title = f"race clone start after the original's last byte, idle {name} port"
        if worst_by_port.get(port) is None:
            target_line(title, None, "core cycles", "64 core cycles",
                        why=f"no race clone was seen on port {port}")
        else:
            target_line(title, f"{worst_by_port[port]:.1f}", "core cycles", "64 core cycles")
    await env.check_all_counters(env.loose_slack())
    env.finish()


async def host_loop_load(env, until_ns):
    """Minimum frames from the host to the switch's own address, keeping
    the host source full until until_ns."""
    sent = 0
    while env.cluster_ns() < until_ns:
        while env.src[HOST].count() < 8:
            env.send(HOST, frames.build(env.cfg.switch_mac, station(0x20A), length=MINIMUM,
                                        payload=frames.filler(60_000 + sent, 40)))
            sent += 1
        await env.wait_until(env.cluster_ns() + 100)
    return sent


def receive_ns(port, length):
    """Preamble to the last FCS byte of a frame on an ingress port."""
    return am.wire_ns(port, length, gap=0)


@cocotb.test()
async def race_clone_latency_at_minimum_frame_load(dut):
    env = await bring_up(dut, seed=36, budget=40_000)
    # ports 0 (1G) and 8 (10G) send originals that race to the idle ports 3
    # (1G) and 9 (10G); every other network port and the host send minimum
    # frames at line rate, so lookups and the buffer calendar run full
    partner = {1: 2, 2: 1, 4: 5, 5: 4, 6: 7, 7: 6, 3: 0, 9: 8}
    for p in set(partner.values()):
        await add_unicast(env, station(0x200 + p), 1 << p)
    sources = (0, 8)
    for i, src in enumerate(sources):
        await add_tt_flow(env, 80 + i, station(0x180 + i), hold=0, race=(1 << 3) | (1 << 9))

    # minimum originals in pairs, port 8's ending `skew` ns after port 0's,
    # then one longest original from port 8 and one from port 0, each
    # ending once port 3 has sent the clone ahead
    now = env.cluster_ns()
    start = now + 1_000
    plan = []
    for n, skew in enumerate(RACE_SKEWS_NS):
        end = start + 1_000 + n * 2_700
        plan.append((end, 0, MINIMUM))
        plan.append((end + skew, 8, MINIMUM))
    end = start + 1_000 + len(RACE_SKEWS_NS) * 2_700
    plan.append((end, 8, LONGEST))
    plan.append((end + am.wire_ns(3, LONGEST) + 600, 0, LONGEST))
    plan.sort(key=lambda item: item[0] - receive_ns(item[1], item[2]))
    load_end = max(item[0] for item in plan) + 500

    for p, dst in partner.items():
        count = -(-int(load_end - now) // int(am.wire_ns(p, MINIMUM)))
        for i in range(count):
            env.send(p, frames.build(station(0x200 + dst), station(0x300 + p), length=MINIMUM,
                                     payload=frames.filler(p * 1000 + i, 40)))
    host = cocotb.start_soon(host_loop_load(env, load_end))

    originals = []
    seq = {src: 0 for src in sources}
    for end, src, length in plan:
        await env.wait_until(end - receive_ns(src, length))
        i = sources.index(src)
        rec = env.send(src, tt_frame(station(0x180 + i), seq[src], cycle_now(env) & 0xFF,
                                     length=length))
        rec["length"] = length
        originals.append(rec)
        seq[src] += 1
    await host
    await env.idle_sources()
    await settle(env, ICYCLE_NS)
    env.scoreboard()

    worst = {}
    for port in (3, 9):
        clones = 0
        free_ps = 0
        for s in env.seen[port]:
            rec = next((r for r in originals if r["data"][16:18] == s.data[16:18]
                        and r["data"][:6] == s.data[:6]), None)
            end_ps = s.start_ps + am.wire_ns(port, len(s.data)) * 1000
            if rec is None or "t_eof" not in rec:
                free_ps = end_ps
                continue
            ready_ps = max(env.sim_ps(rec["t_eof"]), free_ps)
            idle = env.sim_ps(rec["t_eof"]) >= free_ps
            free_ps = end_ps
            cycles = (s.start_ps - ready_ps) / CORE_PS
            case = ("1G" if rec["port"] < 8 else "10G", rec["length"], "1G" if port < 8 else "10G")
            worst[case] = max(worst.get(case, cycles), cycles)
            clones += 1
            env.log.info("race clone: %s original of %d bytes from port %d, last byte at %.1f ns, "
                         "clone on port %d at %.1f ns, %s, %.1f core cycles", case[0],
                         rec["length"], rec["port"], rec["t_eof"], port,
                         env.cluster_ns(s.start_ps), "port idle" if idle else "after a clone",
                         cycles)
            env.check(cycles <= 64, f"race clone on port {port} of a {rec['length']}-byte "
                                    f"original from port {rec['port']} started {cycles:.1f} "
                                    f"core cycles after it could")
        env.check(clones == len(originals), f"{clones} race clones measured on port {port}, "
                                            f"expected {len(originals)}")
    for case in sorted(worst):
        env.log.info("worst race clone, %s ingress, %d bytes, %s egress: %.1f core cycles",
                     case[0], case[1], case[2], worst[case])
    for name in ("1G", "10G"):
        title = (f"race clone start after the original's last byte, idle {name} port, "
                 f"minimum-size and 1,518-byte originals from 1G and 10G ports under "
                 f"minimum-frame load")
        figures = [v for k, v in worst.items() if k[2] == name]
        if figures:
            target_line(title, f"{max(figures):.1f}", "core cycles", "64 core cycles")
        else:
            target_line(title, None, "core cycles", "64 core cycles",
                        why=f"no race clone was seen on a {name} port")
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def filter_exactly_once_in_order(dut):
    env = await bring_up(dut, seed=33, budget=40_000)
    es = (1 << 2) | (1 << 8)
    await env.configure(port_es=es, port_hold=es)
    await add_tt_flow(env, 70, station(0x170), hold=es, win=(0, 9_500))
    await load_schedule(env, [E(2, 70, 0, 6_000, release=True), E(2, 70, 0, 8_000),
                              E(8, 70, 0, 6_500, release=True), E(8, 70, 0, 8_500)])
    c = cycle_now(env) + 1
    sent = []
    for i in range(6):
        await wait_cycle_offset(env, c + i, 1_000)
        period = (c + i) & 0xFF
        seq = 65533 + i
        if i != 2:
            env.send(0, tt_frame(station(0x170), seq & 0xFFFF, period))
        if i != 4:
            env.send(9, tt_frame(station(0x170), seq & 0xFFFF, period, kind=P["KIND_CLONE"]))
        if i == 3:
            env.send(1, tt_frame(station(0x170), seq & 0xFFFF, period, kind=P["KIND_CLONE"]))
        sent.append(seq & 0xFFFF)
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    faults = 0
    for port in (2, 8):
        got = [int.from_bytes(s.data[16:18], "big") for s in env.seen[port]]
        env.check(got == sent, f"port {port} delivered {got}, expected {sent} once each in order")
        # a fault is a frame missing, repeated or out of place
        faults += abs(len(got) - len(sent)) + sum(1 for a, b in zip(got, sent) if a != b)
    target_line("filter delivery of every accepted frame exactly once and in order",
                faults, "faults", "0 faults")
    # in port cycles, since ports 2 and 8 have different cycles
    errors = [err / port_period_ps(c.port) for c, err in env.launches if c.release]
    title = "release delivery error"
    limit = "1 port cycle (8.0 ns 1G, 6.4 ns 10G)"
    if errors:
        target_line(title, f"{max(abs(e) for e in errors):.2f}", "port cycles", limit)
    else:
        target_line(title, None, "ns", limit, why="no released frame reached a port")
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def buffer_calendar_at_line_rate(dut):
    env = await bring_up(dut, seed=35, budget=40_000)
    minimum = P["MIN_FRAME_STORED"]
    for p in NET_PORTS:
        await add_unicast(env, station(0x200 + p), 1 << p)
    # each network port sends to a partner of its own speed, so every egress
    # carries exactly one port's line rate, and the host loops its frames
    # through the switch's own address. A 10G egress starts every frame in
    # lane 0, so it falls a few frames behind its partner and drains after.
    partner = {p: p ^ 1 for p in NET_PORTS}
    span_ns = 21_000
    counts = {}
    for p in NET_PORTS:
        counts[p] = -(-span_ns // int(am.wire_ns(p, minimum)))
        for i in range(counts[p]):
            env.send(p, frames.build(station(0x200 + partner[p]), station(0x200 + p),
                                     payload=frames.filler(p * 1000 + i, 40), length=minimum))
    start = env.cluster_ns()
    host_sent = 0
    while env.cluster_ns() < start + span_ns:
        while env.src[HOST].count() < 8:
            env.send(HOST, frames.build(env.cfg.switch_mac, station(0x20A), length=minimum,
                                        payload=frames.filler(50_000 + host_sent, 40)))
            host_sent += 1
        await env.wait_until(env.cluster_ns() + 100)
    await env.idle_sources()
    host_ns = env.cluster_ns() - start
    env.log.info("host sent %d minimum frames in %.0f ns, one every %.1f core cycles",
                 host_sent, host_ns, host_ns / host_sent / (CORE_PS / 1000))
    await settle(env, ICYCLE_NS)
    env.scoreboard()

    for p in NET_PORTS:
        env.check(len(env.seen[p]) == counts[partner[p]],
                  f"port {p} sent {len(env.seen[p])} frames, {counts[partner[p]]} came in "
                  f"for it on port {partner[p]}")
    env.check(len(env.seen[HOST]) == host_sent,
              f"the host port sent {len(env.seen[HOST])} frames, the host sent {host_sent}")
    for p in list(NET_PORTS) + [HOST]:
        want = host_sent if p == HOST else counts[p]
        modelled = env.model.counter("CEV_RX_OK", p)
        env.check(modelled == want, f"model RX_OK[{p}] = {modelled}, {want} frames sent")
    keys = [(code, p) for p in range(P["ALL_PORTS"])
            for code in ("CEV_RX_OK", "CEV_RX_ABORT", "CEV_RX_DROP", "CEV_TX_OK")]
    keys += [("CEV_RX_NOCELL", c) for c in range(4)]
    await env.check_counters(keys)

    # an empty buffer and no counter event lost
    env.model.run_until(env.cluster_ns())
    free = await env.read("REG_FREE_CELLS")
    pool = await env.read("REG_POOL_FREE")
    held = [await env.read("REG_CLASS_CELLS_BASE", index=c) for c in range(4)]
    lost = await env.read("REG_CNT_LOST")
    env.check(free == P["CELLS"] - P["ALL_PORTS"] and pool == P["QPOOL_ENTRIES"]
              and not any(held) and lost == 0,
              f"after the traffic: FREE_CELLS {free}, POOL_FREE {pool}, CLASS_CELLS {held}, "
              f"CNT_LOST {lost}")
    await env.check_all_counters(env.loose_slack())
    env.finish()
