"""Two hops: an upstream switch, played by the reference model, feeds port 8.
Its clones are lost on the way, and the switch under test regenerates them
from the originals."""

from top_common import (ICYCLE_NS, P, add_tt_flow, am, bring_up, cocotb, cycle_now, frames,
                        load_schedule, settle, station, tt_frame)

E = am.SchedEntry


@cocotb.test()
async def lost_clone_is_regenerated(dut):
    env = await bring_up(dut, seed=71, budget=36_000)
    flow = 90
    dst = station(0x190)
    # switch under test: originals from port 8 are raced to port 9 and held for port 0
    await add_tt_flow(env, flow, dst, hold=1 << 0, race=1 << 9, lag=1, win=(0, 9_500))
    await load_schedule(env, [E(0, flow, 0, 4_500)])

    # upstream switch: end system on its port 1, race and dispatch on its port 8
    up_cfg = am.Config()
    up_cfg.icycle_len = env.cfg.icycle_len
    up_cfg.tt_en = True
    up_cfg.hash.insert(am.HashEntry(dst, klass=P["CLASS_TT"], mask=1 << 8, flow=flow))
    up_cfg.flows[0][flow] = am.FlowEntry(win_start=0, win_end=9_500, tt_mask=1 << 8,
                                         race_mask=1 << 8, hold_mask=1 << 8)
    up_cfg.sched[0] = [E(8, flow, 0, 7_500)]
    upstream = am.SwitchModel(up_cfg)
    c = cycle_now(env) + 1
    upstream.now = c * env.cfg.icycle_len
    for i in range(4):
        t = (c + i) * env.cfg.icycle_len + 500
        upstream.receive(1, tt_frame(dst, 500 + i, (c + i) & 0xFF), t)
    upstream.run_until((c + 5) * env.cfg.icycle_len)
    hop = sorted(upstream.out[8], key=lambda x: x.start)
    env.check(len(hop) == 8, f"upstream model sent {len(hop)} copies, expected 8")
    for copy in hop:
        if copy.launch is None:
            continue                    # the clone is lost between the hops
        await env.wait_until(copy.start)
        env.send(8, copy.data)
    await settle(env, 2 * ICYCLE_NS)
    env.scoreboard()
    clones = [s for s in env.seen[9] if frames.parse(s.data).kind == P["KIND_CLONE"]]
    env.check(len(clones) == 4, f"{len(clones)} regenerated clones on port 9, expected 4")
    await env.check_counters([("CEV_FLOW_ACCEPT", flow), ("CEV_TT_MISS", 0)])
    await env.check_all_counters(env.loose_slack())
    env.finish()
