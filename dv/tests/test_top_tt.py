"""TT frames through the hold slots, the schedule and the launch gate, race
clones, and the redundancy filter with hold on an end-system port."""

from top_common import (HOST, ICYCLE_NS, P, add_tt_flow, am, bring_up, cocotb, cycle_now,
                        load_schedule, settle, station, tt_frame, wait_cycle_offset)

E = am.SchedEntry


@cocotb.test()
async def tt_schedule_and_launch(dut):
    env = await bring_up(dut, seed=21, budget=40_000)
    await add_tt_flow(env, 1, station(0x101), hold=1 << 8, win=(0, 5_000))
    await add_tt_flow(env, 2, station(0x102), hold=1 << 0, win=(0, 5_000))
    await add_tt_flow(env, 3, station(0x103), hold=1 << 0, host=True, win=(0, 5_000))
    await load_schedule(env, [E(8, 1, 0, 6_000), E(0, 2, 0, 4_000), E(0, 3, 0, 8_250)])
    c = cycle_now(env) + 1
    for i in range(3):
        await wait_cycle_offset(env, c + i, 500)
        period = (c + i) & 0xFF
        env.send(0, tt_frame(station(0x101), 100 + i, period, length=80 + i))
        env.send(8, tt_frame(station(0x102), 200 + i, period, length=300))
        env.send(HOST, tt_frame(station(0x103), 300 + i, period, length=64))
    # one cycle with no frame of the flows: a miss on ports 0 and 8
    await wait_cycle_offset(env, c + 4, 0)
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    await env.check_counters([("CEV_TT_MISS", 8), ("CEV_TT_MISS", 0),
                              ("CEV_FLOW_ACCEPT", 1), ("CEV_FLOW_ACCEPT", 2),
                              ("CEV_FLOW_ACCEPT", 3), ("CEV_TX_OK", 0), ("CEV_TX_OK", 8),
                              ("CEV_TX_OK", HOST)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def race_clones_and_duplicates(dut):
    env = await bring_up(dut, seed=22, budget=36_000)
    # flow 4 from port 0: held for port 8, raced at once to port 9
    await add_tt_flow(env, 4, station(0x104), hold=1 << 8, race=1 << 9, win=(0, 5_000))
    await load_schedule(env, [E(8, 4, 0, 7_500)])
    c = cycle_now(env) + 1
    for i in range(3):
        await wait_cycle_offset(env, c + i, 1_000)
        env.send(0, tt_frame(station(0x104), 7 + i, (c + i) & 0xFF))
        # the clone from the other path arrives later: a duplicate
        env.send(9, tt_frame(station(0x104), 7 + i, (c + i) & 0xFF, kind=P["KIND_CLONE"]))
    # a clone that arrives first is accepted and the later original is a duplicate
    await wait_cycle_offset(env, c + 3, 1_000)
    env.send(9, tt_frame(station(0x104), 10, (c + 3) & 0xFF, kind=P["KIND_CLONE"]))
    await wait_cycle_offset(env, c + 3, 2_500)
    env.send(0, tt_frame(station(0x104), 10, (c + 3) & 0xFF))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    await env.check_counters([("CEV_FLOW_ACCEPT", 4), ("CEV_FLOW_DUP", 4),
                              ("CEV_FLOW_STALE", 4), ("CEV_TX_OK", 9)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def filter_hold_on_end_system_port(dut):
    env = await bring_up(dut, seed=23, budget=40_000)
    es = 1 << 2
    await env.configure(port_es=es, port_hold=es)
    await add_tt_flow(env, 5, station(0x105), hold=es | (1 << 8), race=1 << 8,
                      win=(0, 8_000))
    await load_schedule(env, [E(2, 5, 0, 6_500, release=True), E(2, 5, 0, 9_000),
                              E(8, 5, 0, 8_500)])
    c = cycle_now(env) + 1
    for i in range(4):
        await wait_cycle_offset(env, c + i, 1_500)
        if i != 1:
            env.send(0, tt_frame(station(0x105), 20 + i, (c + i) & 0xFF))
        env.send(9, tt_frame(station(0x105), 20 + i, (c + i) & 0xFF, kind=P["KIND_CLONE"]))
    # a copy that arrives after the release time is sent by the dispatch
    await wait_cycle_offset(env, c + 4, 6_800)
    env.send(0, tt_frame(station(0x105), 24, (c + 4) & 0xFF))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    seqs = [s.data[16:18] for s in env.seen[2]]
    env.check(len(seqs) == len(set(seqs)), "end-system port got a sequence number twice")
    await env.check_counters([("CEV_TT_MISS", 2), ("CEV_FLOW_ACCEPT", 5), ("CEV_FLOW_DUP", 5)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def tt_frames_held_for_every_port_of_the_tt_mask(dut):
    env = await bring_up(dut, seed=24, budget=40_000)
    es = 1 << 2
    await env.configure(port_es=es, port_hold=es)
    # The reserved bits (once a hold mask) name other ports than the TT
    # mask, and must change nothing.
    flows = {6: (0, 1 << 8, 0), 7: (1, 1 << 8, 1 << 3), 8: (4, (1 << 8) | (1 << 3), 1 << 8),
             9: (5, es, 0)}
    for flow, (_, tt, reserved) in flows.items():
        await add_tt_flow(env, flow, station(0x100 + flow), hold=tt, reserved=reserved)
    for flow, (_, tt, reserved) in flows.items():
        for bank in (0, 1):
            result, word = await env.table(P["TBL_FLOW"], P["TBL_OP_READ"],
                                           (bank << P["FLOW_BANK_BIT"]) | flow, data=None)
            want = env.cfg.flows[bank][flow].word()
            env.check(result == P["TBL_OK"] and word & ((1 << P["FE_W"]) - 1) == want,
                      f"flow {flow} bank {bank} reads back {word:#x}, expected {want:#x}")
    await load_schedule(env, [E(8, 6, 0, 5_000), E(8, 7, 0, 5_500), E(8, 8, 0, 6_000),
                              E(3, 7, 0, 6_500), E(3, 8, 0, 8_000),
                              E(2, 9, 0, 5_000, release=True), E(2, 9, 0, 9_000)])
    c = cycle_now(env) + 1
    for i in range(3):
        await wait_cycle_offset(env, c + i, 2_000)
        for flow, (src, _, _) in flows.items():
            env.send(src, tt_frame(station(0x100 + flow), 40 + i, (c + i) & 0xFF, length=100))
    await wait_cycle_offset(env, c + 4, 0)
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    await env.check_counters([("CEV_FLOW_ACCEPT", f) for f in flows]
                             + [("CEV_TT_MISS", p) for p in (2, 3, 8)]
                             + [("CEV_TX_OK", p) for p in (2, 3, 8)])
    await env.check_all_counters(env.loose_slack())
    env.finish()
