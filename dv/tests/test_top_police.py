"""Policing of RC flows whose frames from a 1G and a 10G port are looked up
out of their start order."""

from top_common import HOST, P, add_unicast, am, bring_up, cocotb, frames, settle, station

SLOW_LEN = 114
FAST_LEN = 60
FAST_PORT = 8
PAIR_NS = 1_500


async def add_rc_flow(env, flow, dst, mask, gap, burst):
    await add_unicast(env, dst, mask, klass=P["CLASS_RC"], flow=flow)
    for bank in (0, 1):
        await env.write_flow(bank, flow, am.FlowEntry(gap=gap, burst=burst), rc=True)


async def send_pairs(env, pairs, first_ns):
    """pairs: (flow, 1G port, offset) in send order. Each pair starts a
    114-byte frame on its 1G port and, offset ns later, a 60-byte frame of
    the same flow on port 8, which ends first."""
    for n, (flow, slow_port, offset) in enumerate(pairs):
        start = first_ns + n * PAIR_NS
        dst = station(0x300 + flow)
        await env.wait_until(start)
        env.send(slow_port, frames.build(dst, station(0x10), payload=frames.filler(2 * n, 120),
                                         length=SLOW_LEN))
        await env.wait_until(start + offset)
        env.send(FAST_PORT, frames.build(dst, station(0x11),
                                         payload=frames.filler(2 * n + 1, 60), length=FAST_LEN))


def pair_starts(env, flows):
    """(1G start, 10G start) of every pair of the flows, as sent."""
    starts = {}
    for rec in env.sent:
        flow = int.from_bytes(rec["data"][4:6], "big") - 0x300
        if flow in flows and "t_sof" in rec:
            starts.setdefault(flow, []).append((rec["port"], rec["t_sof"]))
    return starts


@cocotb.test()
async def rc_gap_zero_conforms_in_any_lookup_order(dut):
    env = await bring_up(dut, seed=61, budget=45_000)
    offsets = [0, 30, 60, 90, 120, 150, 210, 800]
    flows = {11: (0, 5, 0), 12: (1, 6, 1), 13: (2, 7, 2)}
    for flow, (_, out_port, burst) in flows.items():
        await add_rc_flow(env, flow, station(0x300 + flow), (1 << HOST) | (1 << out_port),
                          gap=0, burst=burst)
    pairs = [(flow, slow_port, offset) for offset in offsets
             for flow, (slow_port, _, _) in flows.items()]
    await send_pairs(env, pairs, env.cluster_ns() + 2_000)
    await settle(env, 10_000)
    env.scoreboard()
    for flow in flows:
        env.check(env.model.counter("CEV_FLOW_POLICED", flow) == 0,
                  f"model polices flow {flow} with a gap of 0")
    await env.check_counters([("CEV_FLOW_POLICED", f) for f in flows]
                             + [("CEV_TX_OK", p) for p in (HOST, 5, 6, 7)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def rc_starts_further_apart_than_the_gap_conform(dut):
    env = await bring_up(dut, seed=62, budget=45_000)
    gap = 100
    await add_rc_flow(env, 14, station(0x300 + 14), (1 << HOST) | (1 << 5), gap=gap, burst=1)
    await add_rc_flow(env, 15, station(0x300 + 15), (1 << HOST) | (1 << 6), gap=gap, burst=2)
    # The 10G frame starts 160 to 210 ns after the 1G frame and is looked
    # up first. Both frames conform in either lookup order.
    pairs = [(flow, slow_port, offset) for offset in (160, 180, 200, 210)
             for flow, slow_port in ((14, 0), (15, 1))]
    first = env.cluster_ns() + 2_000
    await send_pairs(env, pairs, first)
    # two 10G frames back to back, about 70 ns apart: the second is policed
    await env.wait_until(first + len(pairs) * PAIR_NS)
    for n in range(2):
        env.send(FAST_PORT, frames.build(station(0x300 + 14), station(0x12),
                                         payload=frames.filler(90 + n, 60), length=FAST_LEN))
    await settle(env, 10_000)
    env.scoreboard()
    starts = pair_starts(env, (14, 15))
    for flow, sent in starts.items():
        slow = [t for port, t in sent if port != FAST_PORT]
        fast = [t for port, t in sent if port == FAST_PORT][:len(slow)]
        spacing = [b - a for a, b in zip(slow, fast)]
        env.check(all(gap < d < 230 for d in spacing),
                  f"flow {flow}: 10G starts {spacing} ns after the 1G starts, "
                  f"outside {gap} to 230 ns")
    env.check(env.model.counter("CEV_FLOW_POLICED", 14) == 1
              and env.model.counter("CEV_FLOW_POLICED", 15) == 0,
              "model's policed counts differ from the rule's 1 and 0")
    await env.check_counters([("CEV_FLOW_POLICED", 14), ("CEV_FLOW_POLICED", 15),
                              ("CEV_TX_OK", HOST), ("CEV_TX_OK", 5), ("CEV_TX_OK", 6)])
    await env.check_all_counters(env.loose_slack())
    env.finish()
