"""Protocol model cases that need many integration cycles: staggered
restarts and the clique bound, with the switch as compression master."""

from top_common import cocotb
import sync_model as sm
from sync_common import L, bring_up_sync, sync_config

CYCLE_CORE = int(L / 2.778) + 1


@cocotb.test()
async def sync_staggered_restart(dut):
    """Two masters power up after the other two have become tentative on
    their own coldstart, with a shorter listen time and three members needed
    to integrate, so they coldstart a second time line. The tentative ones
    follow the newer coldstart and every node ends stable on one time line."""
    cfg = sync_config(masters=0x0F, ports=0x0F, int_min=3)
    env, run = await bring_up_sync(dut, seed=120, budget=30 * CYCLE_CORE + 30_000, cfg=cfg)
    for i in range(4):
        run.add_master(i, i, clock0=977.0 * i if i < 2 else 4321.0 * i,
                       listen_extra=i if i < 2 else -1)
    await run.enable()
    run.power_up(idents=(0, 1))
    run.start()
    await run.run_cycles(3.2)
    run.power_up(idents=(2, 3))
    await run.run_cycles(20)
    env.log.info("switch model states %s", run.switch.states)
    env.log.info("masters %s", run.master_states())
    for a, b in run.pairs:
        env.check(a.state == sm.STABLE, f"master {a.id} ends {sm.STATE_NAMES[a.state]}, model "
                                        f"{sm.STATE_NAMES[b.state]}")
    seen = await run.acc.read(sm.reg("SEEN"))
    env.check(seen & 0xFFFF == 0xF, f"SYNC_SEEN {seen:#x}, expected every master in schedule")
    await run.check_state()
    await run.quiet()
    await run.check_counters(names=("SYNC_STATE", "SYNC_CLIQUE"))
    env.finish()


@cocotb.test()
async def sync_clique_bound(dut):
    """Two masters tentative on a second time line next to the switch and
    the other two: they leave it within three integration cycles and come
    back to the switch's time line, which never moves."""
    cfg = sync_config(masters=0x0F, ports=0x0F)
    env, run = await bring_up_sync(dut, seed=121, budget=16 * CYCLE_CORE + 30_000, cfg=cfg)
    for i in range(4):
        run.add_master(i, i)
    await run.enable()
    run.start_stable()
    run.start()
    await run.run_cycles(3)
    await run.check_state("integrated: ")
    t = env.cluster_ns()
    run.model_to_now()
    for a, b in run.pairs[2:]:
        for m in (a, b):
            m.goto(t, sm.TENTATIVE)
            m.set_cluster(t, m.cluster(t) + 3 * L / 4)
            m._realign(t)
    await run.run_cycles(3)
    for a, _ in run.pairs[2:]:
        left = [x for x, s in a.states if s == sm.LISTEN and x > t]
        env.check(left and left[0] - t <= 3 * L,
                  f"master {a.id} left the second time line after "
                  f"{(left[0] - t) / L if left else None} cycles, bound 3")
    await run.run_cycles(4)
    for a, _ in run.pairs:
        env.check(a.state == sm.STABLE, f"master {a.id} ends {sm.STATE_NAMES[a.state]}")
    seen = await run.acc.read(sm.reg("SEEN"))
    env.check(seen == 0xF, f"SYNC_SEEN {seen:#x}, expected every master in schedule")
    await run.check_state()
    await run.quiet()
    await run.check_counters(names=("SYNC_STATE", "SYNC_CLIQUE"))
    env.finish()
