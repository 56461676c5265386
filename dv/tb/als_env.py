"""Top-level cocotb environment of the switch: clocks, resets, port drivers
and monitors, the register and table driver, and the scoreboard."""

import bisect
import copy
import logging
import random
import struct
import sys
import zlib
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer, First
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame
from cocotbext.axi import AxiStreamSink, AxiStreamSource
from cocotbext.eth import GmiiFrame, GmiiSink, GmiiSource, XgmiiFrame, XgmiiSink, XgmiiSource

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import als_model as am  # noqa: E402
import frames  # noqa: E402
from vh import P, load_header  # noqa: E402

H = {k[4:] if k.startswith("ALS_") else k: v for k, v in load_header().items()}

CORE_PS = 2778
GMII_PS = 8000
XGMII_PS = 6400
XGMII_LANE_PS = XGMII_PS // 8
HOST = P["HOST_PORT"]
GMII_PORTS = range(P["GMII_PORTS"])
XGMII_PORTS = range(P["FIRST_XGMII_PORT"], P["NET_PORTS"])
NET_PORTS = range(P["NET_PORTS"])
# how far past its limit settle lets the model run to find its end of traffic
SETTLE_HORIZON_NS = 400_000
# A dispatch is issued up to SCH_ISSUE_MAX_CYCLES after it falls due and
# then passes the commit stage and the counter pipeline, while the model
# counts its miss when due, and a counter read takes its count some tens
# of cycles after the model's time. TT_MISS of a port is not read while a
# dispatch of that port falls due within this span of the model's time.
COUNTER_QUIET_NS = 64 * CORE_PS / 1000


def port_period_ps(port):
    return GMII_PS if port < P["FIRST_XGMII_PORT"] else XGMII_PS if port < HOST else CORE_PS


def rate_word(period_ps):
    """ns per core cycle in 8.32 fixed point."""
    return (period_ps << 32) // 1000


def xgmii_start_ps(frame, period):
    """Start of an XGMII frame at the pins, from the sink's stamps."""
    # The sink takes the lane offset of a start from the time since the
    # clock edge it saw last, which is wrong for the first word after idle,
    # so the start is taken from the first frame byte.
    if frame.sim_time_sfd is not None:
        return frame.sim_time_sfd - XGMII_LANE_PS * 8 - period
    return frame.sim_time_start - period


class Seen:
    """One frame seen on an egress port."""

    def __init__(self, port, data, start_ps, error=False, tuser=None, fcs_ok=True, end_ps=None,
                 start_lane=None):
        self.port = port
        self.data = bytes(data)
        self.start_ps = start_ps
        self.error = error
        self.tuser = tuser
        self.fcs_ok = fcs_ok
        # XGMII: the time of the character that ended the frame, and the start lane
        self.end_ps = end_ps
        self.start_lane = start_lane

    def __repr__(self):
        return f"Seen(port={self.port} len={len(self.data)} start={self.start_ps / 1000:.1f}ns)"


class XgmiiLanes:
    """An XGMII receive stream built lane by lane, for exact gaps."""

    PREAMBLE = bytes([0x55] * 6 + [0xD5])

    def __init__(self):
        self.lanes = []

    @property
    def position(self):
        return len(self.lanes)

    def idle(self, count=1):
        self.lanes += [(1, am.XGMII_IDLE)] * count

    def frame(self, stored, keep=None):
        """Start character, preamble, frame and FCS, then a terminate. With
        keep, only that many bytes follow the start character and nothing
        ends the frame."""
        assert self.position % 4 == 0, f"start in lane {self.position % 8}"
        body = self.PREAMBLE + bytes(stored) + frames.fcs(stored)
        if keep is not None:
            body = body[:keep]
        self.lanes.append((1, am.XGMII_START))
        self.lanes += [(0, byte) for byte in body]
        if keep is None:
            self.lanes.append((1, am.XGMII_TERMINATE))

    def gap_to(self, gap):
        """Idles after the character that ended the last frame, for a gap
        of that many bytes to the next start."""
        self.idle(gap - 1)

    def words(self):
        lanes = self.lanes + [(1, am.XGMII_IDLE)] * (-len(self.lanes) % 8)
        out = []
        for w in range(0, len(lanes), 8):
            group = lanes[w:w + 8]
            out.append((sum(byte << (8 * i) for i, (_, byte) in enumerate(group)),
                        sum(ctrl << i for i, (ctrl, _) in enumerate(group))))
        return out


class AlsEnv:
    def __init__(self, dut, seed=1, cfg=None):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cfg = cfg or am.Config()
        self.model = am.SwitchModel(self.cfg)
        self.seen = {p: [] for p in range(P["ALL_PORTS"])}
        self.sent = []
        self.t0_ps = None
        self.failures = []
        self.src = {}
        self.sink = {}
        self.rx_busy_until = {}
        self.rst_names = {}
        self.launches = []
        self.desc = {}
        self.flows_written = set()
        self.loose_data = set()
        self.watch = None
        self.word_tasks = []

    # Signals

    def sig(self, name):
        return getattr(self.dut, name)

    def port_prefix(self, port):
        return f"gmii{port}" if port < P["FIRST_XGMII_PORT"] else f"xgmii{port}"

    # Start-up

    async def start(self, budget_cycles=200_000):
        dut = self.dut
        logging.getLogger("cocotb.als_top").setLevel(logging.INFO)
        for name in list(logging.root.manager.loggerDict):
            if name.startswith("cocotb.als_top."):
                logging.getLogger(name).setLevel(logging.WARNING)
        self.budget = budget_cycles
        self.deadline_ps = get_sim_time("ps") + budget_cycles * CORE_PS
        cocotb.start_soon(self._watchdog())
        clocks = [("clk", CORE_PS)]
        for p in NET_PORTS:
            for side in ("rx", "tx"):
                clocks.append((f"{self.port_prefix(p)}_{side}_clk", port_period_ps(p)))
        resets = ["rst_n"] + [f"{self.port_prefix(p)}_{s}_rst_n" for p in NET_PORTS
                              for s in ("rx", "tx")]
        # Every reset falls 1 ps in, before the first clock edge. Held low
        # from time zero, a reset that starts random at 0 on Verilator has
        # no falling edge, so its asynchronous clear would wait for a clock.
        for name in resets:
            self.sig(name).value = 1
        await Timer(1, "ps")
        for name in resets:
            self.sig(name).value = 0
        for p in GMII_PORTS:
            self.sig(f"gmii{p}_rxd").value = 0
            self.sig(f"gmii{p}_rx_dv").value = 0
            self.sig(f"gmii{p}_rx_er").value = 0
        for p in XGMII_PORTS:
            self.sig(f"xgmii{p}_rxd").value = 0x0707070707070707
            self.sig(f"xgmii{p}_rxc").value = 0xFF
        dut.s_axis_tvalid.value = 0
        dut.m_axis_tready.value = 1
        for name, period in clocks:
            cocotb.start_soon(self._clock(self.sig(name), period, self.rng.randrange(period)))
        self._drivers()
        for name in list(logging.root.manager.loggerDict):
            if name.startswith("cocotb.als_top."):
                logging.getLogger(name).setLevel(logging.WARNING)
        await Timer(40, "ns")
        self._network_sinks()
        for name in list(logging.root.manager.loggerDict):
            if name.startswith("cocotb.als_top."):
                logging.getLogger(name).setLevel(logging.WARNING)
        for name in self.rng.sample(resets, len(resets)):
            await Timer(self.rng.randrange(1, 20), "ns")
            self.sig(name).value = 1
        await self.wait_ready()
        # outputs before the resets took hold are undefined, not frames
        for p in self.seen:
            self.seen[p].clear()
        await self.set_rate()

    async def _clock(self, signal, period_ps, phase_ps):
        signal.value = 0
        await Timer(phase_ps + 1, "ps")
        await Clock(signal, period_ps, "ps").start(start_high=False)

    async def _watchdog(self):
        # The core clock never stops, so the budget is a time; extend_budget
        # moves the end for the counter check
        while get_sim_time("ps") < self.deadline_ps:
            await Timer(int(self.deadline_ps - get_sim_time("ps")) + 1, "ps")
        raise AssertionError(f"cycle watchdog: test ran past {self.budget} core cycles")

    def extend_budget(self, cycles):
        self.budget += cycles
        self.deadline_ps += cycles * CORE_PS

    def _drivers(self):
        dut = self.dut
        for p in GMII_PORTS:
            self.src[p] = GmiiSource(self.sig(f"gmii{p}_rxd"), self.sig(f"gmii{p}_rx_er"),
                                     self.sig(f"gmii{p}_rx_dv"), self.sig(f"gmii{p}_rx_clk"))
        for p in XGMII_PORTS:
            self.src[p] = XgmiiSource(self.sig(f"xgmii{p}_rxd"), self.sig(f"xgmii{p}_rxc"),
                                      self.sig(f"xgmii{p}_rx_clk"))
        self.src[HOST] = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                         dut.rst_n, reset_active_level=False)
        self.sink[HOST] = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk,
                                        dut.rst_n, reset_active_level=False)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        cocotb.start_soon(self._collect_host())

    def _network_sinks(self):
        # The sinks have no reset, so a frame cut by a transmit reset is
        # still delivered and its end can be checked. They start once
        # the resets have cleared the outputs.
        for p in GMII_PORTS:
            self.sink[p] = GmiiSink(self.sig(f"gmii{p}_txd"), self.sig(f"gmii{p}_tx_er"),
                                    self.sig(f"gmii{p}_tx_en"), self.sig(f"gmii{p}_tx_clk"))
        for p in XGMII_PORTS:
            self.sink[p] = XgmiiSink(self.sig(f"xgmii{p}_txd"), self.sig(f"xgmii{p}_txc"),
                                     self.sig(f"xgmii{p}_tx_clk"))
        for p in NET_PORTS:
            cocotb.start_soon(self._collect(p))

    async def _collect(self, port, sink=None, seen=None):
        sink = sink or self.sink[port]
        period = port_period_ps(port)
        while True:
            frame = await sink.recv()
            data = bytes(frame.data)
            error = bool(frame.error) and any(frame.error) if port < P["FIRST_XGMII_PORT"] \
                else any(c and d == 0xFE for c, d in zip(frame.ctrl or [], data))
            pre = data.find(bytes([0xD5])) + 1 if port < P["FIRST_XGMII_PORT"] else 8
            body = data[pre:]
            ok = len(body) >= 4 and body[-4:] == frames.fcs(body[:-4])
            # The sink stamps the edge after the one that drove the first byte
            start = frame.sim_time_start - period
            # Tests may replace self.seen[port], so it is looked up for every frame
            frames_seen = self.seen[port] if seen is None else seen
            if port < P["FIRST_XGMII_PORT"]:
                frames_seen.append(Seen(port, body[:-4], start, error, fcs_ok=ok))
                continue
            start = xgmii_start_ps(frame, period)
            end = frame.sim_time_end - period if frame.sim_time_end is not None else None
            frames_seen.append(Seen(port, body[:-4], start, error, fcs_ok=ok, end_ps=end,
                                    start_lane=frame.start_lane))

    async def _collect_host(self):
        while True:
            frame = await self.sink[HOST].recv()
            tuser = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser or 0]
            self.seen[HOST].append(Seen(HOST, bytes(frame.tdata), get_sim_time("ps"),
                                        tuser=tuser))

    # Registers

    async def write(self, name, value, index=None):
        addr = H[name] if index is None else H[name] + 4 * index
        await self.axil.write(addr, struct.pack("<I", value & 0xFFFFFFFF))

    async def read(self, name, index=None):
        addr = H[name] if index is None else H[name] + 4 * index
        data = await self.axil.read(addr, 4)
        return struct.unpack("<I", data.data)[0]

    async def read_sampled(self, name, index=None):
        """A register read and the simulation time (ps) of the clock edge
        that accepted its address."""
        clk = self.dut.clk
        seen = []

        async def watch():
            while True:
                await RisingEdge(clk)
                if int(self.dut.s_axil_arvalid.value) and int(self.dut.s_axil_arready.value):
                    seen.append(get_sim_time("ps"))
                    return
        task = cocotb.start_soon(watch())
        value = await self.read(name, index)
        task.cancel()
        if not seen:
            raise AssertionError(f"the read of {name} was not seen on the bus")
        return value, seen[0]

    async def wait_ready(self, timeout_cycles=40_000):
        for _ in range(timeout_cycles // 64):
            status = await self.read("REG_SYS_STATUS")
            if (status >> H["SYS_STATUS_READY_BIT"]) & 1:
                return
            await ClockCycles(self.dut.clk, 64)
        raise AssertionError("sys_ready never rose")

    async def set_rate(self):
        """Program the rate of the simulated core clock and take the time
        origin from a cluster time read."""
        rate = rate_word(CORE_PS)
        await self.write("REG_TB_RATE_LO", rate & 0xFFFFFFFF)
        await self.write("REG_TB_RATE_HI", rate >> 32)
        self.cfg.rate = rate
        await self.calibrate()

    async def calibrate(self):
        # The register block takes the cluster time at the clock edge that
        # accepts the read address, so the origin is known to the 1 ns
        # resolution of the register.
        lo, sample_ps = await self.read_sampled("REG_CLUSTER_NS_LO")
        hi = await self.read("REG_CLUSTER_NS_HI")
        ns = (hi << 32) | lo
        self.t0_ps = sample_ps - ns * 1000
        self.log.info("time origin %d ps (cluster %d ns read)", self.t0_ps, ns)

    def cluster_ns(self, sim_ps=None):
        if sim_ps is None:
            sim_ps = get_sim_time("ps")
        return (sim_ps - self.t0_ps) / 1000.0

    def sim_ps(self, cluster_ns):
        return self.t0_ps + cluster_ns * 1000.0

    async def wait_until(self, cluster_ns):
        delta = self.sim_ps(cluster_ns) - get_sim_time("ps")
        if delta > 0:
            await Timer(int(delta), "ps")

    # Tables

    async def table(self, target, op, addr=0, data=0, words=4):
        """One table command; data=None leaves TBL_DATA as it is, and a
        read returns the first `words` words of the result."""
        if data is not None:
            for i in range(4):
                await self.write("REG_TBL_DATA_BASE", (data >> (32 * i)) & 0xFFFFFFFF, index=i)
        await self.write("REG_TBL_ADDR", addr)
        cmd = (target << H["TBL_CMD_TARGET_LSB"]) | (op << H["TBL_CMD_OP_LSB"])
        await self.write("REG_TBL_CMD", cmd | (1 << H["TBL_CMD_GO_BIT"]))
        for _ in range(2000):
            status = await self.read("REG_TBL_STATUS")
            if (status >> H["TBL_STATUS_DONE_BIT"]) & 1 and not status & 1:
                break
        else:
            raise AssertionError(f"table command {target}/{op} at {addr:#x} never ended")
        result = (status >> H["TBL_STATUS_RESULT_LSB"]) & 3
        rdata = 0
        if op in (P["TBL_OP_READ"], P["TBL_OP_SEARCH"]):
            for i in range(words):
                rdata |= (await self.read("REG_TBL_DATA_BASE", index=i)) << (32 * i)
        return result, rdata

    async def insert_hash(self, entry):
        self.model.run_until(self.cluster_ns())
        place = self.cfg.hash.insert(entry)
        result, _ = await self.table(P["TBL_HASH"], P["TBL_OP_INSERT"], 0, entry.word())
        if place is None:
            self.check(result == P["TBL_FULL"], f"hash insert expected FULL, got {result}")
        else:
            # The insert leaves TBL_DATA alone, so a search reads the place back
            result, rdata = await self.table(P["TBL_HASH"], P["TBL_OP_SEARCH"], 0, entry.word())
            got = (rdata >> P["HE_LOC_LSB"]) & ((1 << P["HE_LOC_W"]) - 1)
            self.check(result == P["TBL_OK"] and got == place,
                       f"hash insert: status {result} place {got}, expected OK at {place}")

    async def write_flow(self, bank, flow, entry, rc=False):
        self.model.run_until(self.cluster_ns())
        self.cfg.flows[bank][flow] = entry
        self.flows_written.add(flow)
        result, _ = await self.table(P["TBL_FLOW"], P["TBL_OP_WRITE"],
                                     (bank << P["FLOW_BANK_BIT"]) | flow, entry.word(rc))
        self.check(result == P["TBL_OK"], f"flow write {bank}/{flow}: status {result}")

    async def write_schedule(self, bank, entries):
        """Write the dispatch and release lists of one bank."""
        self.cfg.sched[bank] = list(entries)
        base = {False: 0, True: 0}
        for release in (False, True):
            kind = P["SCH_KIND_RELEASE"] if release else P["SCH_KIND_DISPATCH"]
            for port in range(P["ALL_PORTS"]):
                lst = sorted((e for e in entries if e.port == port and e.release == release),
                             key=lambda e: (e.cycle, e.offset))
                for i, e in enumerate(lst):
                    plog2 = e.plog2
                    if plog2 is None:
                        plog2 = self.cfg.flows[bank][e.flow].period_log2
                    word = (e.offset << P["SCH_E_OFFSET_LSB"]) | (e.cycle << P["SCH_E_INDEX_LSB"])
                    word |= (e.flow << P["SCH_E_FLOW_LSB"]) | (e.port << P["SCH_E_PORT_LSB"])
                    word |= plog2 << P["SCH_E_PLOG2_LSB"]
                    addr = (bank << P["SCH_ADDR_BANK_BIT"]) | (kind << P["SCH_ADDR_KIND_LSB"])
                    result, _ = await self.table(P["TBL_SCHED"], P["TBL_OP_WRITE"],
                                                 addr | (base[release] + i), word)
                    self.check(result == P["TBL_OK"], f"schedule write {e}: status {result}")
                desc = (base[release] << P["SCH_D_BASE_LSB"]) | (len(lst) << P["SCH_D_COUNT_LSB"])
                index = (int(release) << P["SCH_LIST_KIND_BIT"]) | port
                # descriptors are zero after reset; write only those that change
                if self.desc.get((bank, index), 0) == desc:
                    continue
                self.desc[(bank, index)] = desc
                addr = (bank << P["SCH_ADDR_BANK_BIT"]) | (P["SCH_KIND_LIST"] << P["SCH_ADDR_KIND_LSB"])
                result, _ = await self.table(P["TBL_SCHED"], P["TBL_OP_WRITE"], addr | index, desc)
                self.check(result == P["TBL_OK"], f"descriptor {bank}/{index}: status {result}")
                base[release] += len(lst)

    async def switch_bank(self):
        """Request a bank switch and tell the model when it takes effect."""
        now = self.cluster_ns()
        self.model.run_until(now)
        cycle = self.model.request_bank_switch(now)
        await self.write("REG_SC_CTRL", (1 << H["SC_CTRL_SWITCH_BIT"])
                         | (int(self.cfg.tt_en) << H["SC_CTRL_TT_EN_BIT"]))
        return cycle

    async def enable_tt(self, on=True):
        self.model.run_until(self.cluster_ns())
        self.cfg.tt_en = on
        self.model.sched_next = None
        await self.write("REG_SC_CTRL", int(on) << H["SC_CTRL_TT_EN_BIT"])

    async def read_counter(self, code, index, with_sum=True):
        result, rdata = await self.table(P["TBL_COUNTER"], P["TBL_OP_READ"],
                                         code * H["CNT_CODE_STRIDE"] + index, data=None,
                                         words=4 if with_sum else 2)
        self.check(result == P["TBL_OK"], f"counter read of code {code} index {index}: "
                                          f"result {result}")
        return rdata & ((1 << 48) - 1), (rdata >> H["CNT_RDATA_SUM_LSB"]) & ((1 << 48) - 1)

    async def configure(self, **regs):
        """Write configuration registers and mirror them in the model, which
        first catches up with the frames sent so far."""
        cfg = self.cfg
        self.model.run_until(self.cluster_ns())
        for name, value in regs.items():
            if name == "port_en":
                cfg.port_en = value
                await self.write("REG_PORT_EN", value)
            elif name == "port_es":
                cfg.port_es = value
                await self.write("REG_PORT_ES", value)
            elif name == "port_hold":
                cfg.port_hold = value
                await self.write("REG_PORT_HOLD", value)
            elif name == "port_shuffle":
                cfg.port_shuffle = value
                await self.write("REG_PORT_SHUFFLE", value)
            elif name == "pcf_to_host":
                cfg.pcf_to_host = bool(value)
                await self.write("REG_HOST_CTRL", int(bool(value)) << H["HOST_CTRL_PCF_TO_HOST_BIT"])
            elif name == "icycle_len":
                await self.write("REG_ICYCLE_LEN", value)
                self.model.change_icycle_len(value, lands_by=self.cluster_ns() + am.GRID_SETTLE_NS)
            elif name == "cluster_log2":
                cfg.cluster_log2 = value
                await self.write("REG_CLUSTER_K", value)
            elif name == "seq_window":
                cfg.seq_window = value
                await self.write("REG_SEQ_WINDOW", value)
            elif name == "seq_resync":
                cfg.seq_resync = value
                await self.write("REG_SEQ_RESYNC", value)
            elif name == "flood":
                for port, mask in value.items():
                    cfg.flood[port] = mask
                    await self.write("REG_FLOOD_MASK_BASE", mask, index=port)
            elif name == "qlim":
                for (port, qtype), cells in value.items():
                    cfg.qlim_cells[(port, qtype)] = cells
                    await self.write("REG_QLIM_BASE", cells, index=port * 4 + qtype)
            else:
                raise KeyError(name)

    # Traffic

    def send(self, port, data, err=None, tuser=0, fcs_bad=False, model=True):
        """Queue a frame (stored bytes) on ingress port; the model is told
        once the frame has left the source, with its times."""
        rec = {"port": port, "data": bytes(data), "err": err, "model": model}
        self.sent.append(rec)
        if not model:
            self.loose_data.add(self._plain(data))

        def done(frame):
            t_end = get_sim_time("ps")
            start = frame.sim_time_start if frame.sim_time_start is not None else t_end
            rec["t_sof"] = self.cluster_ns(start)
            rec["t_eof"] = self.cluster_ns(t_end)
            if model:
                self.model.receive(port, data, rec["t_sof"], rec["t_eof"],
                                   err="fcs" if fcs_bad else err, tuser=tuser)

        if port == HOST:
            frame = AxiStreamFrame(bytes(data), tuser=tuser, tx_complete=done)
            self.src[HOST].send_nowait(frame)
            return rec
        payload = bytes(data) + frames.fcs(data)
        if fcs_bad:
            payload = payload[:-1] + bytes([payload[-1] ^ 0xFF])
        if port < P["FIRST_XGMII_PORT"]:
            frame = GmiiFrame.from_raw_payload(payload, tx_complete=done)
            if err == "symbol":
                frame.error = [0] * len(frame.data)
                frame.error[len(frame.data) // 2] = 1
        else:
            frame = XgmiiFrame.from_raw_payload(payload, tx_complete=done)
        self.src[port].send_nowait(frame)
        return rec

    def watch_xgmii_rx(self, port):
        """Frames on the receive pins of an XGMII port, taken as the egress
        frames are, so that a test can check its own stimulus."""
        seen = []
        sink = XgmiiSink(self.sig(f"xgmii{port}_rxd"), self.sig(f"xgmii{port}_rxc"),
                         self.sig(f"xgmii{port}_rx_clk"))
        sink.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._collect(port, sink, seen))
        return seen

    def drive_xgmii(self, port, words):
        """Drive (data, ctrl) words on the receive side of XGMII port from
        the next clock edge, while its source is idle. The model's receive
        rules find the frames in them, and the model is told of each frame
        when its last character has been driven. A frame that the port may
        receive or drop is sent without telling the model (rec["either"]).
        Returns the frames with their send records."""
        found = [(f, {"port": port, "data": f.stored, "err": f.err, "xgmii": f})
                 for f in am.xgmii_receive(words)]
        self.word_tasks.append(cocotb.start_soon(self._drive_words(port, list(words), found)))
        return found

    async def _drive_words(self, port, words, found):
        clock = self.sig(f"xgmii{port}_rx_clk")
        data_signal = self.sig(f"xgmii{port}_rxd")
        ctrl_signal = self.sig(f"xgmii{port}_rxc")
        ends = {}
        for item in found:
            end = item[0].end if item[0].end is not None else 8 * len(words) - 1
            ends.setdefault(end // 8, []).append(item)
        times = []
        for w, (data, ctrl) in enumerate(words):
            await RisingEdge(clock)
            times.append(get_sim_time("ps"))
            data_signal.value = data
            ctrl_signal.value = ctrl
            for frame, rec in ends.get(w, ()):
                self._tell_xgmii(port, frame, rec, times)
        await RisingEdge(clock)
        data_signal.value = 0x0707070707070707
        ctrl_signal.value = 0xFF

    def _tell_xgmii(self, port, frame, rec, times):
        def at(pos):
            return self.cluster_ns(times[pos // 8] + (pos % 8) * XGMII_LANE_PS)

        rec["t_sof"] = at(frame.start)
        rec["t_eof"] = at(frame.end if frame.end is not None else 8 * len(times) - 1)
        rec["either"] = frame.outcome == "either"
        rec["model"] = not rec["either"]
        self.sent.append(rec)
        if rec["either"]:
            self.loose_data.add(self._plain(rec["data"]))
        else:
            self.model.receive(port, rec["data"], rec["t_sof"], rec["t_eof"], err=frame.err)

    async def idle_sources(self, host_cycles=20_000):
        for p in NET_PORTS:
            await self.src[p].wait()
        for task in self.word_tasks:
            await task
        for _ in range(host_cycles // 32):
            if not self.src[HOST].count() and self.src[HOST].idle():
                return
            await Timer(32 * CORE_PS, "ps")
        self.check(False, f"host source still holds {self.src[HOST].count()} frames after "
                          f"{host_cycles} core cycles (s_axis_tready {self.dut.s_axis_tready.value})")
        self.src[HOST].clear()

    async def settle(self, max_ns=10_000, quiet_ns=1_000, leave=None):
        """Wait until the sources are idle and every port has sent what the
        model holds, at most max_ns past the model's own end of that
        traffic, then quiet_ns more for any frame the model does not
        expect. The test fails if the model still holds frames for a port
        then, unless `leave` ({port: reason}) names the port or the test
        has stalled its sink or holds it in transmit reset; each reason is
        logged."""
        await self.idle_sources()
        now = self.cluster_ns()
        parked = self._parked(leave)
        # the copy runs ahead of the counts seen, so it takes its own estimates
        watch, self.model.watch = self.model.watch, None
        ahead = copy.deepcopy(self.model)
        self.model.watch = watch
        end = ahead.drain(now, now + max_ns + SETTLE_HORIZON_NS, ignore=parked)
        deadline = (now if end is None else max(now, end)) + max_ns
        want = {p: len(ahead.out[p]) for p in range(P["ALL_PORTS"]) if p not in parked}
        while self.cluster_ns() < deadline:
            if all(len(self.seen[p]) >= want[p] for p in want):
                break
            await Timer(250, "ns")
        await Timer(quiet_ns, "ns")

        # the model's start times are estimates, so it may still be sending
        # what the switch has sent already
        while True:
            self.model.run_until(self.cluster_ns())
            held = self.model.pending()
            if self.cluster_ns() >= deadline or all(p in parked for p in held):
                break
            await Timer(250, "ns")

        if end is None:
            limit = f"the model did not send all it holds within {SETTLE_HORIZON_NS} ns, and"
        else:
            limit = f"{max_ns} ns after the model's end of traffic"
        for port, frames_held in sorted(held.items()):
            if port in parked:
                self.log.info("settle: port %d keeps %d frames, %s", port, len(frames_held),
                              parked[port])
                continue
            self.check(False, f"settle: {limit} the model still holds {len(frames_held)} "
                              f"frames for port {port}: {frames_held[:4]}"
                              f"{' ...' if len(frames_held) > 4 else ''}")
            self.log.info("settle: %s", self.model.egress_state(port))
        for port in want:
            missing = self._unseen(port)
            if missing and len(self.seen[port]) < want[port]:
                self.check(False, f"settle: {limit} port {port} still owes {len(missing)} "
                                  f"frames: {missing[:4]}{' ...' if len(missing) > 4 else ''}")

    def _parked(self, leave=None):
        """Ports that a test leaves with frames, with the reason."""
        parked = dict(leave or {})
        for port in self.model.stalled:
            parked.setdefault(port, "its sink is stalled by the test")
        for port in self.model.tx_blocked:
            parked.setdefault(port, "its transmit side is held in reset by the test")
        return parked

    def _unseen(self, port):
        """The model's copies for port that no frame seen there matches."""
        left = list(self.seen[port])
        unseen = []
        for c in self.model.out[port]:
            match = next((s for s in left if self._same(c, s)), None)
            if match is None:
                unseen.append(c)
            else:
                left.remove(match)
        return unseen

    def stall_host(self, stalled=True):
        """Hold m_axis_tready low, or let the sink take frames again."""
        self.model.run_until(self.cluster_ns())
        self.sink[HOST].pause = stalled
        self.model.stall(HOST, stalled)

    async def block_tx(self, port, blocked=True):
        """Hold the transmit side of a network port in reset, or let it go."""
        self.model.run_until(self.cluster_ns())
        self.sig(f"{self.port_prefix(port)}_tx_rst_n").value = 0 if blocked else 1
        self.model.block_tx(port, blocked)

    def watch_buffer(self):
        """Let the model judge cell charges near a limit against the counts
        that the switch shows. Every frame sent from now on must be told to
        the model, because ingress events are matched to frames by order."""
        self.watch = BufferWatch(self)
        self.watch.start()
        self.model.watch = self.watch

    # Checking

    def check(self, cond, message):
        if not cond:
            self.log.error("CHECK: %s", message)
            self.failures.append(message)

    def scoreboard(self, until_ns=None, ports=None, launch_tol_ps=None, check_missing=True):
        """Compare every port's frames with the model: content, order within
        each class, copy kind and launch times. Returns launch errors in ps."""
        if until_ns is None:
            until_ns = self.cluster_ns()
        self.model.run_until(until_ns)
        for problem in self.model.watch_problems:
            self.check(False, f"buffer watch: {problem}")
        self.model.watch_problems = []
        for rx, what, grids in self.model.unsure_arrivals:
            self.check(False, f"port {rx.port}: frame {rx.number} started at {rx.t_sof:.1f} ns, "
                              f"its {what} outcome depends on which of {grids} was in force "
                              f"at its lookup")
        self.model.unsure_arrivals = []
        stats = self.model.watch_stats
        if stats["tt_pairs"]:
            self.log.info("%d pairs of a TT commit and a schedule event of its flow and period "
                          "came within %.0f ns in the model, and the commit stage started %d of "
                          "them in the other order", stats["tt_pairs"], am.TT_ORDER_NS,
                          stats["tt_pairs_swapped"])
        launch_errors = []
        for port in (ports if ports is not None else range(P["ALL_PORTS"])):
            expected = list(self.model.out[port])
            seen = list(self.seen[port])
            estimates = []
            # Order holds within a class from one ingress port; copies from
            # different ports interleave as their commits happen to fall.
            streams = {}
            for c in expected:
                streams.setdefault(self._stream(c), []).append(c)
            for s in seen:
                if self._is_loose(s):
                    continue
                if port != HOST:
                    self.check(s.fcs_ok and not s.error,
                               f"port {port}: frame with bad FCS or error: {s}")
                match = None
                for label, lst in streams.items():
                    if not lst:
                        continue
                    head = lst[0]
                    if self._same(head, s):
                        match = (label, head)
                        break
                if match is None:
                    anywhere = [c for lst in streams.values() for c in lst if self._same(c, s)]
                    if anywhere:
                        self.check(False, f"port {port}: frame out of class order: {s}, "
                                          f"expected earlier {anywhere[0]}")
                        c = anywhere[0]
                        streams[self._stream(c)].remove(c)
                    else:
                        self.check(False, f"port {port}: unexpected frame {s} "
                                          f"{s.data[:24].hex()}")
                    continue
                label, c = match
                streams[label].pop(0)
                if port == HOST:
                    want = c.src | (c.reason << 4)
                    beats = s.tuser if isinstance(s.tuser, list) else [s.tuser or 0]
                    self.check(all((u or 0) & 0x3F == want for u in beats),
                               f"host tuser {beats}, expected {want:#x} on every beat for {c}")
                if c.launch is not None and port != HOST:
                    err = s.start_ps - self.sim_ps(c.launch)
                    launch_errors.append(err)
                    self.launches.append((c, err))
                    tol = port_period_ps(port) if launch_tol_ps is None else launch_tol_ps
                    self.check(abs(err) <= tol,
                               f"port {port}: launch error {err / 1000:.1f} ns for {c}")
                elif port != HOST and c.start is not None:
                    estimates.append((s.start_ps - self.sim_ps(c.start)) / 1000.0)
                if c.tc and port != HOST:
                    self._check_tc(c, s)
            if estimates:
                self.log.info("port %d: %d frames other than TT started %.1f to %.1f ns after "
                              "the model's estimate", port, len(estimates), min(estimates),
                              max(estimates))
            if check_missing:
                for lst in streams.values():
                    for c in lst:
                        # a copy whose last byte is not due yet may still come
                        end = (c.start if c.start is not None else c.ready) + \
                            am.wire_ns(port, len(c.data)) + 1_000
                        if end <= until_ns:
                            self.check(False, f"port {port}: expected frame missing: {c}")
        return launch_errors

    def _plain(self, data):
        """Frame bytes without the copy kind, which egress rewrites."""
        return frames.set_kind(bytes(data), P["KIND_ORIGINAL"], self.cfg.rtag_etype)

    def _is_loose(self, s):
        """A frame sent without telling the model: whole, or cut on the
        wire (bad FCS or an error code) as the start of one."""
        if not self.loose_data:
            return False
        if self._plain(s.data) in self.loose_data:
            return True
        if s.port != HOST and (s.error or not s.fcs_ok) and len(s.data) >= 14:
            head = self._plain(s.data)
            return any(d.startswith(head) for d in self.loose_data)
        return False

    @staticmethod
    def _stream(c):
        if c.launch is not None:
            return ("TT", None)
        return (c.label, c.src)

    def _same(self, c, s):
        if c.tc and len(c.data) == len(s.data):
            o = P["PCF_OFS_TC"]
            return c.data[:o] == s.data[:o] and c.data[o + 8:] == s.data[o + 8:]
        return c.data == s.data

    def _check_tc(self, c, s):
        rx = c.rx
        delta = (frames.tc_field(s.data) - frames.tc_field(rx.data)) % 2**64
        if delta >= 2**63:
            delta -= 2**64
        measured = delta / 65536.0
        actual = (s.start_ps - self.sim_ps(rx.t_sof)) / 1000.0
        tol = (port_period_ps(c.port) + port_period_ps(rx.port)) / 1000.0 + 3.0
        self.check(abs(measured - actual) <= tol,
                   f"port {c.port}: residence {measured:.1f} ns in the transparent clock, "
                   f"{actual:.1f} ns seen, for {c}")

    async def check_counters(self, keys):
        """keys: list of (code name, index)."""
        self.model.run_until(self.cluster_ns())
        for name, index in keys:
            count, total = await self.read_counter(P[name], index)
            want = self.model.counter(name, index)
            self.check(count == want, f"counter {name}[{index}] = {count}, model {want}")
            if name in ("CEV_RX_OK", "CEV_TX_OK"):
                want_sum = self.model.sums[(P[name], index)]
                self.check(total == want_sum,
                           f"counter {name}[{index}] bytes = {total}, model {want_sum}")

    def flows_used(self):
        """Flows of the hash table and of every flow entry written."""
        flows = set(self.flows_written)
        for e in self.cfg.hash.slots:
            if e is not None and e.flow is not None:
                flows.add(e.flow)
        return sorted(flows)

    def loose_slack(self, slack=None, cut=()):
        """Counter ranges for the frames sent without telling the model
        (model=False): each may be received, aborted or dropped whole on
        its ingress, and sent or cut on the ports of its lookup or flood
        mask. cut names ports whose transmit side was reset, where one
        frame on the wire may be cut. Frames of that kind sent after this
        call are added by check_all_counters."""
        slack = LooseSlack(slack or {})
        self._widen_loose(slack, self.sent)
        slack.sent_count = len(self.sent)
        for q in cut:
            low, high = slack.get(("CEV_TX_ABORT", q), (0, 0))
            slack[("CEV_TX_ABORT", q)] = (low, high + 1)
            low, high = slack.get(("CEV_TX_OK", q), (0, 0))
            slack[("CEV_TX_OK", q)] = (low - 1, high)
        return slack

    def _widen_loose(self, slack, records):
        def widen(key):
            low, high = slack.get(key, (0, 0))
            slack[key] = (low, high + 1)

        for rec in records:
            if rec.get("model", True):
                continue
            port = rec["port"]
            for code in ("CEV_RX_OK", "CEV_RX_ABORT", "CEV_RX_DROP", "CEV_LOOKUP_MISS",
                         "CEV_RX_FCS", "CEV_RX_RUNT"):
                widen((code, port))
            p = frames.parse(rec["data"], self.cfg.rtag_etype)
            entry = self.cfg.hash.lookup((p.vid << 48) | p.dmac)
            mask = (entry.mask if entry is not None else 0) | self.cfg.flood[port]
            for q in am.ports_of(mask & ~(1 << port)):
                widen(("CEV_TX_OK", q))
                widen(("CEV_TX_ABORT", q))

    async def check_all_counters(self, slack=None, flows=None):
        """Every counter the model keeps against the switch: every port,
        class and queue counter and the counters of every flow in use.
        slack maps (code name, index) to (low, high), the events allowed
        beyond the model's count where a test sends frames the model does
        not predict; the byte sum of such a counter is not compared."""
        slack = slack or {}
        late = self.late_launch_slack()
        if late:
            merged = LooseSlack(slack) if isinstance(slack, LooseSlack) else dict(slack)
            if isinstance(slack, LooseSlack):
                merged.sent_count = slack.sent_count
            for key, (low, high) in late.items():
                have = merged.get(key, (0, 0))
                merged[key] = (have[0] + low, have[1] + high)
            slack = merged
        if isinstance(slack, LooseSlack):
            later = [r for r in self.sent[slack.sent_count:] if not r.get("model", True)]
            if later:
                self.log.info("%d frames sent without the model after the counter ranges "
                              "were taken are allowed for too", len(later))
                slack = LooseSlack(slack)
                self._widen_loose(slack, later)
        if self.t0_ps is not None:
            # every frame the model has started must be through egress first
            self.model.run_until(self.cluster_ns())
            busy = max(self.model.wire_free.values()) - self.cluster_ns()
            if 0 < busy < 50_000:
                await Timer(int(busy) + 500, "ns")
            self.model.run_until(self.cluster_ns())
        keys = self.model.counter_keys(self.flows_used() if flows is None else flows)
        # a counter read takes about 45 core cycles
        self.extend_budget(60 * len(keys))
        read = 0
        for name, index in keys:
            if not isinstance(name, str) or name not in P:
                self.check(False, f"counter code {name} is not in the event include")
                continue
            with_sum = name in am.SUM_CODES
            if self.t0_ps is not None:
                if name == "CEV_TT_MISS":
                    await self.clear_of_dispatch(index)
                self.model.run_until(self.cluster_ns())
            count, total = await self.read_counter(P[name], index, with_sum=with_sum)
            read += 1
            want = self.model.counter(name, index)
            low, high = slack.get((name, index), (0, 0))
            if low == high == 0:
                self.check(count == want, f"counter {name}[{index}] = {count}, model {want}")
            else:
                self.check(want + low <= count <= want + high,
                           f"counter {name}[{index}] = {count}, model {want} "
                           f"with {low} to {high} allowed for frames it does not predict")
            if with_sum and low == high == 0:
                want_sum = self.model.sums[(P[name], index)]
                self.check(total == want_sum,
                           f"counter {name}[{index}] bytes = {total}, model {want_sum}")
        self.log.info("%d counters compared with the model", read)
        return read

    def late_launch_slack(self):
        """TX_LATE events that the launches seen by the scoreboard allow
        beyond the model's count, by (code, port): the port's copy of
        cluster time decides a launch near half a port period late."""
        bounds = {}
        judged = {}
        for c, err in self.launches:
            judged[id(c)] = (c, err)
        for c, err in judged.values():
            low, high = am.launch_late_bounds(c.port, err / 1000.0)
            if high:
                have = bounds.get(("CEV_TX_LATE", c.port), (0, 0))
                bounds[("CEV_TX_LATE", c.port)] = (have[0] + low, have[1] + high)
        return bounds

    def dispatch_due(self, port, low, high):
        """Cluster times from low to high at which dispatches of port fall due."""
        cfg = self.cfg
        model = self.model
        if not cfg.tt_en:
            return []
        span = 1 << cfg.cluster_log2
        times = []
        first = model.cycle_of(low + cfg.lead_ns) // span - 1
        last = model.cycle_of(high + cfg.lead_ns) // span
        for n in range(first, last + 1):
            for e in cfg.sched[model.bank_for_cycle(n * span)]:
                if e.port != port or e.release:
                    continue
                due = model.cycle_start((n << cfg.cluster_log2) + e.cycle) + e.offset - cfg.lead_ns
                if low <= due <= high:
                    times.append(due)
        return times

    async def clear_of_dispatch(self, port):
        """Wait until no dispatch of port falls due within COUNTER_QUIET_NS
        of now, so that the switch and the model have counted the same
        misses. A port whose dispatches leave no such gap in 16 tries is
        read as it is."""
        for _ in range(16):
            now = self.cluster_ns()
            near = self.dispatch_due(port, now - COUNTER_QUIET_NS, now + COUNTER_QUIET_NS)
            if not near:
                return
            await self.wait_until(max(near) + COUNTER_QUIET_NS + 1)

    def finish(self):
        if self.failures:
            raise AssertionError(f"{len(self.failures)} checks failed; first: "
                                 f"{self.failures[0]}")


class BufferWatch:
    """The class and free cell counts, each ingress port's counter events,
    the queue pops with the popped entry's length, the queue-full events
    of the commit stage and the cycles in which it starts TT commits and
    schedule events, sampled every core cycle at the signals between
    the units. The model judges a charge or an admission near a cell limit
    against them, and orders a TT commit and an event of its flow that
    come close together, because the cycles of charges, frees, pops,
    commits and events are left to the design."""

    def __init__(self, env):
        self.env = env
        self.times = []
        self.counts = []                # (BE, RC, TT, PCF, free) from times[i] on
        self.events = {p: [] for p in range(P["ALL_PORTS"])}   # (time, code, index or value)
        queues = P["ALL_PORTS"] * P["QTYPES"]
        self.pop_times = {q: [] for q in range(queues)}
        self.popped = {q: [0] for q in range(queues)}          # cells popped before each pop
        self.refusals = {q: [] for q in range(queues)}         # [time, copies not yet matched]
        self.tt_commits = {}            # (port, flow, seq) -> start times not yet matched
        self.tt_events = {}             # (flow, port, release, period) -> start time
        self.until = float("-inf")

    def start(self):
        cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.env.dut
        width = P["CEV_W"]
        count_w = P["CELL_COUNT_W"]
        last = None
        while True:
            await RisingEdge(dut.clk)
            now = self.env.cluster_ns()
            classes = dut.status_class_cells.value
            free = dut.status_free_cells.value
            if classes.is_resolvable and free.is_resolvable:
                word = int(classes)
                counts = tuple((word >> (count_w * c)) & ((1 << count_w) - 1)
                               for c in range(4)) + (int(free),)
                if counts != last:
                    self.times.append(now)
                    self.counts.append(counts)
                    last = counts
            valid = dut.ingress_counter_event_valid.value
            if valid.is_resolvable and int(valid):
                valid = int(valid)
                data = int(dut.ingress_counter_event_data.value)
                for port in range(P["ALL_PORTS"]):
                    if (valid >> port) & 1:
                        event = (data >> (port * width)) & ((1 << width) - 1)
                        code = (event >> P["CEV_CODE_LSB"]) & ((1 << P["CEV_CODE_W"]) - 1)
                        index = (event >> P["CEV_INDEX_LSB"]) & ((1 << P["CEV_INDEX_W"]) - 1)
                        value = (event >> P["CEV_VALUE_LSB"]) & ((1 << P["CEV_VALUE_W"]) - 1)
                        self.events[port].append(
                            (now, code, value if code == P["CEV_RX_OK"] else index))
            pop = dut.queue_pop_valid.value
            if pop.is_resolvable and int(pop):
                queue = int(dut.queue_pop_index.value)
                # the heads of empty queues are unknown, so only the popped
                # field is converted
                heads = str(dut.queue_head.value)
                low = queue * P["QE_W"] + P["QE_LEN_LSB"]
                length = _bits(heads, low, P["LEN_W"])
                self.pop_times[queue].append(now)
                self.popped[queue].append(self.popped[queue][-1] + frames.cells(length))
            valid = dut.fwd_counter_event_valid.value
            if valid.is_resolvable and int(valid):
                valid = int(valid)
                data = int(dut.fwd_counter_event_data.value)
                for stream in range(2):
                    if (valid >> stream) & 1:
                        event = (data >> (stream * width)) & ((1 << width) - 1)
                        code = (event >> P["CEV_CODE_LSB"]) & ((1 << P["CEV_CODE_W"]) - 1)
                        if code != P["CEV_QUEUE_FULL"]:
                            continue
                        index = (event >> P["CEV_INDEX_LSB"]) & ((1 << P["CEV_INDEX_W"]) - 1)
                        value = (event >> P["CEV_VALUE_LSB"]) & ((1 << P["CEV_VALUE_W"]) - 1)
                        self.refusals[index].append([now, value])
            self._sample_commit_stage(now)
            self.until = now

    def _sample_commit_stage(self, now):
        # A commit request taken in one cycle starts in the next, and an
        # event starts in the cycle it is taken.
        dut = self.env.dut
        taken = dut.commit_request_valid.value
        ready = dut.commit_request_ready.value
        if taken.is_resolvable and ready.is_resolvable and int(taken) & int(ready):
            taken = int(taken) & int(ready)
            bits = str(dut.commit_request_data.value)
            for port in range(P["ALL_PORTS"]):
                if not (taken >> port) & 1:
                    continue
                base = port * P["CMQ_W"]
                lkr = base + P["CMQ_LKR_LSB"]
                klass = _bits(bits, lkr + P["LKR_CLASS_LSB"], P["CLASS_W"])
                if klass != P["CLASS_TT"] or not _bits(bits, lkr + P["LKR_FLOW_VALID_BIT"], 1):
                    continue
                flow = _bits(bits, lkr + P["LKR_FLOW_LSB"], P["FLOW_W"])
                seq = None
                if _bits(bits, base + P["CMQ_RTAG_BIT"], 1):
                    seq = _bits(bits, base + P["CMQ_SEQ_LSB"], P["SEQ_W"])
                self.tt_commits.setdefault((port, flow, seq), []).append(now + CORE_PS / 1000.0)
        valid = dut.schedule_event_valid.value
        ready = dut.schedule_event_ready.value
        if valid.is_resolvable and ready.is_resolvable and int(valid) & int(ready):
            bits = str(dut.schedule_event_data.value)
            key = (_bits(bits, P["SEV_FLOW_LSB"], P["FLOW_W"]),
                   _bits(bits, P["SEV_PORT_LSB"], P["PORT_W"]),
                   bool(_bits(bits, P["SEV_KIND_BIT"], 1) == P["SEV_KIND_RELEASE"]),
                   _bits(bits, P["SEV_CYCLE_LSB"], P["CYCLE_TAG_W"]))
            self.tt_events[key] = now

    def span(self, t0, t1):
        """Every count in force at some time from t0 to t1."""
        first = max(0, bisect.bisect_right(self.times, t0) - 1)
        last = bisect.bisect_right(self.times, t1)
        return self.counts[first:max(last, first + 1)]

    def outcome(self, port, index):
        """The index-th event of the port's ingress, (time, code, index or
        value), or None until it came."""
        events = self.events[port]
        return events[index] if index < len(events) else None

    def popped_before(self, queue, t):
        """Cells of the copies popped from queue before time t."""
        return self.popped[queue][bisect.bisect_left(self.pop_times[queue], t)]

    def tt_commit_start(self, port, flow, seq, after):
        """Start of the first commit of a TT frame of the flow from port with
        sequence number seq (None without a redundancy tag) after the time
        given, taken so that no other frame is matched to it; None when the
        watch has not seen one."""
        starts = self.tt_commits.get((port, flow, seq), [])
        for i, when in enumerate(starts):
            if when >= after:
                del starts[:i + 1]
                return when
        return None

    def tt_event_start(self, flow, port, release, period):
        return self.tt_events.get((flow, port, release, period))

    def claim_refusal(self, queue, t0, t1):
        """Take one refused copy of queue counted from t0 to t1; False when
        there is none left."""
        for entry in self.refusals[queue]:
            if entry[0] > t1:
                break
            if entry[0] >= t0 and entry[1] > 0:
                entry[1] -= 1
                return True
        return False


def _bits(text, lsb, width):
    """A field of a bus value read as a string, or None when any of its
    bits is not 0 or 1."""
    part = text[len(text) - lsb - width:len(text) - lsb]
    return int(part, 2) if set(part) <= {"0", "1"} else None


class LooseSlack(dict):
    """Counter ranges of loose_slack, which remember how many frames had
    been sent when they were taken."""

    sent_count = 0


def target_line(name, value, unit, limit, why=None):
    """Print a target measurement, or say plainly why it was not measured."""
    if value is None:
        line = f"TARGET {name}: not measured, {why}; limit {limit} (make test)"
    else:
        line = f"TARGET {name}: measured {value} {unit}, limit {limit} (make test)"
    print(line, flush=True)
    return line
