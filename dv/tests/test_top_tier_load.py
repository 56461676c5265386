"""Top of the buffer latency tier under every port at line rate."""

from top_common import (HOST, P, add_tt_flow, add_unicast, am, bring_up, cocotb, cycle_now,
                        frames, qtype, settle, station, tt_frame)
from als_env import CORE_PS, GMII_PORTS, NET_PORTS, XGMII_PORTS

MINIMUM = P["MIN_FRAME_STORED"]
MAXIMUM = P["MAX_FRAME_STORED"]
# three words in the fewest byte times
DENSE = 65
PCF_ETYPE = P["ETYPE_PCF_DEFAULT"]
CORE_NS = CORE_PS / 1000

# 10G frames a port sends: minimum frames, 65-byte frames, which need
# nearly every write slot of the port, maximum frames, then minimum and
# maximum frames in turn
TEN_G_LENGTHS = (MINIMUM,) * 60 + (DENSE,) * 60 + (MAXIMUM,) * 4 + (MINIMUM, MAXIMUM) * 4
# Every 1G port sends the same lengths from the same start, so that their
# last writes come together. Its 65-byte TT frames take longer than the
# minimum copies it sends, so the bursts of last writes drift across the
# bursts of first reads. Frame 9, a PCF, is a maximum frame.
ONE_G_MAXIMUM_AT = 9
HOST_TT_BYTES = 24
# Every eighth host frame races to all eight 1G ports, the others go to no
# port. The model tells refused copies of one queue apart only when they
# commit at least 60 core cycles apart, and a host frame takes about 13.
HOST_RACE_EVERY = 8
HOST_RACE_FLOW = 120
HOST_LONE_FLOW = 121
# Frames each port sends at the end, all at once, into a flow without
# ports or with a bad FCS, so that chains are freed together
FREE_FRAMES = {"1G": 4, "10G": 48, "host": 96}
FREE_LENGTHS = (65, 129, 193, 257)


def neighbour(port):
    return (port + 1) % len(GMII_PORTS)


def one_g_lengths(span_ns):
    lengths = []
    total = 0
    while total < span_ns:
        if len(lengths) == ONE_G_MAXIMUM_AT:
            length = MAXIMUM
        else:
            length = DENSE if len(lengths) % 2 == 0 else MINIMUM
        lengths.append(length)
        total += am.wire_ns(0, length)
    return lengths


def tier_counts(env):
    """The arbiter checker's tier counts, or None where the simulator shows
    only the top's signals (Verilator)."""
    names = ("cycles", "busy", "top_asked", "top_granted", "blocked")
    try:
        count = env.dut.u_bufsys.u_bm.u_arbiter.u_tier_count
        return {name: int(getattr(count, name).value) for name in names}
    except (AttributeError, ValueError):
        return None


def log_tier(env, name, before, after):
    if before is None or after is None:
        env.log.info("%s: the tier counts are not visible on this simulator", name)
        return
    took = {key: after[key] - before[key] for key in before}
    env.log.info("%s: top of the tier asked in %d of %d cycles (%.2f), %d top grants, "
                 "a request in %d cycles, link_block in %d", name, took["top_asked"],
                 took["cycles"], took["top_asked"] / max(1, took["cycles"]),
                 took["top_granted"], took["busy"], took["blocked"])


def speed(port):
    return "1G" if port in GMII_PORTS else "10G" if port in XGMII_PORTS else "host"


@cocotb.test()
async def top_tier_at_port_line_rate(dut):
    """Every network port receives and sends at line rate while the host
    sends 24-byte TT frames back to back. The 10G ports send TT frames that
    race to each other and go to the host, the 1G ports TT frames to the
    host and PCFs to their neighbour, and the 1G ports send the host's
    race copies between the PCFs. Every received TT or PCF frame ends with
    a last write at the top of the tier and every race copy, host copies
    included, starts with a first read there."""
    env = await bring_up(dut, seed=95, budget=90_000)
    env.watch_buffer()

    tt_stations = set()
    for port in XGMII_PORTS:
        await add_tt_flow(env, 110 + port, station(0x110 + port), hold=0,
                          race=1 << (port ^ 1), host=True)
        tt_stations.add(frames.mac(station(0x110 + port)))
    for port in GMII_PORTS:
        await add_tt_flow(env, 100 + port, station(0x100 + port), hold=0, host=True)
        await add_unicast(env, station(0x1F0 + port), 1 << neighbour(port))
        tt_stations.add(frames.mac(station(0x100 + port)))
    await add_tt_flow(env, HOST_RACE_FLOW, station(0x120), hold=0,
                      race=(1 << len(GMII_PORTS)) - 1)
    await add_tt_flow(env, HOST_LONE_FLOW, station(0x121), hold=0)
    tt_stations.add(frames.mac(station(0x120)))
    for port in range(P["ALL_PORTS"]):
        await add_tt_flow(env, 130 + port, station(0x130 + port), hold=0)

    # Maximum frames keep two or three in each 10G queue, the 1G race
    # queues stay full of host copies, and a 1G PCF queue takes a maximum
    # PCF behind a minimum one
    qlim = {(port, qtype("RACE")): 0x180 for port in XGMII_PORTS}
    qlim.update({(port, qtype("RACE")): 4 for port in GMII_PORTS})
    qlim.update({(port, qtype("PCF")): 0x40 for port in GMII_PORTS})
    qlim[(HOST, qtype("RACE"))] = 0x100
    await env.configure(qlim=qlim)

    period = cycle_now(env) & 0xFF
    span_ns = int(sum(am.wire_ns(8, n) for n in TEN_G_LENGTHS))
    for port in XGMII_PORTS:
        for i, length in enumerate(TEN_G_LENGTHS):
            env.send(port, tt_frame(station(0x110 + port), i, period, length=length))
    one_g = one_g_lengths(span_ns)
    for port in GMII_PORTS:
        for i, length in enumerate(one_g):
            if i % 2:
                data = frames.build(station(0x1F0 + port), station(0x300 + port),
                                    etype=PCF_ETYPE, payload=frames.filler(port * 100 + i, 40),
                                    length=length)
            else:
                data = tt_frame(station(0x100 + port), i // 2, period, length=length)
            env.send(port, data)

    start_ns = env.cluster_ns()
    counts_start = tier_counts(env)
    host_sent = 0
    host_races = 0
    while env.cluster_ns() < start_ns + span_ns:
        while env.src[HOST].count() < 32:
            if host_sent % HOST_RACE_EVERY == 0:
                data = tt_frame(station(0x120), host_races, period, length=HOST_TT_BYTES)
                host_races += 1
            else:
                data = tt_frame(station(0x121), host_sent, period, length=HOST_TT_BYTES)
            env.send(HOST, data)
            host_sent += 1
        await env.wait_until(env.cluster_ns() + 50)
    await env.idle_sources()
    load_ns = env.cluster_ns() - start_ns
    counts_load = tier_counts(env)
    log_tier(env, "load", counts_start, counts_load)
    env.log.info("host sent %d TT frames in %.0f ns, one every %.1f core cycles", host_sent,
                 load_ns, load_ns / host_sent / CORE_NS)

    # Frees together. Every port starts at once with frames of two to five
    # cells, in turn into a flow without ports (freed at commit) and with a
    # bad FCS (freed by the ingress at the end).
    burst_start = env.cluster_ns()
    burst = 0
    for port in range(P["ALL_PORTS"]):
        for i in range(FREE_FRAMES[speed(port)]):
            length = FREE_LENGTHS[i % len(FREE_LENGTHS)]
            bad = port != HOST and i % 2 == 1
            env.send(port, tt_frame(station(0x130 + port), i, period, length=length),
                     fcs_bad=bad)
            burst += 1
    await env.idle_sources()
    burst_ns = env.cluster_ns() - burst_start
    log_tier(env, "frees together", counts_load, tier_counts(env))
    env.log.info("frees together: %d frames in %.0f ns", burst, burst_ns)

    await settle(env, 10_000)
    env.scoreboard()

    # The top of the tier by count of frames: one last write for each TT
    # or PCF frame received, one first read for each race copy sent. The
    # checker of the arbiter prints the cycles in which it was asked.
    load_cycles = load_ns / CORE_NS
    writes = len(XGMII_PORTS) * len(TEN_G_LENGTHS) + len(GMII_PORTS) * len(one_g) + host_sent
    reads = sum(1 for port in range(P["ALL_PORTS"]) for s in env.seen[port]
                if s.data[:6] in tt_stations)
    env.log.info("top of the tier by frames: %d last writes and %d first reads in %.0f core "
                 "cycles of load, %.2f a cycle", writes, reads, load_cycles,
                 (writes + reads) / load_cycles)

    # every 10G frame whole on the wire and none refused
    for port in XGMII_PORTS:
        bad = [s for s in env.seen[port] if s.error or not s.fcs_ok]
        env.check(not bad, f"port {port}: {len(bad)} frames cut on the wire, first {bad[:1]}")
        got = sum(1 for s in env.seen[port] if s.data[:6] in tt_stations)
        env.check(got == len(TEN_G_LENGTHS),
                  f"port {port} sent {got} race copies, {len(TEN_G_LENGTHS)} came in for it "
                  f"on port {port ^ 1}")
    want = len(one_g) // 2
    for port in GMII_PORTS:
        bad = [s for s in env.seen[port] if s.error or not s.fcs_ok]
        env.check(not bad, f"port {port}: {len(bad)} frames cut on the wire, first {bad[:1]}")
        pcfs = sum(1 for s in env.seen[neighbour(port)]
                   if s.data[:6] == frames.mac(station(0x1F0 + port)))
        env.check(pcfs == want, f"port {neighbour(port)} sent {pcfs} PCFs, {want} came in "
                                f"for it on port {port}")
    for port in NET_PORTS:
        for code in ("CEV_RX_ABORT", "CEV_RX_DROP", "CEV_TX_ABORT"):
            env.check(env.model.counter(code, port) == 0,
                      f"model counts {code}[{port}] = {env.model.counter(code, port)}")
    lost = await env.read("REG_CNT_LOST")
    env.check(lost == 0, f"CNT_LOST {lost} after the load")
    await env.check_all_counters(env.loose_slack())
    env.finish()
