"""Each reset alone in mid-traffic under the random traffic of
test_top_random, then an access in the first cycle after it ends: the core
reset with host frames offered across it, and the receive and transmit
resets of one 1G and one 10G port."""

from cocotb.triggers import FallingEdge, RisingEdge, Timer

from top_common import HOST, P, bring_up, cocotb, frames, station
from als_env import H
from random_traffic import RandomTraffic
from test_top_random import ICYCLE_NS, check_buffer_empty

RESET_OFFSET_NS = 20_000
RESET_PORTS = (2, 9)


async def start_traffic(dut, seed, budget):
    env = await bring_up(dut, seed=seed, budget=budget, icycle=ICYCLE_NS)
    traffic = RandomTraffic(env, seed, 0)
    await traffic.setup()
    traffic.start()
    await Timer(20_000, "ns")
    return env, traffic


async def away_from_tt(env):
    """Resets fall in the middle of an integration cycle, clear of every
    TT send and launch."""
    c = int(env.cluster_ns() // env.cfg.icycle_len) + 1
    await env.wait_until(c * env.cfg.icycle_len + RESET_OFFSET_NS)


async def wait_port_idle(env, port):
    for _ in range(200):
        env.model.run_until(env.cluster_ns())
        queued = sum(len(env.model.queues[(port, q)]) for q in range(P["QTYPES"]))
        if not queued and env.model.wire_free[port] + 2_000 < env.cluster_ns():
            return
        await Timer(1_000, "ns")
    env.check(False, f"port {port} never went idle for its reset")


def cut_frames(env, port, since):
    return sum(1 for s in env.seen[port][since:] if s.error or not s.fcs_ok)


async def end_traffic(env, traffic, slack):
    await Timer(30_000, "ns")
    await traffic.halt()
    await env.idle_sources()
    # A 1G port can still hold more than 100 us of best-effort frames when
    # the traffic stops, so the checks wait until the model has sent them.
    await env.settle(max_ns=300_000, quiet_ns=2_000)
    env.log.info("sent: %s", traffic.summary())
    env.model.run_until(env.cluster_ns())
    env.check(not any(env.model.queues.values()), "the model still holds frames after the settle")
    env.scoreboard()
    await env.check_all_counters(slack)
    await check_buffer_empty(env)
    env.finish()


async def receive_reset(env, traffic, port):
    """A loose frame is cut by the port's receive reset, a frame starts in
    the first cycle after the reset ends (delivered, or lost while the FIFO
    comes back), and the next modelled frame passes."""
    prefix = env.port_prefix(port)
    clk = env.sig(f"{prefix}_rx_clk")
    rst = env.sig(f"{prefix}_rx_rst_n")
    traffic.loose_ports.add(port)
    traffic.held_ports.add(port)
    await away_from_tt(env)
    await env.src[port].wait()
    dst = station(0x200 + (port + 1) % 8 if port < 8 else 0x200 + 8)
    env.send(port, frames.build(dst, station(0x300 + port), length=120,
                                payload=frames.filler(traffic.tag(), 64)), model=False)
    await Timer(500 if port < 8 else 60, "ns")
    rst.value = 0
    await Timer(2_000, "ns")
    await RisingEdge(clk)
    rst.value = 1
    env.send(port, frames.build(dst, station(0x300 + port), length=120,
                                payload=frames.filler(traffic.tag(), 64)), model=False)
    await env.src[port].wait()
    await Timer(1_000, "ns")
    traffic.loose_ports.discard(port)
    env.send(port, frames.build(dst, station(0x300 + port), length=200,
                                payload=frames.filler(traffic.tag(), 64)))
    await env.src[port].wait()
    traffic.held_ports.discard(port)


async def transmit_reset(env, traffic, port):
    """Loose frames to the port are cut by its transmit reset; the port
    gets a modelled frame as soon as the reset ends."""
    prefix = env.port_prefix(port)
    clk = env.sig(f"{prefix}_tx_clk")
    traffic.quiet.add(port)
    await away_from_tt(env)
    await wait_port_idle(env, port)
    source = 8 if port != 8 else 9
    loose = []
    for _ in range(6):
        data = frames.build(station(0x200 + port), station(0x300 + source), length=600,
                            payload=frames.filler(traffic.tag(), 64))
        traffic.inject[source].append(("loose", data, {"model": False}))
        loose.append(data)
    since = len(env.seen[port])
    # into the first loose frame on the port's wire
    for _ in range(400):
        if any(r["data"] == loose[0] and "t_eof" in r for r in env.sent):
            break
        await Timer(50, "ns")
    await Timer(2_000 if port < 8 else 300, "ns")
    await env.block_tx(port, True)
    await Timer(200, "ns")
    await RisingEdge(clk)
    await env.block_tx(port, False)
    other = 0 if port != 0 else 1
    env.send(other, frames.build(station(0x200 + port), station(0x300 + other), length=100,
                                 payload=frames.filler(traffic.tag(), 64)))
    traffic.quiet.discard(port)
    await Timer(10_000, "ns")
    for s in env.seen[port][since:]:
        env.check(s.fcs_ok or s.error, f"port {port}: frame cut by its transmit reset ends "
                                       f"without an error code {s}")
    return cut_frames(env, port, since)


@cocotb.test()
async def port_resets_under_random_traffic(dut):
    env, traffic = await start_traffic(dut, 404, budget=320_000)
    cuts = {}
    for port in RESET_PORTS:
        await receive_reset(env, traffic, port)
        await Timer(5_000, "ns")
        cuts[port] = await transmit_reset(env, traffic, port)
    slack = env.loose_slack(cut=RESET_PORTS)
    for port in RESET_PORTS:
        # every frame cut on the wire is counted
        slack[("CEV_TX_ABORT", port)] = (cuts[port], slack[("CEV_TX_ABORT", port)][1])
        env.check(cuts[port] >= 1, f"no frame was cut on port {port} by its transmit reset")
    await end_traffic(env, traffic, slack)


@cocotb.test()
async def core_reset_under_random_traffic(dut):
    env, traffic = await start_traffic(dut, 505, budget=320_000)
    # what the model predicted before the reset is checked first
    traffic.loose = True
    traffic.held_ports.update(range(P["ALL_PORTS"]))
    await Timer(15_000, "ns")
    await env.settle(max_ns=30_000, quiet_ns=1_000)
    env.scoreboard()
    await env.check_all_counters(env.loose_slack())
    traffic.held_ports.clear()
    await Timer(5_000, "ns")
    since = {p: len(env.seen[p]) for p in range(P["ALL_PORTS"])}
    await away_from_tt(env)
    dut.rst_n.value = 0
    # the network ports stop at the reset, so that nothing floods them
    # while the tables are empty; the host keeps offering frames, which are
    # taken once the core is ready
    traffic.held_ports.update(range(P["NET_PORTS"]))
    await Timer(200, "ns")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    # an access in the first cycle after the reset
    value = await env.read("REG_ID")
    env.check(value == H["RST_ID"], f"ID read right after core reset: {value:#x}")
    await env.wait_ready()
    traffic.held_ports.add(HOST)
    cuts = {p: cut_frames(env, p, since[p]) for p in range(P["NET_PORTS"])}
    for p in range(P["ALL_PORTS"]):
        for s in env.seen[p][since[p]:]:
            env.check(not (s.fcs_ok and not s.error) or env._is_loose(s),
                      f"port {p}: frame across the core reset not sent by the test: {s}")
        env.seen[p].clear()
    env.model = type(env.model)(type(env.cfg)())
    env.cfg = env.model.cfg
    env.desc = {}
    await env.set_rate()
    await env.configure(icycle_len=ICYCLE_NS)
    await traffic.setup()
    await Timer(15_000, "ns")
    traffic.loose = False
    traffic.held_ports.clear()
    env.log.info("frames cut by the core reset: %s", cuts)
    env.check(sum(cuts.values()) >= 1, "no frame was on the wire at the core reset")
    await Timer(30_000, "ns")
    await traffic.halt()
    await env.idle_sources()
    await env.settle(max_ns=100_000, quiet_ns=2_000)
    env.log.info("sent: %s", traffic.summary())
    env.scoreboard()
    slack = env.loose_slack()
    for p, n in cuts.items():
        # counted once the counter clear has ended
        slack[("CEV_TX_ABORT", p)] = (n, n)
    await env.check_all_counters(slack)
    await check_buffer_empty(env)
    env.finish()

