"""Receive errors, disabled ports and host backpressure."""

import itertools

from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame
from cocotbext.eth import GmiiFrame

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


def send_host_keep(env, data, keep, err=None):
    """A host frame whose tkeep comes byte by byte from `keep` (the bytes
    with keep 0 still take their lanes); the model is told of `data`."""
    rec = {"port": HOST, "data": bytes(data), "err": err, "model": True}
    env.sent.append(rec)

    def done(frame):
        t_end = get_sim_time("ps")
        rec["t_sof"] = env.cluster_ns(frame.sim_time_start or t_end)
        rec["t_eof"] = env.cluster_ns(t_end)
        env.model.receive(HOST, data, rec["t_sof"], rec["t_eof"], err=err)

    env.src[HOST].send_nowait(AxiStreamFrame(bytes(data), tkeep=list(keep), tx_complete=done))
    return rec


@cocotb.test()
async def host_keep_errors_are_dropped_and_counted(dut):
    env = await bring_up(dut, seed=64, budget=20_000)
    await add_unicast(env, station(0x208), 1 << 8)
    length = 104
    # (beat, keep) of the one beat that breaks the rule; beat 12 is the last
    broken = [(2, 0xF7), (5, 0x7F), (7, 0x00), (12, 0x0E), (12, 0x0B), (12, 0xBF)]
    for n, (beat, pattern) in enumerate(broken):
        data = frames.build(station(0x208), station(0x30A), length=length,
                            payload=frames.filler(n, 80))
        keep = [1] * length
        for k in range(8):
            keep[8 * beat + k] = (pattern >> k) & 1
        send_host_keep(env, data, keep, err="symbol")
        env.send(HOST, frames.build(station(0x208), station(0x30A), length=length - 1 - n,
                                    payload=frames.filler(50 + n, 80)))
    await settle(env, 4_000)
    env.scoreboard()
    count, _ = await env.read_counter(P["CEV_RX_SYMBOL"], HOST)
    env.check(count == len(broken), f"RX_SYMBOL[host] = {count}, {len(broken)} frames "
                                    f"broke the tkeep rule")
    sent = len(env.seen[8])
    env.check(sent == len(broken), f"port 8 sent {sent} frames, expected the "
                                   f"{len(broken)} good host frames")
    await env.check_counters([("CEV_RX_SYMBOL", HOST), ("CEV_RX_OK", HOST), ("CEV_TX_OK", 8)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


def gmii_burst(body, prefix, error_at=None):
    """A raw receive burst: `prefix` bytes, then what the pins carry for
    `body` (stored bytes) after them, or nothing when body is None."""
    data = bytes(prefix)
    if body is not None:
        data += bytes([0x55] * 7 + [0xD5]) + body + frames.fcs(body)
    error = None
    if error_at is not None:
        error = [0] * len(data)
        error[error_at] = 1
    return GmiiFrame(data, error)


@cocotb.test()
async def gmii_burst_with_broken_preamble_is_dropped(dut):
    env = await bring_up(dut, seed=65, budget=20_000)
    port = 2
    await add_unicast(env, station(0x208), 1 << 8)
    # each burst holds a whole frame behind a start that breaks the preamble
    bursts = [("first byte 0x00", [0x00], None), ("first byte 0x54", [0x54], None),
              ("first byte 0xD4", [0xD4], None), ("first byte 0xFF", [0xFF], None),
              ("rx_er in the preamble", [], 3), ("ends before the delimiter", None, None)]
    hidden = []
    for n, (label, prefix, error_at) in enumerate(bursts):
        body = frames.build(station(0x208), station(0x302), length=100,
                            payload=frames.filler(n, 40))
        if prefix is None:
            burst = GmiiFrame(bytes([0x55] * 5))
        else:
            burst = gmii_burst(body, prefix, error_at)
            hidden.append((label, body))
        env.src[port].send_nowait(burst)
        env.send(port, frames.build(station(0x208), station(0x302), length=100,
                                    payload=frames.filler(20 + n, 40)))
    await settle(env, 4_000)
    env.scoreboard()
    for label, body in hidden:
        where = [p for p in range(P["ALL_PORTS"]) if any(s.data == body for s in env.seen[p])]
        env.check(not where, f"frame in a burst with {label} reached ports {where}")
    count, _ = await env.read_counter(P["CEV_RX_DROP"], port)
    env.check(count == len(bursts), f"RX_DROP[{port}] = {count}, expected {len(bursts)}")
    await env.check_counters([("CEV_RX_OK", port), ("CEV_TX_OK", 8)])
    # the model does not predict RX_DROP, so each broken burst is allowed once
    slack = env.loose_slack()
    slack[("CEV_RX_DROP", port)] = (len(bursts), len(bursts))
    await env.check_all_counters(slack)
    env.finish()
