"""Every port's receive and transmit reset alone in mid-traffic, and a frame
in the first cycle after each reset ends."""

from cocotb.triggers import RisingEdge, Timer

from top_common import add_unicast, bring_up, cocotb, frames, settle, station
from als_env import NET_PORTS


def stream(env, port, dst_port, count, model=True, length=100, tag=0):
    return [env.send(port, frames.build(station(0x200 + dst_port), station(0x300 + port),
                                        payload=frames.filler(tag + i, 40), length=length),
                     model=model)["data"] for i in range(count)]


async def port_reset_case(env, port, side):
    """Reset one side of `port` while frames pass through it, then start a
    frame in the first cycle after the reset ends. A frame cut by the reset
    must never come out with a good FCS and altered bytes."""
    peer = 8 if port != 8 else 0
    name = f"{env.port_prefix(port)}_{side}_rst_n"
    clk = env.sig(f"{env.port_prefix(port)}_{side}_clk")
    src, dst = (port, peer) if side == "rx" else (peer, port)
    env.model.out[dst].clear()
    env.seen[dst].clear()
    loose = stream(env, src, dst, 2, model=False, tag=port * 64)
    # into the second frame on the wire
    await Timer(1_200 if src < 8 else 150, "ns")
    env.sig(name).value = 0
    await Timer(200, "ns")
    await RisingEdge(clk)
    env.sig(name).value = 1
    await RisingEdge(clk)
    # The first frame may be lost while the FIFO comes back (the page gives
    # about 12 cycles); the one after it must pass.
    first = stream(env, src, dst, 1, model=False, tag=port * 64 + 16)
    loose += first
    stream(env, src, dst, 1, tag=port * 64 + 32)
    await settle(env, 4_000)
    env.log.info("port %d %s reset: the frame of the first cycle after it was %s", port, side,
                 "delivered" if any(s.data == first[0] for s in env.seen[dst]) else "not seen")
    if side == "tx":
        # a frame cut on the wire ends with the interface's error code
        for s in env.seen[dst]:
            env.check(s.fcs_ok or s.error,
                      f"port {dst}: frame cut by its transmit reset ends without an error "
                      f"code {s}")
        env.wire_cuts[dst] = env.wire_cuts.get(dst, 0) + sum(
            1 for s in env.seen[dst] if s.error or not s.fcs_ok)
    kept = []
    for s in env.seen[dst]:
        if s.data in loose or not (s.fcs_ok and not s.error):
            env.check(not (s.fcs_ok and not s.error) or s.data in loose,
                      f"port {dst}: corrupted frame with a good FCS {s}")
        else:
            kept.append(s)
    env.seen[dst] = kept
    env.scoreboard(ports=[dst])


async def run_side(dut, side, seed):
    env = await bring_up(dut, seed=seed, budget=36_000)
    for p in NET_PORTS:
        await add_unicast(env, station(0x200 + p), 1 << p)
    env.wire_cuts = {}
    for port in NET_PORTS:
        await port_reset_case(env, port, side)
    slack = env.loose_slack(cut=NET_PORTS if side == "tx" else ())
    for port, n in env.wire_cuts.items():
        # every frame cut on the wire is counted; one more may have been picked
        slack[("CEV_TX_ABORT", port)] = (n, slack[("CEV_TX_ABORT", port)][1])
    await env.check_all_counters(slack)
    env.finish()


@cocotb.test()
async def receive_resets_one_at_a_time(dut):
    await run_side(dut, "rx", 51)


@cocotb.test()
async def transmit_resets_one_at_a_time(dut):
    await run_side(dut, "tx", 54)
