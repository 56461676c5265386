"""Best-effort and rate-constrained forwarding, flooding and local delivery
end to end on port 0 (1G), port 8 (10G) and the host."""

from cocotb.triggers import Timer

from top_common import (HOST, P, add_unicast, am, bring_up, cocotb, frames, settle,
                        station)


@cocotb.test()
async def be_unicast_flood_local(dut):
    env = await bring_up(dut, seed=11, budget=28_000)
    await add_unicast(env, station(0x80), 1 << 8)
    await add_unicast(env, station(0x00), 1 << 0)
    await add_unicast(env, station(0x0A), 1 << HOST, reason=P["HOST_REASON_TABLE"])
    await add_unicast(env, station(0x81), (1 << 0) | (1 << 8) | (1 << HOST), vid=5)
    seq = 0
    for length in (60, 61, 64, 127, 128, 500):
        seq += 1
        env.send(0, frames.build(station(0x80), station(0x00), payload=frames.filler(seq, 40),
                                 length=length))
    for length in (60, 61, 127, 200, 1000, 1532):
        seq += 1
        env.send(8, frames.build(station(0x00), station(0x80), payload=frames.filler(seq, 40),
                                 length=length))
        seq += 1
        env.send(HOST, frames.build(station(0x80), station(0x0A),
                                    payload=frames.filler(seq, 40), length=length))
    env.send(0, frames.build(station(0x0A), station(0x00), payload=frames.filler(50, 40)))
    env.send(8, frames.build(station(0x81), station(0x80), vid=5, payload=frames.filler(51, 40)))
    # miss: flooded to the ingress port's flood mask without the port
    env.send(0, frames.build(station(0x999), station(0x00), payload=frames.filler(52, 80)))
    env.send(8, frames.build(station(0x998), station(0x80), payload=frames.filler(53, 80)))
    # the switch's own address goes to the host only
    env.send(8, frames.build(0x020000000000, station(0x80), payload=frames.filler(54, 40)))
    # directed host send to ports 3 and 9
    directed = (1 << P["HRX_DIRECTED_BIT"]) | (1 << 3) | (1 << 9)
    env.send(HOST, frames.build(station(0x999), station(0x0A), payload=frames.filler(55, 70)),
             tuser=directed)
    await settle(env, 12_000)
    env.scoreboard()
    keys = [(c, p) for c in ("CEV_RX_OK", "CEV_TX_OK") for p in (0, 3, 8, 9, HOST)]
    keys += [("CEV_LOOKUP_MISS", 0), ("CEV_LOOKUP_MISS", 8), ("CEV_LOOKUP_MISS", HOST)]
    await env.check_counters(keys)
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def rc_forward_and_police(dut):
    env = await bring_up(dut, seed=12, budget=22_000)
    flow = 40
    await add_unicast(env, station(0x90), (1 << 8) | (1 << 1), klass=P["CLASS_RC"], flow=flow)
    gap = 2_000
    for bank in (0, 1):
        await env.write_flow(bank, flow, am.FlowEntry(max_len=300, gap=gap, burst=2), rc=True)
    # a burst of four back to back: two conform, then the policer drops
    for i in range(4):
        env.send(0, frames.build(station(0x90), station(0x00), payload=frames.filler(i, 60),
                                 length=100))
    # over the flow's maximum length
    env.send(0, frames.build(station(0x90), station(0x00), length=400))
    await settle(env, 5_000)
    for i in range(3):
        env.send(0, frames.build(station(0x90), station(0x00), payload=frames.filler(10 + i, 60),
                                 length=120))
        await env.idle_sources()
        await Timer(int(gap * 1.2), "ns")
    await settle(env, 5_000)
    env.scoreboard()
    await env.check_counters([("CEV_FLOW_POLICED", flow), ("CEV_FLOW_MAXLEN", flow),
                              ("CEV_TX_OK", 8), ("CEV_TX_OK", 1),
                              ("CEV_RX_OK", 0)])
    env.log.info("model drops: %s", [(why, len(rx.data)) for why, rx in env.model.dropped])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def short_host_frames_are_padded(dut):
    env = await bring_up(dut, seed=13, budget=24_000)
    await add_unicast(env, station(0x201), 1 << 1)
    await add_unicast(env, station(0x208), 1 << 8)
    # host frames below 60 bytes leave every network port padded with zeros
    for n, length in enumerate((24, 33, 47, 59)):
        env.send(HOST, frames.build(station(0x201), station(0x0A),
                                    payload=frames.filler(60 + n, 40), length=length))
        env.send(HOST, frames.build(station(0x208), station(0x0A),
                                    payload=frames.filler(70 + n, 40), length=length))
    directed = (1 << P["HRX_DIRECTED_BIT"]) | (1 << 3) | (1 << 9)
    env.send(HOST, frames.build(station(0x999), station(0x0A), payload=frames.filler(80, 40),
                                length=40), tuser=directed)
    await settle(env, 4_000)
    env.scoreboard()
    await env.check_all_counters(env.loose_slack())
    env.finish()
