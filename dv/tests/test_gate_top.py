"""Synthesized netlist of the whole switch, from unknown registers."""

from cocotb.triggers import ClockCycles, FallingEdge, First, Timer
from cocotb.utils import get_sim_time

from top_common import (HOST, P, add_tt_flow, am, bring_up, cocotb, cycle_now,
                        load_schedule, settle, station, tt_frame, wait_cycle_offset)

E = am.SchedEntry

GATE_ICYCLE_NS = 5_000

GMII_PORTS = range(P["FIRST_XGMII_PORT"])
XGMII_PORTS = range(P["FIRST_XGMII_PORT"], P["FIRST_XGMII_PORT"] + 2)

# Control outputs that must be 0 or 1 once the resets are released
CONTROL_OUTPUTS = (
    [f"gmii{p}_tx_{s}" for p in GMII_PORTS for s in ("en", "er")]
    + [f"xgmii{p}_txc" for p in XGMII_PORTS]
    + ["s_axis_tready", "m_axis_tvalid",
       "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
       "irq"]
)

RESETS = ["rst_n"] + [f"gmii{p}_{s}_rst_n" for p in GMII_PORTS for s in ("rx", "tx")] \
    + [f"xgmii{p}_{s}_rst_n" for p in XGMII_PORTS for s in ("rx", "tx")]


def unknown_outputs(dut):
    bad = []
    for name in CONTROL_OUTPUTS:
        text = str(getattr(dut, name).value)
        if any(bit not in "01" for bit in text):
            bad.append(f"{name}={text}")
    return bad


async def watch_controls(dut, seen):
    """Sample every control output at each falling core clock edge from the
    last reset release on, and keep the first unknown found."""
    while str(dut.rst_n.value) != "0":
        await Timer(1, "ps")
    while not all(str(getattr(dut, name).value) == "1" for name in RESETS):
        await First(FallingEdge(dut.clk), Timer(1, "ns"))
    seen["released_ns"] = get_sim_time("ns")
    while True:
        await FallingEdge(dut.clk)
        seen["samples"] += 1
        bad = unknown_outputs(dut)
        if bad and not seen["unknown"]:
            seen["unknown"] = bad
            seen["at_ns"] = get_sim_time("ns")


async def progress(dut, seen):
    # A netlist runs slowly, so the log tells how far it has come
    while True:
        await Timer(2, "us")
        dut._log.info("%d samples, unknown outputs: %s", seen["samples"],
                      ", ".join(unknown_outputs(dut)) or "none")


@cocotb.test()
async def gate_reset_and_tt_traffic(dut):
    seen = {"samples": 0, "unknown": [], "released_ns": None, "at_ns": None}
    cocotb.start_soon(watch_controls(dut, seen))
    cocotb.start_soon(progress(dut, seen))
    # The shortest integration cycle keeps the run short on the netlist
    env = await bring_up(dut, seed=31, budget=30_000, icycle=GATE_ICYCLE_NS)
    dut._log.info("resets released at %s ns; %d control outputs checked each core cycle: %s",
                  seen["released_ns"], len(CONTROL_OUTPUTS), ", ".join(CONTROL_OUTPUTS))
    assert not seen["unknown"], f"unknown control outputs at {seen['at_ns']} ns: {seen['unknown']}"

    # TT flows into a 10G port, a 1G port and the host, launched by the schedule
    window = (0, 2_500)
    await add_tt_flow(env, 1, station(0x201), hold=1 << 8, win=window)
    await add_tt_flow(env, 2, station(0x202), hold=1 << 0, win=window)
    await add_tt_flow(env, 3, station(0x203), hold=1 << 0, host=True, win=window)
    await load_schedule(env, [E(8, 1, 0, 2_000), E(0, 2, 0, 1_800), E(0, 3, 0, 3_500)])
    cycle = cycle_now(env) + 1
    await wait_cycle_offset(env, cycle, 300)
    period = cycle & 0xFF
    env.send(0, tt_frame(station(0x201), 40, period, length=90))
    env.send(8, tt_frame(station(0x202), 50, period, length=100))
    env.send(HOST, tt_frame(station(0x203), 60, period, length=64))
    await settle(env, GATE_ICYCLE_NS)
    await ClockCycles(dut.clk, 16)
    env.scoreboard()
    await env.check_counters([("CEV_FLOW_ACCEPT", 1), ("CEV_FLOW_ACCEPT", 2),
                              ("CEV_FLOW_ACCEPT", 3), ("CEV_TX_OK", 0), ("CEV_TX_OK", 8),
                              ("CEV_TX_OK", HOST)])
    env.finish()

    dut._log.info("%d samples of the control outputs", seen["samples"])
    assert seen["samples"] > 0, "the control outputs were never sampled"
    assert not seen["unknown"], f"unknown control outputs at {seen['at_ns']} ns: {seen['unknown']}"
