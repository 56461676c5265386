"""Seeded mixed traffic on all ten network ports and the host against the
model. ALS_RANDOM_LONG=1 runs each seed for 2.5 ms and on until every
frame length has been sent (make test-top-random-long)."""

import os

from cocotb.triggers import Timer

from top_common import P, bring_up, cocotb
from random_traffic import (GROUPS, OWED_KINDS, RC_FLOWS, TT_FLOWS, RandomTraffic,
                            length_limits, vid_of)
from als_env import CORE_PS, GMII_PORTS, HOST

LONG = os.environ.get("ALS_RANDOM_LONG") == "1"
TRAFFIC_NS = 2_500_000 if LONG else 120_000
# The long form goes on until every length has been sent, up to this
TRAFFIC_MAX_NS = 3_500_000 if LONG else TRAFFIC_NS
# In the long form the 1G ports run near 90% busy, and a full best-effort
# queue takes about 300 us to drain
SETTLE_NS = 500_000 if LONG else 100_000
# Room after the traffic for the end of the fill, the settle and the
# drain; the counter reads extend the budget themselves
BUDGET = (TRAFFIC_MAX_NS + 2 * SETTLE_NS + 100_000) * 1000 // CORE_PS
FILL_AT_NS = 20_000
# One launch a cycle on a 1G port leaves no room for a long best-effort
# frame in a 10 us cycle, so these cycles are four times as long
ICYCLE_NS = 40_000

# Sent at least once in every seed
SENT_KINDS = OWED_KINDS + ("tt", "tt_clone_early", "tt_clone_late", "tt_clone_lost",
                           "write", "delete", "fill")
# Copy kinds the model must predict, so the scoreboard sees each
COPY_LABELS = ("BE", "RC", "PCF", "RACE", "TT")
# Least traffic of these kinds in every seed
MIN_MULTICAST = 20
MIN_HOST_SHORT = 5
MIN_HIGH_VID = 10


async def wait_drained(env, limit_ns):
    """Wait until the switch holds no frame, so that the scoreboard and
    the counters see every frame it still sends."""
    want = P["CELLS"] - P["ALL_PORTS"]
    end = env.cluster_ns() + limit_ns
    while env.cluster_ns() < end:
        if await env.read("REG_FREE_CELLS") == want:
            break
        await Timer(2_000, "ns")
    await Timer(2_000, "ns")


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


def model_total(env, code, indices):
    return sum(env.model.counter(code, i) for i in indices)


def mix_counts(env, traffic):
    """Frames and copies that reach the parts a narrow mix would miss."""
    sent = [r for r in env.sent if r["model"]]
    groups = {g.to_bytes(6, "big") for g in GROUPS}
    counts = {
        "multicast": traffic.kinds["multicast"],
        "host_short": sum(1 for r in sent if r["port"] == HOST
                          and len(r["data"]) < P["MIN_FRAME_STORED"]),
        "high_vid": sum(1 for r in sent if (vid_of(r["data"]) or 0) > 0xFF),
        "fill_held": traffic.fill_held,
        "fill_taken": traffic.fill_taken,
    }
    for port in (8, 9, HOST):
        counts[f"group_copies_{port}"] = sum(1 for c in env.model.out[port]
                                             if c.data[:6] in groups)
    for port in (8, 9):
        counts[f"race_{port}"] = sum(1 for c in env.model.out[port] if c.label == "RACE")
    counts["race_1g"] = sum(1 for port in GMII_PORTS for c in env.model.out[port]
                            if c.label == "RACE")
    return counts


def check_mix(env, traffic):
    """The seed sent every kind of traffic on every port, and the model
    predicts every event the test is meant to reach."""
    for kind in SENT_KINDS:
        env.check(traffic.kinds[kind] > 0, f"no {kind} traffic was sent")
    for port in range(P["ALL_PORTS"]):
        env.check(traffic.port_sends[port] > 0, f"port {port} sent no frame")
        env.check(len(env.model.out[port]) > 0, f"the model sends nothing to port {port}")
    labels = {c.label for port in range(P["ALL_PORTS"]) for c in env.model.out[port]}
    for label in COPY_LABELS:
        env.check(label in labels, f"the model sends no {label} copy")
    env.check(traffic.host_stalls > 0, "the host never held back a frame")

    counts = mix_counts(env, traffic)
    env.check(counts["multicast"] >= MIN_MULTICAST,
              f"{counts['multicast']} multicast frames, expected at least {MIN_MULTICAST}")
    for port in (8, 9, HOST):
        env.check(counts[f"group_copies_{port}"] > 0, f"no multicast copy to port {port}")
    for port in (8, 9):
        env.check(counts[f"race_{port}"] > 0, f"no race copy to port {port}")
    env.check(counts["race_1g"] > 0, "no race copy to a 1G port")
    env.check(counts["host_short"] >= MIN_HOST_SHORT,
              f"{counts['host_short']} host frames under 60 bytes, expected at least "
              f"{MIN_HOST_SHORT}")
    env.check(counts["high_vid"] >= MIN_HIGH_VID,
              f"{counts['high_vid']} frames with a VID above 255, expected at least "
              f"{MIN_HIGH_VID}")

    ports = range(P["ALL_PORTS"])
    for code in ("CEV_RX_FCS", "CEV_RX_RUNT", "CEV_RX_GIANT", "CEV_LOOKUP_MISS"):
        env.check(model_total(env, code, ports) > 0, f"no {code} event in the model")
    env.check(model_total(env, "CEV_RX_SYMBOL", GMII_PORTS) > 0, "no CEV_RX_SYMBOL event")
    for code in ("CEV_FLOW_POLICED", "CEV_FLOW_MAXLEN"):
        env.check(model_total(env, code, RC_FLOWS) > 0, f"no {code} event on the RC flows")
    tt_flows = [f[0] for f in TT_FLOWS]
    for code in ("CEV_FLOW_ACCEPT", "CEV_FLOW_DUP"):
        env.check(model_total(env, code, tt_flows) > 0, f"no {code} event on the TT flows")
    full = env.model.counter("CEV_QUEUE_FULL", traffic.fill_port * P["QTYPES"] + P["QTYPE_BE"])
    env.check(full > 0, f"the best-effort queue of port {traffic.fill_port} never filled")
    env.check(traffic.fill_done, "the fill phase did not end")

    missing = traffic.lengths_missing()
    limits = [entry for entry in length_limits() if entry in missing]
    env.check(not limits, f"frame lengths (tagged, bytes) not sent: {limits}")
    if LONG:
        env.check(not missing, f"{len(missing)} of {len(traffic.deck)} frame lengths not sent, "
                               f"first {sorted(missing)[:8]}")


def write_timeline(env, path):
    """Every frame seen and every copy the model sent, by port and start
    time, for reading a scoreboard failure."""
    rows = []
    for port in range(P["ALL_PORTS"]):
        for s in env.seen[port]:
            rows.append((port, env.cluster_ns(s.start_ps), "seen", len(s.data), "",
                         s.data[:24].hex()))
        for c in env.model.out[port]:
            rows.append((port, c.start if c.start is not None else -1.0, "model", len(c.data),
                         f"{c.label} src={c.src} ready={c.ready:.1f}", c.data[:24].hex()))
    rows.sort()
    with open(path, "w") as out:
        out.write("port,start_ns,source,length,copy,head\n")
        for row in rows:
            out.write("%d,%.1f,%s,%d,%s,%s\n" % row)
    env.log.info("frame timeline written to %s", path)


async def run_seed(dut, seed):
    env = await bring_up(dut, seed=seed, budget=BUDGET, icycle=ICYCLE_NS)
    env.watch_buffer()
    traffic = RandomTraffic(env, seed, TRAFFIC_NS, whole_deck=LONG, cover=True)
    await traffic.setup()
    await traffic.run(fill_at_ns=FILL_AT_NS, longest_ns=TRAFFIC_MAX_NS)
    stopped = env.cluster_ns()
    await env.idle_sources()
    await env.settle(max_ns=SETTLE_NS, quiet_ns=2_000)
    await wait_drained(env, SETTLE_NS)
    env.log.info("seed %d: traffic stopped at %.0f us, settled %.0f us later", seed,
                 stopped / 1000, (env.cluster_ns() - stopped) / 1000)
    env.log.info("seed %d sent: %s", seed, traffic.summary())
    env.log.info("seed %d: %d frames, %d of %d frame lengths, port %d filled, "
                 "%d host stalls", seed, sum(traffic.port_sends.values()),
                 len(traffic.deck) - len(traffic.lengths_missing()), len(traffic.deck),
                 traffic.fill_port, traffic.host_stalls)
    env.log.info("seed %d TT flows (flow, source, hold, race, clone source): %s", seed,
                 [f[:5] for f in traffic.tt_flows])
    env.log.info("seed %d mix: %s", seed, ", ".join(
        f"{k} {v}" for k, v in mix_counts(env, traffic).items()))
    env.scoreboard()
    stats = env.model.watch_stats
    env.log.info("seed %d: %d frames and %d queue copies judged against the counts seen, "
                 "%d and %d of them decided by the switch's own events", seed, stats["frames"],
                 stats["copies"], stats["frames_open"], stats["copies_open"])
    if env.failures:
        write_timeline(env, f"frames_seed{seed}.csv")
    check_mix(env, traffic)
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
