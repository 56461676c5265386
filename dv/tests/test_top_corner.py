"""The requirements' corner cases that need no synchronization unit."""

from top_common import (HOST, ICYCLE_NS, P, add_tt_flow, add_unicast, am, bring_up, cocotb,
                        cycle_now, frames, load_schedule, qtype, settle, station, tt_frame,
                        wait_cycle_offset)

E = am.SchedEntry


@cocotb.test()
async def previous_clone_after_original_across_wrap(dut):
    env = await bring_up(dut, seed=41, budget=30_000)
    await env.configure(seq_window=4)
    await add_tt_flow(env, 80, station(0x180), hold=1 << 8, race=1 << 9, win=(0, 9_500))
    await load_schedule(env, [E(8, 80, 0, 9_500)])
    c = cycle_now(env) + 1
    await wait_cycle_offset(env, c, 1_000)
    env.send(0, tt_frame(station(0x180), 65534, c & 0xFF))
    await wait_cycle_offset(env, c + 1, 1_000)
    # the original of 65535 is lost; its clone comes after the original of 0
    env.send(0, tt_frame(station(0x180), 0, (c + 1) & 0xFF))
    await wait_cycle_offset(env, c + 1, 3_000)
    env.send(1, tt_frame(station(0x180), 65535, c & 0xFF, kind=P["KIND_CLONE"]))
    await wait_cycle_offset(env, c + 2, 1_000)
    env.send(1, tt_frame(station(0x180), 1, (c + 2) & 0xFF, kind=P["KIND_CLONE"]))
    env.send(0, tt_frame(station(0x180), 1, (c + 2) & 0xFF))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    await env.check_counters([("CEV_FLOW_STALE", 80), ("CEV_FLOW_DUP", 80),
                              ("CEV_FLOW_ACCEPT", 80)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def bank_switch_with_dispatches_pending(dut):
    env = await bring_up(dut, seed=42, budget=60_000, cluster_log2=1)
    await add_tt_flow(env, 81, station(0x181), hold=(1 << 0) | (1 << 8), win=(0, 4_500),
                      banks=(1,))
    # the new bank moves the window and the dispatch times together
    await add_tt_flow(env, 82, station(0x182), hold=1 << 8, win=(0, 4_500), banks=(1,))
    await env.write_flow(0, 81, am.FlowEntry(win_start=2_000, win_end=7_500, tt_mask=1 << 0))
    await env.write_flow(0, 82, am.FlowEntry(win_start=2_000, win_end=7_500, tt_mask=1 << 8))
    await load_schedule(env, [E(0, 81, 0, 9_950), E(8, 81, 1, 100), E(8, 82, 1, 9_900),
                              E(0, 81, 1, 9_950)])
    await env.write_schedule(0, [E(0, 81, 0, 8_500), E(8, 82, 0, 9_000), E(0, 81, 1, 8_500)])
    span = 2
    c = cycle_now(env)
    c = (c // span + 1) * span
    for i in range(2 * span):
        await wait_cycle_offset(env, c + i, 2_500)
        env.send(HOST, tt_frame(station(0x181), 10 + i, (c + i) & 0xFF))
        env.send(HOST, tt_frame(station(0x182), 40 + i, (c + i) & 0xFF))
        if i == 1:
            # request in the last moments of the cluster cycle, with launches
            # of this cycle still pending
            await wait_cycle_offset(env, c + i, 9_850)
            await env.switch_bank()
    await settle(env, 2 * ICYCLE_NS)
    env.scoreboard()
    status = await env.read("REG_SC_STATUS")
    env.check(status & 1 == 0, f"bank after the switch is {status & 1}, expected 0")
    await env.check_counters([("CEV_TT_MISS", 0), ("CEV_TT_MISS", 8),
                              ("CEV_FLOW_WINDOW", 81), ("CEV_FLOW_WINDOW", 82)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def buffer_full_of_best_effort_with_tt_reserved(dut):
    env = await bring_up(dut, seed=43, budget=45_000)
    blocked = list(range(1, 8))
    for p in blocked:
        await env.block_tx(p)
    await add_unicast(env, station(0x2FF), sum(1 << p for p in blocked))
    await env.configure(qlim={(p, qtype("BE")): 0xFFF for p in blocked})
    await env.write("REG_QUOTA_BASE", 0x800, index=P["CLASS_BE"])
    env.cfg.quota[P["CLASS_BE"]] = 0x800
    await add_tt_flow(env, 83, station(0x183), hold=1 << 9, win=(0, 9_500))
    await add_tt_flow(env, 84, station(0x184), hold=1 << 8, win=(0, 9_500))
    await load_schedule(env, [E(9, 83, 0, 9_000), E(8, 84, 0, 9_500)])
    # best effort from the host and both 10G ports fills the buffer behind
    # the ports held in transmit reset
    for p, count in ((HOST, 30), (8, 25), (9, 25)):
        for i in range(count):
            env.send(p, frames.build(station(0x2FF), station(0x300 + p), length=1500,
                                     payload=frames.filler(p * 100 + i, 40)))
    await env.idle_sources()
    c = cycle_now(env) + 1
    for i in range(3):
        await wait_cycle_offset(env, c + i, 4_000)
        env.send(8, tt_frame(station(0x183), i, (c + i) & 0xFF, length=1000))
        env.send(0, tt_frame(station(0x184), i, (c + i) & 0xFF, length=200))
    await settle(env, ICYCLE_NS)
    env.model.run_until(env.cluster_ns())
    free = await env.read("REG_FREE_CELLS")
    env.check(free == env.model.free_cells(),
              f"FREE_CELLS {free} with the buffer full of best effort, "
              f"model {env.model.free_cells()}")
    env.scoreboard(ports=[8, 9])
    await env.check_counters([("CEV_FLOW_ACCEPT", 83), ("CEV_FLOW_ACCEPT", 84),
                              ("CEV_TT_MISS", 8), ("CEV_TT_MISS", 9),
                              ("CEV_RX_NOCELL", P["CLASS_BE"]), ("CEV_RX_NOCELL", P["CLASS_TT"]),
                              ("CEV_RX_OK", 8), ("CEV_RX_OK", 9), ("CEV_RX_OK", HOST)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


def class_labels(env, port):
    """Class label of every frame seen on port, in wire order, from the
    model's copy with the same bytes."""
    left = list(env.model.out[port])
    labels = []
    for s in env.seen[port]:
        match = next((c for c in left if env._same(c, s)), None)
        if match is None:
            labels.append("?")
            continue
        left.remove(match)
        labels.append(match.label)
    return labels


async def wait_ns(env, ns):
    await env.wait_until(env.cluster_ns() + ns)


def queue_every_class(env, source, tag, seq):
    """Two best-effort, two RC, one race and two PCF copies for port 3, sent
    from `source` in the reverse of the egress order."""
    for i in range(2):
        env.send(source, frames.build(station(0x1B0), station(0x300 + source), length=200,
                                      payload=frames.filler(tag + i, 40)))
    for i in range(2):
        env.send(source, frames.build(station(0x1B1), station(0x300 + source), length=120,
                                      payload=frames.filler(tag + 10 + i, 40)))
    c = cycle_now(env)
    env.send(source, tt_frame(station(0x1B2), seq, c & 0xFF, length=90))
    for i in range(2):
        env.send(source, frames.pcf(station(0x300 + source), icycle=tag + i, sender=i,
                                    dst=station(0x1B3)))


@cocotb.test()
async def egress_takes_classes_in_order(dut):
    env = await bring_up(dut, seed=44, budget=60_000, cluster_log2=1)
    port = 3
    await add_unicast(env, station(0x1B0), 1 << port)
    await add_unicast(env, station(0x1B1), 1 << port, klass=P["CLASS_RC"])
    await add_tt_flow(env, 85, station(0x1B2), hold=0, race=1 << port)
    await add_unicast(env, station(0x1B3), 1 << port)
    await add_unicast(env, station(0x1B4), 1 << port)
    await add_tt_flow(env, 86, station(0x1B5), hold=1 << port, k=1, win=(0, 9_500))
    want = ["PCF", "PCF", "RACE", "RC", "RC", "BE", "BE"]

    def compare(label, mark, expected):
        got = class_labels(env, port)[mark[0]:]
        model = [c.label for c in env.model.out[port]][mark[1]:]
        env.log.info("port %d %s: %s", port, label, got)
        env.check(got == expected and model == expected,
                  f"port {port} {label} sent {got}, model {model}, expected {expected}")

    def mark():
        return len(env.seen[port]), len(env.model.out[port])

    # held in transmit reset while every class queues, then let go
    await env.block_tx(port)
    queue_every_class(env, 8, 0, seq=0)
    await env.idle_sources()
    await wait_ns(env, 2_000)
    await env.block_tx(port, False)
    await settle(env, ICYCLE_NS)
    compare("after its transmit reset", (0, 0), want)

    # held by a long frame on the wire instead
    before = mark()
    env.send(9, frames.build(station(0x1B4), station(0x309), length=1500,
                             payload=frames.filler(99, 40)))
    await wait_ns(env, 3_000)
    queue_every_class(env, 8, 100, seq=1)
    await settle(env, ICYCLE_NS)
    compare("behind a long frame", before, ["BE"] + want)

    # The guard takes the long frame's end 300 ns before a launch, so the
    # PCFs fail it and the waiting launch request goes first. The flow's
    # period and the cluster cycle are two integration cycles, so no other
    # launch of the port falls in the long frame.
    await load_schedule(env, [E(port, 86, 1, 6_000)])
    c = (cycle_now(env) + 2) & ~1
    launch = (c + 1) * ICYCLE_NS + 6_000
    guard_end = env.cfg.commit_ns + P["EG_START_NS"] + am.guard_wire_ns(port, 1500)
    before = mark()
    await env.wait_until(launch - 300 - guard_end - am.frame_ns(9, 1500))
    env.send(9, frames.build(station(0x1B4), station(0x309), length=1500,
                             payload=frames.filler(98, 40)))
    await wait_ns(env, 3_000)
    queue_every_class(env, 8, 200, seq=2)
    await wait_cycle_offset(env, c, 1_000)
    env.send(0, tt_frame(station(0x1B5), 0, c & 0xFF))
    await settle(env, ICYCLE_NS)
    compare("with a launch 300 ns after a long frame", before, ["BE", "TT"] + want)

    env.scoreboard()
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def vlan_key_uses_all_twelve_bits(dut):
    env = await bring_up(dut, seed=45, budget=30_000, flood={8: 1 << 3})
    first = station(0x1C0)
    second = station(0x1C1)
    # one address under VID 5 and VID 0x105, inserted in both orders
    await add_unicast(env, first, 1 << 1, vid=0x005)
    await add_unicast(env, first, 1 << 2, vid=0x105)
    await add_unicast(env, second, 1 << 5, vid=0x105)
    await add_unicast(env, second, 1 << 4, vid=0x005)
    cases = [(first, 0x105, 2), (first, 0x005, 1), (first, 0x305, 3), (first, None, 3),
             (second, 0x005, 4), (second, 0x105, 5), (second, 0x905, 3)]
    sent = []
    for n, (dst, vid, port) in enumerate(cases):
        data = frames.build(dst, station(0x308), vid=vid, length=100,
                            payload=frames.filler(n, 40))
        env.send(8, data)
        sent.append((data, vid, port))
    await settle(env, 4_000)
    env.scoreboard()
    for data, vid, port in sent:
        reached = [p for p in range(P["ALL_PORTS"]) if any(s.data == data for s in env.seen[p])]
        modelled = [p for p in range(P["ALL_PORTS"])
                    if any(c.data == data for c in env.model.out[p])]
        env.check(reached == [port] and modelled == [port],
                  f"frame with VID {vid} to {data[:6].hex()} reached {reached}, "
                  f"model {modelled}, expected [{port}]")
    await env.check_counters([("CEV_LOOKUP_MISS", 8)])
    await env.check_all_counters(env.loose_slack())
    env.finish()
