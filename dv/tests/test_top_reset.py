"""Core reset in mid-traffic, then a register access and a host frame in the
first cycle after it ends."""

from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from top_common import HOST, ICYCLE_NS, add_unicast, am, bring_up, cocotb, frames, settle, station
from als_env import CORE_PS, H
from test_top_regs import OKAY, after_release, raw_access


def stream(env, port, dst_port, count, model=True, length=200, tag=0):
    for i in range(count):
        env.send(port, frames.build(station(0x200 + dst_port), station(0x300 + port),
                                    payload=frames.filler(tag + i, 40), length=length),
                 model=model)


def integrity(env, port):
    """A frame cut by a reset must carry an error; none may be altered with
    a good FCS."""
    known = {r["data"] for r in env.sent}
    for s in env.seen[port]:
        if s.fcs_ok and not s.error:
            env.check(s.data in known, f"port {port}: corrupted frame with a good FCS {s}")


async def restart_model(env):
    """The core reset cleared every table: the model starts again too."""
    env.model = type(env.model)(type(env.cfg)())
    env.cfg = env.model.cfg
    env.desc = {}
    await env.set_rate()
    await env.configure(icycle_len=ICYCLE_NS)


@cocotb.test()
async def core_reset_in_mid_traffic(dut):
    env = await bring_up(dut, seed=52, budget=30_000)
    for p in (0, 8):
        await add_unicast(env, station(0x200 + p), 1 << p)
    stream(env, 0, 8, 3, model=False)
    stream(env, 8, 0, 10, model=False)
    await Timer(2_000, "ns")
    dut.rst_n.value = 0
    await Timer(200, "ns")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    # a register access in the first cycle after the reset ends
    value = await env.read("REG_ID")
    env.check(value == H["RST_ID"], f"ID read right after core reset: {value:#x}")
    await env.idle_sources()
    await Timer(1_000, "ns")
    for p in (0, 8):
        integrity(env, p)
    # a frame cut on the wire ends in error and is counted once the clear ends
    cuts = {p: sum(1 for s in env.seen[p] if s.error or not s.fcs_ok) for p in (0, 8)}
    await env.wait_ready()
    await restart_model(env)
    for p in (0, 8):
        env.seen[p].clear()
        await add_unicast(env, station(0x200 + p), 1 << p)
    stream(env, 0, 8, 2, tag=100)
    stream(env, 8, 0, 2, tag=200)
    stream(env, HOST, 8, 2, tag=300)
    await settle(env, 6_000)
    env.scoreboard(ports=[0, 8])
    await env.check_all_counters({("CEV_TX_ABORT", p): (n, n) for p, n in cuts.items()})
    env.finish()


@cocotb.test()
async def host_frame_in_first_cycle_after_core_reset(dut):
    env = await bring_up(dut, seed=53, budget=24_000)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    env.check(int(dut.s_axis_tready.value) == 0,
              "s_axis_tready high before sys_ready after a core reset")
    # offered in the first cycle after the reset; flooded once the core is ready
    env.send(HOST, frames.build(station(0x208), station(0x30A), length=100), model=False)
    await env.wait_ready()
    await restart_model(env)
    await Timer(3_000, "ns")
    env.check(env.src[HOST].count() == 0, "host frame offered during the clear never taken")
    env.check(len(env.seen[8]) == 1, f"{len(env.seen[8])} copies of the host frame on port 8, "
                                     f"expected one flooded copy")
    # the host frame came in after the model restarted: one flooded frame
    flooded = {("CEV_TX_OK", q): (1, 1) for q in am.ports_of(env.cfg.flood[HOST])}
    flooded.update({("CEV_RX_OK", HOST): (1, 1), ("CEV_LOOKUP_MISS", HOST): (1, 1)})
    await env.check_all_counters(flooded)
    env.finish()


# Release times of rst_n within the core clock period, in ps after a rising edge
RELEASE_PHASES = (("just before an edge", CORE_PS - 20), ("just after an edge", 20),
                  ("mid-cycle", CORE_PS // 2))


@cocotb.test()
async def core_reset_released_at_any_phase(dut):
    """rst_n released just before a clock edge, just after one and
    mid-cycle, in mid-traffic, with an AXI4-Lite read and write offered in
    the first cycle after the release. The core leaves reset at the second
    edge after the release, so both are taken one cycle later than in
    normal operation; the write lands and the read returns the reset
    value. Frames then pass once the core is ready."""
    env = await bring_up(dut, seed=55, budget=60_000)
    mac_lo, seq_window = H["REG_SWITCH_MAC_LO"], H["REG_SEQ_WINDOW"]
    control = await raw_access(env, seq_window, mac_lo, 0x0BADF00D)
    env.check(control.get("rdata") == H["RST_SEQ_WINDOW"] and control.get("bresp") == OKAY,
              f"normal operation: {control}")
    for round_index, (label, phase_ps) in enumerate(RELEASE_PHASES):
        tag = 64 * round_index
        await env.write("REG_SEQ_WINDOW", 0x20)
        for p in (0, 8):
            await add_unicast(env, station(0x200 + p), 1 << p)
        stream(env, 0, 8, 3, model=False, tag=tag)
        stream(env, 8, 0, 10, model=False, tag=tag + 16)
        await Timer(2_000, "ns")
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 8)
        await RisingEdge(dut.clk)
        await Timer(phase_ps, "ps")
        dut.rst_n.value = 1
        written = 0x5A000000 | (round_index << 8) | phase_ps & 0xFF
        out = await raw_access(env, seq_window, mac_lo, written)
        env.log.info("%s (%d ps after the edge): %s", label, phase_ps, out)
        env.check(out.get("rresp") == OKAY and out.get("rdata") == H["RST_SEQ_WINDOW"],
                  f"{label}: SEQ_WINDOW read {out.get('rdata')} ({out.get('rresp')}) in the "
                  f"first cycle, expected the reset value {H['RST_SEQ_WINDOW']:#x}")
        env.check(out.get("bresp") == OKAY, f"{label}: write answered {out.get('bresp')}")
        after_release(env, label, out, control)
        value = await env.read("REG_SWITCH_MAC_LO")
        env.check(value == written, f"{label}: SWITCH_MAC_LO {value:#x} after writing "
                                    f"{written:#x} in the first cycle")
        await env.write("REG_SWITCH_MAC_LO", H["RST_SWITCH_MAC_LO"])
        await env.idle_sources()
        await Timer(1_000, "ns")
        for p in (0, 8):
            integrity(env, p)
        cuts = {p: sum(1 for s in env.seen[p] if s.error or not s.fcs_ok) for p in (0, 8)}

        # traffic once the core is ready
        await env.wait_ready()
        await restart_model(env)
        for p in (0, 8):
            env.seen[p].clear()
            await add_unicast(env, station(0x200 + p), 1 << p)
        stream(env, 0, 8, 2, tag=tag + 32)
        stream(env, 8, 0, 2, tag=tag + 40)
        stream(env, HOST, 8, 2, tag=tag + 48)
        await settle(env, 6_000)
        env.scoreboard(ports=[0, 8])
        await env.check_all_counters({("CEV_TX_ABORT", p): (n, n) for p, n in cuts.items()})
    env.finish()
