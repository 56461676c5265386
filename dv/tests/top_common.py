"""Set-ups shared by the top-level tests."""

import cocotb
from cocotb.triggers import ClockCycles

from als_env import AlsEnv, HOST, target_line  # noqa: F401  (puts the model on the path)
import als_model as am  # noqa: E402
import frames  # noqa: E402
from vh import P  # noqa: E402

# Shortened integration cycle for simulation
ICYCLE_NS = 10_000

SRC_ES = "02:00:00:00:01:00"


def station(n):
    return f"02:00:00:00:{(n >> 8) & 0xFF:02x}:{n & 0xFF:02x}"


def qtype(name):
    return P["QTYPE_" + name]


async def bring_up(dut, seed=1, budget=30_000, icycle=ICYCLE_NS, cluster_log2=0, **regs):
    env = AlsEnv(dut, seed=seed)
    await env.start(budget_cycles=budget)
    await env.configure(icycle_len=icycle, cluster_log2=cluster_log2, **regs)
    return env


async def add_unicast(env, dst, mask, klass=P["CLASS_BE"], flow=None, reason=0, vid=0):
    await env.insert_hash(am.HashEntry(dst, vid=vid, klass=klass, mask=mask, flow=flow,
                                       reason=reason))


async def add_tt_flow(env, flow, dst, hold, race=0, host=False, k=0, lag=0,
                      win=(0, ICYCLE_NS - 1), banks=(0, 1), max_len=P["MAX_FRAME_STORED"],
                      reserved=0):
    """A TT flow whose copies wait in the hold slot for ports `hold`, the
    network ports of its TT mask."""
    mask = hold | ((1 << HOST) if host else 0)
    await env.insert_hash(am.HashEntry(dst, klass=P["CLASS_TT"], mask=mask, flow=flow))
    for bank in banks:
        await env.write_flow(bank, flow, am.FlowEntry(
            max_len=max_len, win_start=win[0], win_end=win[1], period_log2=k, lag=lag,
            tt_mask=mask, race_mask=race, reserved=reserved))


async def load_schedule(env, entries, tt_on=True):
    """Write the schedule into the inactive bank and switch to it while TT is
    off, then turn TT on. Returns the integration cycle of the switch."""
    bank = env.cfg.bank_active ^ 1
    await env.write_schedule(bank, entries)
    await env.write("REG_SC_CTRL", 1 << env_bit("SC_CTRL_SWITCH_BIT"))
    for _ in range(400):
        status = await env.read("REG_SC_STATUS")
        if not (status >> env_bit("SC_STATUS_PENDING_BIT")) & 1 and \
                (status & 1) == bank:
            break
        await ClockCycles(env.dut.clk, 100)
    else:
        raise AssertionError("schedule bank switch never happened")
    env.model.run_until(env.cluster_ns())
    env.cfg.bank_active = bank
    env.cfg.bank_switch_cycle = None
    if tt_on:
        await env.enable_tt(True)


def env_bit(name):
    from als_env import H
    return H[name]


def tt_frame(dst, seq, period, kind=P["KIND_ORIGINAL"], length=100, src=SRC_ES):
    return frames.build(dst, src, etype=0x88D7, tag=(kind, period, seq),
                        payload=frames.filler(seq, length), length=length)


def cycle_now(env):
    return int(env.cluster_ns() // env.cfg.icycle_len)


async def wait_cycle_offset(env, cycle, offset_ns):
    await env.wait_until(cycle * env.cfg.icycle_len + offset_ns)


async def settle(env, ns=ICYCLE_NS, leave=None):
    """Ends as soon as the traffic the model holds has arrived, at most ns
    after the model's own end of traffic; leave names ports ({port: reason})
    that may keep frames."""
    await env.settle(max_ns=ns, leave=leave)


def report(env):
    env.finish()


__all__ = ["cocotb", "am", "frames", "P", "HOST", "target_line"]
