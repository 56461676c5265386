"""Directed cases for cover points that the other top-level tests do not
reach: a core reset inside a frame to the host, and an RC frame held by
the PCF dispatch window."""

from cocotb.triggers import FallingEdge, RisingEdge, Timer

from top_common import (HOST, ICYCLE_NS, P, add_unicast, am, bring_up, cocotb, frames, settle,
                        station)
from sync_common import AW, CD, D, L, bring_up_sync, sync_config


async def restart_model(env):
    """The core reset cleared every table: the model starts again too."""
    env.model = type(env.model)(type(env.cfg)())
    env.cfg = env.model.cfg
    env.desc = {}
    await env.set_rate()
    await env.configure(icycle_len=ICYCLE_NS)


@cocotb.test()
async def core_reset_in_frame_to_host(dut):
    """A 1,500-byte frame from port 8 goes to the host, and the core reset
    comes after its first beat is taken. No beat is offered in reset (the
    AXI4-Stream rule for TVALID), the cut frame never reaches the host
    whole, and once the switch is ready again a frame to the host arrives
    as sent."""
    env = await bring_up(dut, seed=61, budget=30_000)
    dst = station(0x20A)
    await add_unicast(env, dst, 1 << HOST)
    env.send(8, frames.build(dst, station(0x308), payload=frames.filler(1, 40), length=1500),
             model=False)

    # first beat of the frame taken by the host
    for _ in range(20_000):
        await RisingEdge(dut.clk)
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value) and \
                not int(dut.m_axis_tlast.value):
            break
    else:
        raise AssertionError("the frame to the host never started")
    for _ in range(8):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    offered = 0
    for _ in range(40):
        await RisingEdge(dut.clk)
        offered += int(dut.m_axis_tvalid.value)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env.check(offered == 0, f"m_axis_tvalid high in {offered} cycles of the core reset")

    await env.wait_ready()
    await restart_model(env)
    env.check(not env.seen[HOST], f"{len(env.seen[HOST])} frames reached the host from the cut one")
    await add_unicast(env, dst, 1 << HOST)
    env.send(8, frames.build(dst, station(0x308), payload=frames.filler(2, 40), length=1500))
    await settle(env, 6_000)
    env.scoreboard(ports=[HOST])
    await env.check_all_counters()
    env.finish()


@cocotb.test()
async def rc_frame_held_by_pcf_window(dut):
    """Four masters keep the switch stable, and port 5 is a synchronization
    port in timely-block mode without a master. In each of two cycles one
    500-byte RC frame from port 8 is queued alone for port 5 about 3 us
    before the PCF dispatch window opens, too late to end before it. It
    must not start until the window has closed, and must then be sent
    whole before the next window."""
    cfg = sync_config(masters=0x0F, ports=0x0F | (1 << 5))
    env, run = await bring_up_sync(dut, seed=62, budget=int(9 * L / 2.778) + 20_000, cfg=cfg)
    for i in range(4):
        run.add_master(i, i)
    await run.enable()
    run.start_stable()
    run.start()
    await run.run_cycles(2)
    status = await run.check_state("before the RC frames: ")
    dst = station(0x1A5)
    flow = 45
    await add_unicast(env, dst, 1 << 5, klass=P["CLASS_RC"], flow=flow)
    for bank in (0, 1):
        await env.write_flow(bank, flow, am.FlowEntry(), rc=True)

    # switch cluster time less the environment's time
    t, cluster = await run.acc.cluster_sample()
    offset = cluster - t
    env.log.info("switch cluster time is the environment's time %+.1f ns", offset)
    length = 500
    wire = am.wire_ns(5, length, gap=0)
    sent = []
    for _ in range(2):
        n = int((env.cluster_ns() + offset) // L) + 1
        await env.wait_until(n * L - 3_500 - offset)
        rec = env.send(8, frames.build(dst, station(0x308), length=length,
                                       payload=frames.filler(n, 40)), model=False)
        sent.append((n, rec))
        await env.wait_until(n * L + 2 * D + AW + CD + 1_000 - offset)
    await run.run_cycles(1)
    await run.quiet()

    env.check(status & 7 == 6, f"the switch was not stable (SYNC_STATUS {status:#x}), so no "
                               f"dispatch window was published")
    seen = [s for s in env.seen[5] if len(s.data) == length]
    env.check(len(seen) == len(sent), f"{len(seen)} RC frames on port 5, {len(sent)} sent")
    for (n, rec), s in zip(sent, seen):
        env.check(s.data == rec["data"] and s.fcs_ok and not s.error,
                  f"cycle {n}: the RC frame on port 5 differs from the one sent")
        start = env.cluster_ns(s.start_ps) + offset
        opens, closes = n * L - AW // 2, n * L + 2 * D + AW + CD
        env.log.info("cycle %d: RC frame queued at %.0f, window %d to %d, started at %.0f", n,
                     rec["t_eof"] + offset, opens, closes, start)
        # the wire starts on a port clock edge, and the cluster time read has
        # 1 ns steps, so one port cycle is allowed
        env.check(start >= closes - 8,
                  f"cycle {n}: the RC frame started at {start:.0f} ns, inside or before the "
                  f"PCF dispatch window {opens} to {closes}")
        env.check(start + wire <= (n + 1) * L - AW // 2,
                  f"cycle {n}: the RC frame started at {start:.0f} ns and did not end before "
                  f"the next window opened at {(n + 1) * L - AW // 2}")
    env.finish()
