"""Set-ups shared by the synchronization tests: the switch configuration,
masters on ports, a model of the same network run alongside, and the
comparisons of the switch's counters, states and log with the model."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

from als_env import CORE_PS, rate_word
from top_common import ICYCLE_NS, bring_up
import sync_model as sm
from sync_masters import MasterBench, SyncAccess
from vh import P

# Timing parameters of the synchronization tests. D covers the residence of
# a PCF relayed from one 1G port to another (about 0.6 us of frame and the
# switch's latency). The specification's limits hold:
# D + 3*AW/2 + CD = 2,300 < L/4 = 2,500 and 2*D + AW + CD = 3,600 < L/2.
L = ICYCLE_NS
D = 1_500
AW = 400
CD = 200

# The precision limit for the drift test. Two clocks that drift 100 ppm in
# opposite directions part by 2 * 100e-6 * L in one integration cycle
# between corrections. Every master reads the compressed frame with the
# error of its transparent clock, which is exact to one port cycle (8 ns at
# 1G), so two masters can differ by two port cycles after their
# corrections. The cluster time register has a resolution of 1 ns.
RHO = 100e-6
PORT_CYCLE_NS = 8.0


def precision_limit(icycle=L):
    return 2 * PORT_CYCLE_NS + 2 * RHO * icycle + 1.0


def sync_config(masters=0xF, ports=0xFF, **kw):
    cfg = sm.SyncConfig()
    cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay = L, D, AW, CD
    cfg.en = cfg.cm = cfg.corr_en = True
    cfg.members = masters
    cfg.ports = ports
    cfg.listen, cfg.tentative, cfg.stable = 2, 3, 2
    cfg.int_min = cfg.sync_min = 2
    cfg.tb_rate = rate_word(CORE_PS)
    for k, v in kw.items():
        setattr(cfg, k, v)
    assert cfg.limits_ok(), "test parameters break the specification's limits"
    return cfg


def master_config(cfg):
    return sm.MasterConfig(cfg.icycle_len, cfg.max_delay, cfg.accept, cfg.comp_delay,
                           int_min=cfg.int_min, sync_min=cfg.sync_min, listen=cfg.listen,
                           tentative=cfg.tentative, stable=cfg.stable, domain=cfg.domain,
                           priority=cfg.priority, cm_id=cfg.own)


class SyncRun:
    """A switch with masters, and the same network in the model."""

    def __init__(self, env, cfg):
        self.env = env
        self.cfg = cfg
        self.acc = SyncAccess(env)
        self.bench = MasterBench(env)
        self.model_cfg = sm.SyncConfig()
        self.model_cfg.__dict__.update(cfg.__dict__)
        self.model_cfg.sender_ports = list(cfg.sender_ports)
        self.switch = sm.SyncSwitch(self.model_cfg)
        self.net = sm.Network({"dut": self.switch})
        self.pairs = []                    # (bench master, model master)

    def add_master(self, ident, port, ppm=0.0, clock0=0.0, send_delay=0.0, listen_extra=None):
        mc = master_config(self.cfg)
        a = sm.Master(ident, mc, ppm=ppm, clock0=clock0, send_delay=send_delay,
                      listen_extra=listen_extra)
        b = sm.Master(ident, mc, ppm=ppm, clock0=clock0, send_delay=send_delay,
                      listen_extra=listen_extra)
        self.bench.add(a, port)
        self.net.add_master(b, "dut", port)
        self.pairs.append((a, b))
        return a, b

    def now(self):
        return self.env.cluster_ns()

    def model_to_now(self):
        self.net.run_until(self.now())

    async def enable(self):
        """Configure and enable the unit; the model is enabled at the time of
        the SYNC_CTRL write. RSV_PCF is raised to the specification's least
        value for synchronization, 11 x QLIM(PCF) + 32 cells."""
        rsv = 11 * P["RST_QLIM_PCF"] + 32 if "RST_QLIM_PCF" in P else 208
        await self.env.write("REG_RSV_PCF", rsv)
        self.env.cfg.rsv_pcf = rsv
        await self.acc.configure(self.cfg)
        self.model_to_now()
        self.switch.enable(self.now())

    def power_up(self, idents=None, t=None):
        t = self.now() if t is None else t
        self.model_to_now()
        for a, b in self.pairs:
            if idents is None or a.id in idents:
                a.t_on = b.t_on = t
                a.power_up(t)
                b.power_up(t)

    def start_stable(self, idents=None, phase_ns=300.0):
        """Masters that are already stable on one time line whose cycle
        starts phase_ns after a cycle start of the switch, with the same
        number, so the switch integrates on them with a small step in its
        first quarter."""
        t = self.now()
        self.model_to_now()
        cycle = int(t // L) + 1
        start = cycle * L + phase_ns
        for a, b in self.pairs:
            if idents is not None and a.id not in idents:
                continue
            for m in (a, b):
                m.t_on = t
                m.state = sm.STABLE
                m.states.append((t, sm.STABLE))
                m.set_cluster(start, cycle * L)
                m._realign(t)

    def start(self, trace=True):
        self.bench.start()
        if trace:
            self.trace_task = cocotb.start_soon(self._trace())

    async def _trace(self):
        """Once a cycle, after the check point: the switch's state, senders
        seen and last step, next to the model's and the masters' states."""
        env = self.env
        while True:
            now = self.now()
            target = (int((now + 1_000) // self.cfg.icycle_len) + 1) * self.cfg.icycle_len + \
                2 * self.cfg.max_delay + self.cfg.accept + self.cfg.comp_delay + 300
            await Timer(int((target - now) * 1000), "ps")
            status = await self.acc.status()
            seen = await self.acc.read(sm.reg("SEEN"))
            corr = sm.s32(await self.acc.read(sm.reg("LAST_CORR")))
            cycle = await env.read("REG_ICYCLE_NUM")
            self.model_to_now()
            # compressed frames on the first master's port, as that master reads them
            own = []
            if self.pairs:
                m, port = self.bench.masters[0]
                for t_rx, x, _ in pcf_wire(env, port):
                    if x.sender == self.cfg.own and t_rx > self.now() - self.cfg.icycle_len:
                        cl = m.cluster(t_rx) + self.cfg.max_delay - x.tc_ns()
                        sched = x.icycle * self.cfg.icycle_len + 2 * self.cfg.max_delay + \
                            self.cfg.accept / 2 + self.cfg.comp_delay
                        own.append((x.icycle, hex(x.membership), round(cl - sched, 1)))
            env.log.info("trace %.0f: switch %s cycle %d good %d members %#x seen %#x last step "
                         "%.2f ns; compressed %s; model %s cycle %d seen %#x; masters %s",
                         self.now(), sm.STATE_NAMES.get(status & 7, status & 7), cycle,
                         (status >> 8) & 0xFF, status >> 16, seen, corr / 256, own,
                         sm.STATE_NAMES[self.switch.state], self.switch.tb.cycle,
                         self.switch.seen_reg,
                         [sm.STATE_NAMES.get(a.state, "off")[:4] for a, _ in self.pairs])

    def stop_trace(self):
        task = getattr(self, "trace_task", None)
        if task is not None:
            task.cancel()
            self.trace_task = None

    async def run_cycles(self, n):
        await Timer(int(n * self.cfg.icycle_len * 1000), "ps")
        self.model_to_now()

    async def quiet(self, ns=3_000):
        """Stop the masters and disable the unit at once, in the middle of
        the switch's cycle where no check is due, so the counters and the
        log hold still while they are read; then let frames in flight
        settle."""
        self.model_to_now()
        ln = self.cfg.icycle_len
        phase = self.switch.tb.cluster(self.now()) % ln
        await Timer(int(((0.6 * ln - phase) % ln) * 1000) + 1, "ps")
        self.bench.stop()
        self.stop_trace()
        self.cfg.en = False
        await self.acc.ctrl(self.cfg)
        self.model_to_now()
        for a, b in self.pairs:
            a.silent = b.silent = True
        self.switch.disable(self.now())
        errors = self.bench.start_errors()
        if errors:
            self.env.log.info("master frames started %.1f to %.1f ns after the predicted edge",
                              min(errors), max(errors))
        await Timer(int(ns * 1000), "ps")
        self.net.run_until(self.now())

    async def wait_state(self, state, cycles=20):
        for _ in range(int(cycles * 8)):
            if await self.acc.state() == state:
                return True
            await Timer(int(L * 1000 / 8), "ps")
        return False

    # Comparisons

    async def check_counters(self, names=("SYNC_REJECT", "SYNC_STATE", "SYNC_CLIQUE",
                                          "SYNC_WINDOW", "SYNC_ACCEPT"), slack=None):
        got = await self.acc.counters(names)
        want = {k: v for k, v in self.switch.counters.items() if k[0] in names}
        slack = slack or {}
        for key in sorted(set(got) | set(want)):
            g, w = got.get(key, 0), want.get(key, 0)
            ok = abs(g - w) <= slack.get(key[0], 0)
            self.env.check(ok, f"counter {key[0]}[{key[1]}] = {g}, model {w}")
        return got

    async def check_state(self, label=""):
        status = await self.acc.status()
        want = self.switch.state
        self.env.check(status & 7 == want,
                       f"{label}SYNC_STATUS.STATE {sm.STATE_NAMES.get(status & 7, status & 7)}, "
                       f"model {sm.STATE_NAMES[want]}")
        return status

    async def check_log(self, codes=("PCF_REJECT", "SYNC_WINDOW", "SYNC_CLIQUE")):
        """The log entries of codes, in any order. The port field is compared
        for PCF_REJECT only; the specification gives no port for SYNC_WINDOW
        and SYNC_CLIQUE entries."""
        def port_of(code, port):
            return port & 0xF if code == P["EEV_PCF_REJECT"] else None
        entries = await self.acc.log()
        got = [(code, port_of(code, port), flow) for _, code, port, flow in entries
               if code in [P["EEV_" + c] for c in codes]]
        want = [(P["EEV_" + code], port_of(P["EEV_" + code], port), flow & 0x3FF)
                for _, code, port, flow in self.switch.log if code in codes]
        key = lambda e: (e[0], -1 if e[1] is None else e[1], e[2])  # noqa: E731
        got, want = sorted(got, key=key), sorted(want, key=key)
        self.env.check(got == want, f"error log {got}, model {want}")
        return entries

    def master_states(self):
        return [(a.id, sm.STATE_NAMES.get(a.state, "off"), sm.STATE_NAMES.get(b.state, "off"))
                for a, b in self.pairs]


async def bring_up_sync(dut, seed, budget, cfg, **regs):
    env = await bring_up(dut, seed=seed, budget=budget, icycle=cfg.icycle_len, **regs)
    return env, SyncRun(env, cfg)


def pcf_wire(env, port):
    """PCFs seen on an egress port as (start ns, Pcf)."""
    out = []
    for s in env.seen[port]:
        if len(s.data) == P["PCF_LEN"] and int.from_bytes(s.data[12:14], "big") == \
                P["ETYPE_PCF_DEFAULT"]:
            out.append((env.cluster_ns(s.start_ps), sm.Pcf.parse(s.data), s))
    return out


async def host_beats(env, data, tuser=0, idle_before=None):
    """One host frame driven on s_axis beat by beat, with idle_before(i)
    cycles of tvalid low ahead of beat i. The environment's own host source
    must be idle. Returns the time of every beat's handshake in ps."""
    dut = env.dut
    beats = [bytes(data[i:i + 8]) for i in range(0, len(data), 8)]
    times = []
    for i, beat in enumerate(beats):
        idle = idle_before(i) if idle_before and i else 0
        if idle:
            dut.s_axis_tvalid.value = 0
            await ClockCycles(dut.clk, idle)
        dut.s_axis_tdata.value = int.from_bytes(beat.ljust(8, bytes(1)), "little")
        dut.s_axis_tkeep.value = (1 << len(beat)) - 1
        dut.s_axis_tlast.value = int(i == len(beats) - 1)
        dut.s_axis_tuser.value = tuser
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_tready.value):
                break
        times.append(get_sim_time("ps"))
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0
    return times
