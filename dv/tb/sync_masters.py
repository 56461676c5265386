"""Synchronization masters on the switch's ports, and the access to the
synchronization unit's registers, counters, log and diagnostics."""

import struct

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from als_env import H, AlsEnv, GMII_PORTS, XGMII_PORTS, HOST, port_period_ps
import frames
import sync_model as sm
from vh import P

CODES = {name: P["CEV_" + name] for name in
         ("SYNC_REJECT", "SYNC_STATE", "SYNC_CLIQUE", "SYNC_WINDOW", "SYNC_ACCEPT")}
EEV = {name: P["EEV_" + name] for name in
       ("PCF_REJECT", "SYNC_WINDOW", "SYNC_CLIQUE", "CORR_REFUSED") if "EEV_" + name in P}
EEV.setdefault("CORR_REFUSED", 11)


def is_pcf(data):
    return len(data) >= 14 and int.from_bytes(data[12:14], "big") == P["ETYPE_PCF_DEFAULT"]


class SyncAccess:
    """Registers 0x800 to 0x8FF, table target 5 and the sync counters of one
    switch, through its environment."""

    def __init__(self, env):
        self.env = env

    async def write(self, addr, value):
        await self.env.axil.write(addr, struct.pack("<I", value & 0xFFFFFFFF))

    async def read(self, addr):
        data = await self.env.axil.read(addr, 4)
        return struct.unpack("<I", data.data)[0]

    async def write_resp(self, addr, value):
        resp = await self.env.axil.write(addr, struct.pack("<I", value & 0xFFFFFFFF))
        return int(resp.resp)

    async def read_resp(self, addr):
        data = await self.env.axil.read(addr, 4)
        return struct.unpack("<I", data.data)[0], int(data.resp)

    async def configure(self, cfg):
        """Write every register of cfg with EN clear, then SYNC_CTRL."""
        ctrl = cfg.ctrl_word()
        await self.write(sm.reg("CTRL"), 0)
        for addr, value in cfg.writes()[:-1]:
            await self.write(addr, value)
        await self.write(sm.reg("CTRL"), ctrl)

    async def ctrl(self, cfg, restart=False):
        await self.write(sm.reg("CTRL"), cfg.ctrl_word(restart))

    async def state(self):
        return (await self.read(sm.reg("STATUS"))) & 0x7

    async def status(self):
        return await self.read(sm.reg("STATUS"))

    async def counter(self, name, index):
        count, _ = await self.env.read_counter(CODES[name], index)
        return count

    async def counters(self, names=None):
        """Every sync counter as a Counter-like dict of (name, index)."""
        out = {}
        indexes = {"SYNC_REJECT": range(13), "SYNC_STATE": range(1, 7), "SYNC_CLIQUE": range(2),
                   "SYNC_WINDOW": range(17), "SYNC_ACCEPT": range(17)}
        for name in (names or indexes):
            for index in indexes[name]:
                value = await self.counter(name, index)
                if value:
                    out[(name, index)] = value
        return out

    async def diag(self, slot):
        result, data = await self.env.table(P["TBL_SYNC"], P["TBL_OP_READ"], slot)
        return result, data

    async def log(self):
        """Pop every error log entry: (cluster ns, code, port, flow)."""
        out = []
        for _ in range(40):
            count = await self.env.read("REG_ELOG_STATUS")
            if not count & 0x3F:
                break
            lo = await self.env.read("REG_ELOG_TIME_LO")
            hi = await self.env.read("REG_ELOG_TIME_HI")
            info = await self.env.read("REG_ELOG_INFO")
            out.append(((hi << 32) | lo, info & 0xF, (info >> 4) & 0xF, (info >> 8) & 0x3FF))
            await self.env.write("REG_ELOG_POP", 1)
        return out

    async def cluster_sample(self):
        """Cluster time of the switch at the edge that accepts the read
        address: (local time of that edge in ns, cluster time in ns)."""
        env = self.env
        seen = []

        async def watch():
            while True:
                await RisingEdge(env.dut.clk)
                if int(env.dut.s_axil_arvalid.value) and int(env.dut.s_axil_arready.value):
                    seen.append(get_sim_time("ps"))
                    return
        task = cocotb.start_soon(watch())
        lo = await env.read("REG_CLUSTER_NS_LO")
        hi = await env.read("REG_CLUSTER_NS_HI")
        task.cancel()
        if not seen:
            raise AssertionError("the cluster time read was not seen on the bus")
        return env.cluster_ns(seen[0]), float((hi << 32) | lo)


class MasterBench:
    """Plays synchronization masters (model objects) on the switch's network
    ports in simulated time. The switch's local time is the environment's
    time, which is the masters' real time."""

    def __init__(self, env, poll_ns=200, clock=None):
        self.env = env
        self.clock = clock or env              # whose time is the masters' real time
        self.masters = []                  # (Master, port)
        self.poll_ns = poll_ns
        self.rx_pcfs = {p: [] for p in list(GMII_PORTS) + list(XGMII_PORTS) + [HOST]}
        self.sent = []                     # (master id, port, Pcf, record of env.send)
        self._taken = {p: 0 for p in self.rx_pcfs}
        self.task = None
        self.pending = []
        self.edge_ps = {}                  # port -> time of one rising edge of its receive clock
        self.start_error = []              # predicted minus actual wire start, ps

    def add(self, master, port):
        self.masters.append((master, port))

    def start(self):
        self.task = cocotb.start_soon(self._begin())

    async def _begin(self):
        await self.measure_edges()
        await self._run()

    def start_errors(self):
        """Actual minus predicted wire start of every master frame, ns."""
        out = []
        for _, port, _, rec in self.sent:
            if rec.get("predicted_ps") is not None and "t_sof" in rec:
                out.append(rec["t_sof"] - self.env.cluster_ns(rec["predicted_ps"]))
        return out

    async def measure_edges(self):
        """One rising edge of every port's receive clock, so a master can put
        its wait for the source's next edge into the transparent clock, as
        a master counts its own dispatch-to-wire delay."""
        env = self.env
        for _, port in self.masters:
            if port in self.edge_ps:
                continue
            clk = env.sig(f"{env.port_prefix(port)}_rx_clk")
            await RisingEdge(clk)
            self.edge_ps[port] = get_sim_time("ps")

    def wire_start_ps(self, port, t_ps):
        """The source drives the first byte at the first receive clock edge
        after the frame is queued."""
        from als_env import port_period_ps
        if port not in self.edge_ps:
            return None
        period = port_period_ps(port)
        k = (t_ps - self.edge_ps[port]) // period + 1
        return self.edge_ps[port] + k * period

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def now(self):
        return self.clock.cluster_ns()

    def _collect(self):
        env = self.env
        for port in self.rx_pcfs:
            seen = env.seen[port]
            for s in seen[self._taken[port]:]:
                if port == HOST or not is_pcf(s.data) or len(s.data) != P["PCF_LEN"]:
                    continue
                t_rx = self.clock.cluster_ns(s.start_ps)
                self.rx_pcfs[port].append((t_rx, s))
                for m, mport in self.masters:
                    if mport == port and s.fcs_ok and not s.error:
                        m.deliver(t_rx, s.data)
            self._taken[port] = len(seen)

    def _send(self, m, port, pcf):
        now_ps = get_sim_time("ps")
        start_ps = self.wire_start_ps(port, now_ps)
        if start_ps is not None and port < P["FIRST_XGMII_PORT"]:
            pcf.tc += int(round((start_ps - now_ps) / 1000.0 * 65536))
        rec = self.env.send(port, pcf.data(), model=False)
        rec["predicted_ps"] = start_ps
        self.sent.append((m.id, port, pcf, rec))

    async def _run(self):
        while True:
            now = self.now()
            self._collect()
            for m, port in self.masters:
                m.advance(now)
                for t_send, pcf in m.outbox:
                    self.pending.append((t_send, m, port, pcf))
                m.outbox.clear()
            keep = []
            for item in sorted(self.pending, key=lambda x: x[0]):
                if item[0] <= now + 1.0:
                    self._send(item[1], item[2], item[3])
                else:
                    keep.append(item)
            self.pending = keep
            nxt = [m.next_time() for m, _ in self.masters]
            nxt = [t for t in nxt if t is not None] + [x[0] for x in self.pending]
            wait = self.poll_ns
            if nxt:
                wait = max(1.0, min(self.poll_ns, min(nxt) - now))
            await Timer(int(wait * 1000), "ps")

    def send_now(self, port, pcf):
        """A frame sent at once, outside any master."""
        return self.env.send(port, pcf.data(), model=False)

    def spread(self, t, switch_cluster=None):
        clocks = [m.cluster(t) for m, _ in self.masters
                  if m.state in (sm.TENTATIVE, sm.STABLE) and not m.rogue]
        if switch_cluster is not None:
            clocks.append(switch_cluster)
        return max(clocks) - min(clocks) if len(clocks) > 1 else 0.0


class PrefixedDut:
    """The signals of one switch in a testbench with two, by prefix."""

    def __init__(self, dut, prefix):
        self._dut = dut
        self._prefix = prefix
        self._log = dut._log

    def __getattr__(self, name):
        if name.startswith("_"):
            return getattr(self._dut, name)
        return getattr(self._dut, self._prefix + name)

    def __contains__(self, name):
        return hasattr(self._dut, self._prefix + name)


class _Unused:
    """Stands for a pin that the two-switch testbench wires between the
    switches, so the environment neither drives nor watches it."""

    def __init__(self):
        self.value = 0


class SwitchEnv(AlsEnv):
    """The environment of one switch in the two-switch testbench. Port 8 is
    the link to the other switch and has no source or sink."""

    LINK = 8
    LINK_PINS = ("xgmii8_rx_clk", "xgmii8_rxd", "xgmii8_rxc", "xgmii8_txd", "xgmii8_txc")

    def __init__(self, dut, prefix, seed=1):
        super().__init__(PrefixedDut(dut, prefix), seed=seed)
        self.prefix = prefix

    def sig(self, name):
        if name in self.LINK_PINS:
            return _Unused()
        return getattr(self.dut, name)

    async def _clock(self, signal, period_ps, phase_ps):
        if isinstance(signal, _Unused):
            return
        await super()._clock(signal, period_ps, phase_ps)

    def _drivers(self):
        from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus
        from cocotbext.axi import AxiStreamSink, AxiStreamSource
        from cocotbext.eth import GmiiSource, XgmiiSource
        dut = self.dut
        for p in GMII_PORTS:
            self.src[p] = GmiiSource(self.sig(f"gmii{p}_rxd"), self.sig(f"gmii{p}_rx_er"),
                                     self.sig(f"gmii{p}_rx_dv"), self.sig(f"gmii{p}_rx_clk"))
        for p in XGMII_PORTS:
            if p != self.LINK:
                self.src[p] = XgmiiSource(self.sig(f"xgmii{p}_rxd"), self.sig(f"xgmii{p}_rxc"),
                                          self.sig(f"xgmii{p}_rx_clk"))
        # the bus helpers look signals up on the real handle, by full name
        real, pre = dut._dut, self.prefix
        self.src[HOST] = AxiStreamSource(AxiStreamBus.from_prefix(real, pre + "s_axis"),
                                         dut.clk, dut.rst_n, reset_active_level=False)
        self.sink[HOST] = AxiStreamSink(AxiStreamBus.from_prefix(real, pre + "m_axis"),
                                        dut.clk, dut.rst_n, reset_active_level=False)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(real, pre + "s_axil"), dut.clk,
                                  dut.rst_n, reset_active_level=False)
        cocotb.start_soon(self._collect_host())

    def _network_sinks(self):
        from cocotbext.eth import GmiiSink, XgmiiSink
        for p in GMII_PORTS:
            self.sink[p] = GmiiSink(self.sig(f"gmii{p}_txd"), self.sig(f"gmii{p}_tx_er"),
                                    self.sig(f"gmii{p}_tx_en"), self.sig(f"gmii{p}_tx_clk"))
        for p in XGMII_PORTS:
            if p != self.LINK:
                self.sink[p] = XgmiiSink(self.sig(f"xgmii{p}_txd"), self.sig(f"xgmii{p}_txc"),
                                         self.sig(f"xgmii{p}_tx_clk"))
        for p in self.sink:
            if p != HOST:
                cocotb.start_soon(self._collect(p))

    async def idle_sources(self, host_cycles=20_000):
        for p in self.src:
            if p not in (HOST,):
                await self.src[p].wait()


def link_period_ps():
    return port_period_ps(SwitchEnv.LINK)


__all__ = ["SyncAccess", "MasterBench", "SwitchEnv", "is_pcf", "frames", "H"]
