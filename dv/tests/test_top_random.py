"""Seeded mixed traffic on all ten network ports and the host against the
model. ALS_RANDOM_LONG=1 runs each seed until every frame length has been
sent (make test-top-random-long)."""

import os

from top_common import P, bring_up, cocotb
from random_traffic import RandomTraffic

LONG = os.environ.get("ALS_RANDOM_LONG") == "1"
TRAFFIC_NS = 2_500_000 if LONG else 120_000
BUDGET = 1_500_000 if LONG else 160_000
FILL_AT_NS = 20_000
# One launch a cycle on a 1G port leaves no room for a long best-effort
# frame in a 10 us cycle, so these cycles are four times as long
ICYCLE_NS = 40_000


async def check_buffer_empty(env):
    """Every cell and queue entry is free once the traffic has left."""
    free = await env.read("REG_FREE_CELLS")
    want = P["CELLS"] - P["ALL_PORTS"]
    env.check(free == want, f"FREE_CELLS {free} at the end, expected {want}")
    pool = await env.read("REG_POOL_FREE")
    env.check(pool == P["QPOOL_ENTRIES"], f"POOL_FREE {pool} at the end, "
                                          f"expected {P['QPOOL_ENTRIES']}")
    for c in range(4):
        held = await env.read("REG_CLASS_CELLS_BASE", index=c)
        env.check(held == 0, f"CLASS_CELLS({c}) {held} at the end, expected 0")


async def run_seed(dut, seed):
    env = await bring_up(dut, seed=seed, budget=BUDGET, icycle=ICYCLE_NS)
    traffic = RandomTraffic(env, seed, TRAFFIC_NS, whole_deck=LONG)
    await traffic.setup()
    await traffic.run(fill_at_ns=FILL_AT_NS)
    await env.idle_sources()
    await env.settle(max_ns=100_000, quiet_ns=2_000)
    env.log.info("seed %d sent: %s", seed, traffic.summary())
    env.log.info("seed %d: %d of %d frame lengths sent, port %d filled", seed,
                 min(traffic.deck_pos, len(traffic.deck)), len(traffic.deck), traffic.fill_port)
    env.scoreboard()
    full = env.model.counter("CEV_QUEUE_FULL", traffic.fill_port * P["QTYPES"] + P["QTYPE_BE"])
    env.check(full > 0, f"the best-effort queue of port {traffic.fill_port} never filled")
    env.check(traffic.fill_done, "the fill phase did not end")
    await env.check_all_counters()
    await check_buffer_empty(env)
    env.finish()


@cocotb.test()
async def random_traffic_seed_101(dut):
    await run_seed(dut, 101)


@cocotb.test()
async def random_traffic_seed_202(dut):
    await run_seed(dut, 202)


@cocotb.test()
async def random_traffic_seed_303(dut):
    await run_seed(dut, 303)

