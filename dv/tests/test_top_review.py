"""Cases of the second plan review that the design covers: a stalled host,
a waiting PCF before a launch, a late clone, the end-system race order and
an offset step while a PCF is stored."""

from cocotb.triggers import Timer

from top_common import (HOST, ICYCLE_NS, P, add_tt_flow, add_unicast, am, bring_up, cocotb,
                        cycle_now, frames, load_schedule, qtype, settle, station, tt_frame,
                        wait_cycle_offset)

E = am.SchedEntry


@cocotb.test()
async def stalled_host_keeps_pcf_flowing(dut):
    env = await bring_up(dut, seed=44, budget=22_000, pcf_to_host=1)
    env.stall_host(True)
    await add_unicast(env, 0xFFFFFFFFFFFF, (1 << 8) | (1 << 1), klass=P["CLASS_BE"])
    # more PCFs than the host's PCF queue holds
    for i in range(24):
        env.send(0, frames.pcf(station(0x400 + i % 16), icycle=i, sender=i % 16, ptype=3))
    await settle(env, 3_000)
    env.scoreboard(ports=[1, 8])
    await env.check_counters([("CEV_QUEUE_FULL", HOST * 4 + qtype("PCF")), ("CEV_TX_OK", 8),
                              ("CEV_TX_OK", 1)])
    # the model counts the frame in flight to the stalled host as sent; the
    # design counts it once its last beat is pushed, which the stall may hold
    slack = env.loose_slack()
    slack[("CEV_TX_OK", HOST)] = (-1, 0)
    await env.check_all_counters(slack)
    env.finish()


@cocotb.test()
async def waiting_pcf_does_not_delay_tt(dut):
    env = await bring_up(dut, seed=45, budget=30_000)
    await add_unicast(env, 0xFFFFFFFFFFFF, 1 << 1)
    await add_tt_flow(env, 85, station(0x185), hold=1 << 1, win=(0, 9_500))
    await load_schedule(env, [E(1, 85, 0, 6_000)])
    c = cycle_now(env) + 1
    for i in range(3):
        await wait_cycle_offset(env, c + i, 1_000)
        env.send(HOST, tt_frame(station(0x185), i, (c + i) & 0xFF))
        # a PCF that becomes ready just before the launch and would end after it
        await wait_cycle_offset(env, c + i, 6_000 - 700 + 100 * i)
        env.send(8, frames.pcf(station(0x410), icycle=c + i, sender=1))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def late_clone_keeps_its_source_period(dut):
    env = await bring_up(dut, seed=46, budget=30_000)
    await add_tt_flow(env, 86, station(0x186), hold=1 << 8, win=(1_000, 1_100), lag=0)
    await load_schedule(env, [E(8, 86, 0, 5_000)])
    c = cycle_now(env) + 1
    # the original of N is lost; its clone arrives after the window in the same period
    await wait_cycle_offset(env, c, 2_000)
    env.send(9, tt_frame(station(0x186), 5, c & 0xFF, kind=P["KIND_CLONE"]))
    await wait_cycle_offset(env, c + 1, 1_050)
    env.send(0, tt_frame(station(0x186), 6, (c + 1) & 0xFF))
    await settle(env, ICYCLE_NS)
    env.scoreboard()
    await env.check_counters([("CEV_TT_MISS", 8), ("CEV_FLOW_OVERDUE", 86),
                              ("CEV_FLOW_ACCEPT", 86), ("CEV_FLOW_LATE", 86)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def end_system_race_never_overtakes(dut):
    env = await bring_up(dut, seed=47, budget=36_000)
    es = 1 << 3
    await env.configure(port_es=es, qlim={(3, qtype("RACE")): 0})
    await add_tt_flow(env, 87, station(0x187), hold=es, lag=1, win=(0, 9_500))
    await load_schedule(env, [E(3, 87, 0, 6_000)])
    c = cycle_now(env) + 1
    await wait_cycle_offset(env, c, 5_000)
    env.send(9, tt_frame(station(0x187), 1, c & 0xFF, kind=P["KIND_CLONE"]))
    await wait_cycle_offset(env, c, 8_000)
    await env.configure(qlim={(3, qtype("RACE")): 0x40})
    await wait_cycle_offset(env, c + 1, 5_000)
    env.send(9, tt_frame(station(0x187), 2, (c + 1) & 0xFF, kind=P["KIND_CLONE"]))
    await settle(env, 2 * ICYCLE_NS)
    env.scoreboard()
    got = [int.from_bytes(s.data[16:18], "big") for s in env.seen[3]]
    env.check(got == [1, 2], f"end-system port 3 got {got}, expected [1, 2]")
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def offset_step_while_pcf_stored(dut):
    env = await bring_up(dut, seed=48, budget=40_000, port_shuffle=1 << 1)
    await add_unicast(env, 0xFFFFFFFFFFFF, 1 << 1)
    await add_unicast(env, station(0x201), 1 << 1)
    c = cycle_now(env) + 1
    # a long frame holds port 1 from late in cycle c + 1 into cycle c + 3
    await wait_cycle_offset(env, c, 7_000)
    env.send(0, frames.build(station(0x201), station(0x300), length=1518), model=False)
    # the step is armed at the start of c + 2 and applied in its middle
    await wait_cycle_offset(env, c + 1, 2_000)
    step = -500 * 65536
    await env.write("REG_TB_CORR_LO", step & 0xFFFFFFFF)
    await env.write("REG_TB_CORR_HI", (step >> 32) & 0xFFFFFFFF)
    await env.write("REG_TB_CORR_CTRL", 1)
    # the PCF waits behind the long frame across the correction point
    await wait_cycle_offset(env, c + 2, 500)
    env.send(8, frames.pcf(station(0x411), icycle=c + 2, sender=2, tc=12345 << 16),
             model=False)
    # the long frame leaves port 1 about 11 us after the PCF arrives
    await env.idle_sources()
    await Timer(ICYCLE_NS + 4_000, "ns")
    env.log.info("port 1 sent %s", env.seen[1])
    pcfs = [s for s in env.seen[1] if len(s.data) == P["PCF_LEN"]]
    env.check(len(pcfs) == 1, f"{len(pcfs)} PCFs seen on port 1")
    rec = env.sent[-1]
    if pcfs and "t_sof" in rec:
        residence = ((frames.tc_field(pcfs[0].data) - (12345 << 16)) % 2**64) / 65536
        seen = (pcfs[0].start_ps - env.sim_ps(rec["t_sof"])) / 1000
        env.log.info("PCF residence %.1f ns in the field, %.1f ns seen", residence, seen)
        env.check(seen > 5_000, f"the PCF waited only {seen:.1f} ns, so the step did not "
                                f"fall inside its residence")
        env.check(abs(residence - seen) <= 8 + 6.4 + 3, f"residence {residence:.1f} ns "
                  f"recorded across a -500 ns offset step, {seen:.1f} ns seen")
    await env.check_all_counters(env.loose_slack())
    env.finish()
