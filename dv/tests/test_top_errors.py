"""Receive errors, disabled ports and host backpressure."""

import itertools

from top_common import HOST, P, add_unicast, bring_up, cocotb, frames, settle, station


@cocotb.test()
async def receive_errors_are_dropped_and_counted(dut):
    env = await bring_up(dut, seed=61, budget=30_000)
    await add_unicast(env, station(0x208), 1 << 8)
    await add_unicast(env, station(0x200), 1 << 0)
    for port, dst in ((0, 0x208), (8, 0x200)):
        base = frames.build(station(dst), station(0x300 + port), length=200,
                            payload=frames.filler(port, 40))
        env.send(port, base, fcs_bad=True)
        env.send(port, base[:50], err="runt")
        # 1,540 stored bytes are 1,544 on the wire, above the 1,536 limit
        env.send(port, frames.build(station(dst), station(0x300 + port), length=1540),
                 err="giant")
        env.send(port, base)
    env.send(0, frames.build(station(0x208), station(0x300), length=120), err="symbol")
    env.send(0, frames.build(station(0x208), station(0x300), length=130))
    await settle(env, 4_000)
    env.scoreboard()
    keys = [(c, p) for p in (0, 8) for c in ("CEV_RX_OK", "CEV_RX_FCS", "CEV_RX_RUNT",
                                              "CEV_RX_GIANT", "CEV_TX_OK")]
    keys.append(("CEV_RX_SYMBOL", 0))
    await env.check_counters(keys)
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def disabled_port_drops_and_is_masked(dut):
    env = await bring_up(dut, seed=62, budget=20_000)
    await add_unicast(env, station(0x208), (1 << 8) | (1 << 1))
    await env.configure(port_en=0x7FF & ~(1 << 1) & ~(1 << 9))
    env.send(9, frames.build(station(0x208), station(0x309), length=100))
    env.send(0, frames.build(station(0x208), station(0x300), length=100))
    await settle(env, 4_000)
    env.scoreboard()
    await env.check_counters([("CEV_RX_DISABLED", 9), ("CEV_TX_OK", 1), ("CEV_TX_OK", 8),
                              ("CEV_RX_OK", 0)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def host_backpressure_and_queue_limit(dut):
    env = await bring_up(dut, seed=63, budget=36_000)
    await add_unicast(env, station(0x20A), 1 << HOST)
    await add_unicast(env, station(0x208), 1 << 8)
    # a stalled host fills its own best-effort queue to its limit, while
    # port 9 goes on sending to port 8
    env.stall_host(True)
    for i in range(8):
        env.send(8, frames.build(station(0x20A), station(0x308), length=1500,
                                 payload=frames.filler(i, 40)))
        env.send(9, frames.build(station(0x208), station(0x309), length=300,
                                 payload=frames.filler(50 + i, 40)))
    await env.idle_sources()
    await env.settle(2_000)
    await env.check_counters([("CEV_QUEUE_FULL", HOST * 4 + P["QTYPE_BE"]), ("CEV_TX_OK", 8)])
    # then the host takes beats one cycle in three
    env.stall_host(False)
    env.sink[HOST].set_pause_generator(itertools.cycle([1, 1, 0]))
    # the model does not slow the host down, so allow three times its time
    await settle(env, 20_000)
    env.scoreboard()
    await env.check_counters([("CEV_TX_OK", 8), ("CEV_TX_OK", HOST)])
    await env.check_all_counters(env.loose_slack())
    env.finish()
