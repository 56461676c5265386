"""Worst buffer load on the 10G ports and the worst storm of queue-full refusals."""

from top_common import (HOST, P, add_tt_flow, add_unicast, am, bring_up, cocotb, cycle_now,
                        env_bit, frames, qtype, settle, station, tt_frame)
from als_env import CORE_PS, GMII_PORTS, NET_PORTS, XGMII_PORTS

MINIMUM = P["MIN_FRAME_STORED"]
MAXIMUM = P["MAX_FRAME_STORED"]
PCF_ETYPE = P["ETYPE_PCF_DEFAULT"]

# 10G frames a port sends in each phase: minimum frames, maximum frames,
# then the two alternating
TEN_G_PHASES = ((MINIMUM,) * 120, (MAXIMUM,) * 6, (MINIMUM, MAXIMUM) * 6)
HOST_TT_BYTES = 24
# every third 1G frame is a PCF
PCF_EVERY = 3
STORM_NS = 9_000
# cells a best-effort queue holds in the storm
STORM_QLIM = 8


def neighbour(port):
    return (port + 1) % len(GMII_PORTS)


async def read_lost(env):
    lost = await env.read("REG_CNT_LOST")
    status = await env.read("REG_IRQ_STATUS")
    return lost, status


def check_ten_g_wire(env, sent):
    """Every 10G frame whole on the wire and none cut, dropped or aborted."""
    for port in XGMII_PORTS:
        bad = [s for s in env.seen[port] if s.error or not s.fcs_ok]
        env.check(not bad, f"port {port}: {len(bad)} frames cut on the wire, first {bad[:1]}")
        partner = port ^ 1
        env.check(len(env.seen[port]) == sent[partner],
                  f"port {port} sent {len(env.seen[port])} frames, {sent[partner]} came in "
                  f"for it on port {partner}")


@cocotb.test()
async def worst_buffer_load(dut):
    await worst_load(dut, seed=91, ten_g_races=False)


@cocotb.test()
async def worst_buffer_load_with_ten_g_races(dut):
    """The same load with the 10G frames sent as TT frames that race to the
    other 10G port, so their last writes and first reads are in the top
    tier too."""
    await worst_load(dut, seed=93, ten_g_races=True)


async def worst_load(dut, seed, ten_g_races):
    env = await bring_up(dut, seed=seed, budget=80_000)
    for port in XGMII_PORTS:
        await add_unicast(env, station(0x200 + port), 1 << port)
        if ten_g_races:
            await add_tt_flow(env, 110 + port, station(0x110 + port), hold=0,
                              race=1 << (port ^ 1))
    # the maximum frames keep two or three in each 10G queue
    await env.configure(qlim={(port, qtype(kind)): 0x180 for port in XGMII_PORTS
                              for kind in ("BE", "RACE")})

    # Each 1G port sends minimum TT frames that race to its neighbour and
    # go to the host, and PCFs to its neighbour, at line rate. The host
    # sends 24-byte TT frames of a flow without ports as fast as it can,
    # so each is one write, a last write of the top tier, and is freed at
    # once.
    for port in GMII_PORTS:
        await add_tt_flow(env, 100 + port, station(0x100 + port), hold=0,
                          race=1 << neighbour(port), host=True)
        await add_unicast(env, station(0x1F0 + port), 1 << neighbour(port))
    await add_tt_flow(env, 120, station(0x120), hold=0)
    await env.configure(qlim={(HOST, qtype("RACE")): 0x100})

    period = cycle_now(env) & 0xFF
    sent = {}
    for port in XGMII_PORTS:
        lengths = [n for phase in TEN_G_PHASES for n in phase]
        sent[port] = len(lengths)
        for i, length in enumerate(lengths):
            if ten_g_races:
                data = tt_frame(station(0x110 + port), i, period, length=length)
            else:
                data = frames.build(station(0x200 + (port ^ 1)), station(0x300 + port),
                                    payload=frames.filler(port * 1000 + i, 48), length=length)
            env.send(port, data)
    span_ns = int(sum(am.wire_ns(8, n) for phase in TEN_G_PHASES for n in phase))
    one_g = -(-span_ns // int(am.wire_ns(0, MINIMUM)))
    for port in GMII_PORTS:
        for i in range(one_g):
            if i % PCF_EVERY == PCF_EVERY - 1:
                data = frames.build(station(0x1F0 + port), station(0x300 + port),
                                    etype=PCF_ETYPE, payload=frames.filler(port * 100 + i, 40),
                                    length=MINIMUM)
            else:
                data = tt_frame(station(0x100 + port), i, period, length=MINIMUM)
            env.send(port, data)

    start = env.cluster_ns()
    host_sent = 0
    while env.cluster_ns() < start + span_ns:
        while env.src[HOST].count() < 32:
            env.send(HOST, tt_frame(station(0x120), host_sent & 0xFFFF, period,
                                    length=HOST_TT_BYTES))
            host_sent += 1
        await env.wait_until(env.cluster_ns() + 50)
    await env.idle_sources()
    host_ns = env.cluster_ns() - start
    env.log.info("host sent %d TT frames in %.0f ns, one every %.1f core cycles", host_sent,
                 host_ns, host_ns / host_sent / (CORE_PS / 1000))
    await settle(env, 10_000)
    env.scoreboard()

    check_ten_g_wire(env, sent)
    for port in GMII_PORTS:
        want = one_g - one_g // PCF_EVERY
        env.check(len(env.seen[neighbour(port)]) == one_g,
                  f"port {neighbour(port)} sent {len(env.seen[neighbour(port)])} frames, "
                  f"{one_g} came in for it on port {port}")
        races = sum(1 for s in env.seen[HOST] if s.data[:6] == frames.mac(station(0x100 + port)))
        env.check(races == want, f"the host port sent {races} copies of port {port}'s TT "
                                 f"frames, {want} were sent")
    keys = [(code, port) for port in XGMII_PORTS
            for code in ("CEV_RX_ABORT", "CEV_RX_DROP", "CEV_TX_ABORT", "CEV_RX_OK",
                         "CEV_TX_OK")]
    await env.check_counters(keys)
    for port in XGMII_PORTS:
        for code in ("CEV_RX_ABORT", "CEV_RX_DROP", "CEV_TX_ABORT"):
            env.check(env.model.counter(code, port) == 0,
                      f"model counts {code}[{port}] = {env.model.counter(code, port)}")
    lost, _ = await read_lost(env)
    env.check(lost == 0, f"CNT_LOST {lost} after the load")
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def refusal_storm(dut):
    env = await bring_up(dut, seed=92, budget=60_000)
    # every miss floods to every other port, the host included
    await env.configure(flood={port: 0x7FF for port in range(P["ALL_PORTS"])},
                        qlim={(port, qtype("BE")): STORM_QLIM
                              for port in range(P["ALL_PORTS"])})
    for port in NET_PORTS:
        await env.block_tx(port)
    env.stall_host(True)

    def broadcast(port, i):
        return frames.build(frames.BROADCAST, station(0x300 + port),
                            payload=frames.filler(port * 10_000 + i, 40), length=MINIMUM)

    # fill every best-effort queue in order: port 0 fills all but its own,
    # and port 1 then fills port 0's
    count = {port: 0 for port in range(P["ALL_PORTS"])}
    for port in (0, 1):
        for _ in range(STORM_QLIM):
            env.send(port, broadcast(port, count[port]))
            count[port] += 1
        await env.idle_sources()
        await env.wait_until(env.cluster_ns() + 2_000)
    filled = dict(count)

    # the storm: minimum broadcast at line rate from every port into full
    # queues, the host as fast as it is taken
    for port in NET_PORTS:
        for _ in range(-(-STORM_NS // int(am.wire_ns(port, MINIMUM)))):
            env.send(port, broadcast(port, count[port]))
            count[port] += 1
    start = env.cluster_ns()
    while env.cluster_ns() < start + STORM_NS:
        while env.src[HOST].count() < 8:
            env.send(HOST, broadcast(HOST, count[HOST]))
            count[HOST] += 1
        await env.wait_until(env.cluster_ns() + 100)
    await env.idle_sources()
    await env.wait_until(env.cluster_ns() + 3_000)
    storm = {port: count[port] - filled[port] for port in count}
    env.log.info("storm frames by port: %s", storm)

    # each queue refused every copy after its first STORM_QLIM frames
    lost, status = await read_lost(env)
    env.check(lost == 0, f"CNT_LOST {lost} after the storm, every refusal must be counted "
                         f"QUEUE_FULL")
    env.check(not (status >> env_bit("IRQ_CNT_LOST_BIT")) & 1,
              f"IRQ_STATUS {status:#x} has CNT_LOST set after the storm")
    env.model.run_until(env.cluster_ns())
    for port in NET_PORTS:
        queue = port * P["QTYPES"] + P["QTYPE_BE"]
        copies = sum(n for source, n in count.items() if source != port)
        want = copies - STORM_QLIM
        modelled = env.model.counter("CEV_QUEUE_FULL", queue)
        env.check(modelled == want, f"model QUEUE_FULL[{queue}] = {modelled}, {copies} copies "
                                    f"to a queue of {STORM_QLIM} frames")
    keys = [("CEV_QUEUE_FULL", port * P["QTYPES"] + P["QTYPE_BE"])
            for port in range(P["ALL_PORTS"])]
    await env.check_counters(keys)
    refused = {}
    for code, queue in keys:
        refused[queue // P["QTYPES"]], _ = await env.read_counter(P[code], queue,
                                                                 with_sum=False)

    # the queued frames drain once the ports run again
    for port in NET_PORTS:
        await env.block_tx(port, False)
    env.stall_host(False)
    await settle(env, 10_000)
    env.scoreboard()
    # every copy is either refused and counted or sent; the stalled host
    # port holds one frame out of its queue, so its queue takes one more
    for port in range(P["ALL_PORTS"]):
        copies = sum(n for source, n in count.items() if source != port)
        env.check(refused[port] + len(env.seen[port]) == copies,
                  f"port {port}: {refused[port]} copies refused and {len(env.seen[port])} "
                  f"sent of {copies}")
    for port in NET_PORTS:
        env.check(len(env.seen[port]) == STORM_QLIM,
                  f"port {port} sent {len(env.seen[port])} frames, its queue held {STORM_QLIM}")
    await env.check_all_counters(env.loose_slack())
    lost, _ = await read_lost(env)
    env.check(lost == 0, f"CNT_LOST {lost} at the end")
    env.finish()
