"""Directed cases for cover points that the other top-level tests do not
reach: a core reset inside a frame to the host."""

from cocotb.triggers import FallingEdge, RisingEdge, Timer

from top_common import HOST, ICYCLE_NS, add_unicast, bring_up, cocotb, frames, settle, station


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
