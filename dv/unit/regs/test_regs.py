"""Unit tests of the register block against the register map model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Edge, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from regmap import (C, CounterModel, FLOW_CODES, INDEX_RANGES, RX_CODES, SYNC_INDEXES,
                    SYNC_REJECT_REASONS, TX_CODES, counter_number, registers, sync_registers)

CEV_W = 31
EEV_W = 18
CEV_STREAMS = 27
LOOKUP, COMMIT0, COMMIT1 = 11, 12, 13
EGRESS_FIRST = 14
SYNC0, SYNC1 = 25, 26
EEV_STREAMS = 3
# The largest counter bank (commit stream 0) is cleared one word a cycle
CLEAR_CYCLES = 2576
READ_BOUND = 12
TBL_OWNER = {C["TBL_HASH"]: "cls", C["TBL_FLOW"]: "cls", C["TBL_SEQ"]: "fwd", C["TBL_SCHED"]: "timing",
             C["TBL_SYNC"]: "sync"}
ZERO_INPUTS = ("counter_event_valid", "counter_event_data", "error_event_valid", "error_event_data", "tx_late_pulse", "tx_abort_pulse",
               "rx_drop_pulse", "status_free_cells", "status_class_cells", "status_pool_free", "tb_cluster_ns",
               "tb_cycle_num", "schedule_bank_active", "schedule_switch_pending", "table_cls_done",
               "table_cls_status", "table_cls_rdata", "table_fwd_done", "table_fwd_status", "table_fwd_rdata",
               "table_timing_done", "table_timing_status", "table_timing_rdata", "table_sync_done", "table_sync_status",
               "table_sync_rdata", "sync_reg_wr_error", "sync_reg_rd_data", "sync_reg_rd_error",
               "sync_state_pulse", "tb_corr_refused_valid", "tb_corr_refused_source",
               "fwd_counter_event_lost")


class SyncRegs:
    """Register side of the synchronization unit: a write is answered in its own cycle,
    a read one cycle later; offsets outside the map answer an error."""

    def __init__(self, dut):
        self.dut = dut
        self.regs = {off: [mask, access, reset] for _, off, mask, access, reset in sync_registers()}
        self.writes = []
        self.reads = []
        self.read_pulse_cycles = []

    def start(self):
        cocotb.start_soon(self._write_error())
        cocotb.start_soon(self._run())

    async def _write_error(self):
        dut = self.dut
        while True:
            await Edge(dut.sync_reg_wr_addr)
            addr = dut.sync_reg_wr_addr.value
            dut.sync_reg_wr_error.value = int(addr.is_resolvable and int(addr) not in self.regs)

    async def _run(self):
        dut = self.dut
        cycle = 0
        while True:
            await ReadOnly()
            rd = dut.sync_reg_rd_valid.value == 1 and dut.rst_n.value == 1
            if rd:
                rd_addr = int(dut.sync_reg_rd_addr.value)
            wr = dut.sync_reg_wr_valid.value == 1 and dut.rst_n.value == 1
            if wr:
                wr_addr = int(dut.sync_reg_wr_addr.value)
                wr_data = int(dut.sync_reg_wr_data.value)
                strb = int(dut.sync_reg_wr_strb.value)
            await RisingEdge(dut.clk)
            cycle += 1
            if wr:
                self.writes.append((wr_addr, wr_data, strb))
                reg = self.regs.get(wr_addr)
                if reg and reg[1] == "RW":
                    lanes = sum(0xFF << (8 * k) for k in range(4) if strb >> k & 1)
                    reg[2] = (reg[2] & ~lanes | wr_data & lanes) & reg[0]
            if rd:
                self.reads.append(rd_addr)
                self.read_pulse_cycles.append(cycle)
                reg = self.regs.get(rd_addr)
                dut.sync_reg_rd_data.value = reg[2] if reg else random.getrandbits(32)
                dut.sync_reg_rd_error.value = int(reg is None)
            else:
                dut.sync_reg_rd_data.value = random.getrandbits(32)
                dut.sync_reg_rd_error.value = random.getrandbits(1)


def cev(code, index, value):
    return code | (index << 5) | (value << 15)


class Tb:
    def __init__(self, dut):
        self.dut = dut
        self.axil = None
        self.cycle = 0
        self.owner_silent = set()
        self.owner_tables = {}
        self.owner_requests = []

    async def start(self, init_done=7):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2778, unit="ps").start())
        for name in ZERO_INPUTS:
            getattr(dut, name).value = 0
        self.sync = SyncRegs(dut)
        self.sync.start()
        dut.init_done.value = 0
        dut.rst_n.value = 0
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        cocotb.start_soon(self._count_cycles())
        cocotb.start_soon(self._table_owners())
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        dut.init_done.value = init_done

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def wait_ready(self):
        while not int(self.dut.sys_ready.value):
            await RisingEdge(self.dut.clk)

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), resp.resp

    async def write(self, addr, value, nbytes=4, offset=0):
        data = (value >> (8 * offset)).to_bytes(8, "little")[:nbytes]
        resp = await self.axil.write(addr + offset, data)
        return resp.resp

    # Table owners answer like the lookup engine, commit stage and timing
    async def _table_owners(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value) or not int(dut.table_req_valid.value):
                continue
            target = int(dut.table_req_target.value)
            req = (target, int(dut.table_req_op.value), int(dut.table_req_addr.value),
                   int(dut.table_req_wdata.value))
            self.owner_requests.append(req)
            if target in TBL_OWNER and target not in self.owner_silent:
                cocotb.start_soon(self._answer(TBL_OWNER[target], req))

    async def _answer(self, owner, req):
        dut = self.dut
        target, op, addr, wdata = req
        table = self.owner_tables.setdefault(target, {})
        status, rdata = C["TBL_OK"], 0
        if op == C["TBL_OP_WRITE"]:
            table[addr] = wdata
        elif op == C["TBL_OP_READ"]:
            if addr in table:
                rdata = table[addr]
            else:
                status = C["TBL_NOT_FOUND"]
        elif op == C["TBL_OP_INSERT"]:
            key = wdata & ((1 << 64) - 1)
            if key not in table and len(table) >= 4:
                status = C["TBL_FULL"]
            else:
                table[key] = wdata
        elif op == C["TBL_OP_DELETE"]:
            key = wdata & ((1 << 64) - 1)
            if table.pop(key, None) is None:
                status = C["TBL_NOT_FOUND"]
        elif op == C["TBL_OP_SEARCH"]:
            key = wdata & ((1 << 64) - 1)
            if key in table:
                rdata = table[key]
            else:
                status = C["TBL_NOT_FOUND"]
        await ClockCycles(dut.clk, random.randint(1, 30))
        getattr(dut, f"table_{owner}_status").value = status
        getattr(dut, f"table_{owner}_rdata").value = rdata
        getattr(dut, f"table_{owner}_done").value = 1
        await RisingEdge(dut.clk)
        getattr(dut, f"table_{owner}_done").value = 0
        getattr(dut, f"table_{owner}_rdata").value = random.getrandbits(128)

    async def table(self, target, op, addr=0, data=0, poll=True):
        for i in range(4):
            assert await self.write(C["REG_TBL_DATA_BASE"] + 4 * i,
                                    (data >> (32 * i)) & 0xFFFFFFFF) == AxiResp.OKAY
        assert await self.write(C["REG_TBL_ADDR"], addr) == AxiResp.OKAY
        cmd = target | (op << C["TBL_CMD_OP_LSB"]) | (1 << C["TBL_CMD_GO_BIT"])
        resp = await self.write(C["REG_TBL_CMD"], cmd)
        assert resp == AxiResp.OKAY, "table command refused"
        while poll:
            status, _ = await self.read(C["REG_TBL_STATUS"])
            if not status & 1:
                break
        status, _ = await self.read(C["REG_TBL_STATUS"])
        assert status & 2, "DONE not set at the end of a command"
        result = (status >> C["TBL_STATUS_RESULT_LSB"]) & 3
        rdata = 0
        for i in range(4):
            word, _ = await self.read(C["REG_TBL_DATA_BASE"] + 4 * i)
            rdata |= word << (32 * i)
        return result, rdata, status

    async def counter(self, n):
        result, rdata, _ = await self.table(C["TBL_COUNTER"], C["TBL_OP_READ"], n)
        assert result == C["TBL_OK"], f"counter {n:#x} read gave status {result}"
        return rdata & ((1 << 48) - 1), (rdata >> C["CNT_RDATA_SUM_LSB"]) & ((1 << 48) - 1)


def cfg_value(dut, reg):
    width = 11 if reg.port in ("cfg_port_en", "cfg_port_es", "cfg_port_hold",
                               "cfg_port_shuffle", "cfg_flood_mask") else 48
    width = {"cfg_rtag_etype": 16, "cfg_pcf_etype": 16, "cfg_rsv_tt": 12, "cfg_rsv_pcf": 12,
             "cfg_pool_rsv_pcf": 12, "cfg_pool_rsv_race": 12, "cfg_quota": 12,
             "cfg_qlim_cells": 12, "cfg_tb_rate": 32, "cfg_icycle_len": 32, "cfg_cluster_k": 3,
             "cfg_tb_corr_offset": 32, "cfg_seq_window": 16, "cfg_seq_resync": 8,
             "cfg_pcf_to_host": 1, "cfg_sc_tt_en": 1, "table_req_addr": 16,
             "table_req_wdata": 32, "cfg_switch_mac": 32}.get(reg.port, width)
    return (int(getattr(dut, reg.port).value) >> reg.lsb) & ((1 << width) - 1)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_values_and_access(dut):
    """Every register resets to its documented value and keeps its access rule."""
    tb = Tb(dut)
    await tb.start()
    regs = registers()
    for reg in regs:
        value, resp = await tb.read(reg.addr)
        assert resp == AxiResp.OKAY, f"{reg.name} read answered {resp}"
        assert value == reg.reset, f"{reg.name} reset {value:#x}, expected {reg.reset:#x}"
        if reg.port:
            assert cfg_value(dut, reg) == reg.reset & reg.mask, f"{reg.name} output at reset"

    await tb.wait_ready()
    shadow = {reg.addr: reg.reset for reg in regs}
    for _ in range(2):
        for reg in regs:
            if reg.access == "WC" or reg.access == "W1C":
                continue
            value = random.getrandbits(32)
            nbytes, offset = random.choice([(4, 0), (1, 0), (1, 1), (2, 2), (1, 3), (2, 0)])
            resp = await tb.write(reg.addr, value, nbytes, offset)
            assert resp == AxiResp.OKAY, f"{reg.name} write answered {resp}"
            if reg.access == "RW":
                lanes = sum(0xFF << (8 * (offset + k)) for k in range(nbytes))
                shadow[reg.addr] = (shadow[reg.addr] & ~lanes | value & lanes) & reg.mask
            got, _ = await tb.read(reg.addr)
            assert got == shadow[reg.addr], f"{reg.name} read {got:#x}, expected {shadow[reg.addr]:#x}"
            if reg.port and reg.access == "RW":
                assert cfg_value(dut, reg) == shadow[reg.addr], f"{reg.name} output"

    # Unmapped addresses answer SLVERR and read zero
    for addr in (0x0014, 0x0170, 0x0220, 0x03B0, 0x07FC, 0x0900, 0xFFFC):
        value, resp = await tb.read(addr)
        assert resp == AxiResp.SLVERR and value == 0, f"read of {addr:#x}"
        assert await tb.write(addr, 0xFFFFFFFF) == AxiResp.SLVERR, f"write of {addr:#x}"

    # One-cycle pulses
    seen = {"cfg_tb_corr_valid": 0, "cfg_sc_switch_req": 0}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            for name in seen:
                seen[name] += int(getattr(dut, name).value)

    watcher = cocotb.start_soon(watch())
    await tb.write(C["REG_TB_CORR_CTRL"], 1)
    await tb.write(C["REG_SC_CTRL"], 1 << C["SC_CTRL_SWITCH_BIT"])
    await ClockCycles(dut.clk, 4)
    watcher.cancel()
    assert seen == {"cfg_tb_corr_valid": 1, "cfg_sc_switch_req": 1}, seen

    # Status inputs
    dut.status_free_cells.value = 0x5A5
    dut.status_pool_free.value = 0x1234
    dut.status_class_cells.value = 0x111 | (0x222 << 12) | (0x333 << 24) | (0x444 << 36)
    dut.tb_cycle_num.value = 0xCAFEF00D
    dut.schedule_bank_active.value = 1
    dut.schedule_switch_pending.value = 1
    await RisingEdge(dut.clk)
    assert (await tb.read(C["REG_FREE_CELLS"]))[0] == 0x5A5
    assert (await tb.read(C["REG_POOL_FREE"]))[0] == 0x1234
    for c in range(4):
        assert (await tb.read(C["REG_CLASS_CELLS_BASE"] + 4 * c))[0] == 0x111 * (c + 1)
    assert (await tb.read(C["REG_ICYCLE_NUM"]))[0] == 0xCAFEF00D
    assert (await tb.read(C["REG_SC_STATUS"]))[0] == 3
    status, _ = await tb.read(C["REG_SYS_STATUS"])
    assert status == 0x1F, f"SYS_STATUS {status:#x}"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_cluster_time_latch(dut):
    """The high word of cluster time is the one latched by the low-word read."""
    tb = Tb(dut)
    await tb.start()
    dut.tb_cluster_ns.value = 0x0000_0001_FFFF_FFF0
    await RisingEdge(dut.clk)
    low, _ = await tb.read(C["REG_CLUSTER_NS_LO"])
    dut.tb_cluster_ns.value = 0x0000_0002_0000_0010
    await ClockCycles(dut.clk, 3)
    high, _ = await tb.read(C["REG_CLUSTER_NS_HI"])
    assert (low, high) == (0xFFFFFFF0, 1), (hex(low), hex(high))
    low, _ = await tb.read(C["REG_CLUSTER_NS_LO"])
    high, _ = await tb.read(C["REG_CLUSTER_NS_HI"])
    assert (low, high) == (0x10, 2)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_access_in_reset_and_first_cycle(dut):
    """No channel is ready in reset; an access raised in the first cycle after reset completes."""
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    for name in ZERO_INPUTS:
        getattr(dut, name).value = 0
    dut.init_done.value = 7
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2778, unit="ps").start())

    # Requests held during reset are not taken
    dut.s_axil_araddr.value = C["REG_ID"]
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = C["REG_PORT_EN"]
    dut.s_axil_wdata.value = 0x155
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    for _ in range(8):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.s_axil_arready.value) and not int(dut.s_axil_awready.value)
        assert not int(dut.s_axil_rvalid.value) and not int(dut.s_axil_bvalid.value)

    # Release, then the requests complete
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    read_done = write_done = False
    for _ in range(8):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axil_arready.value):
            await RisingEdge(dut.clk)
            dut.s_axil_arvalid.value = 0
            await ReadOnly()
        if int(dut.s_axil_rvalid.value):
            assert int(dut.s_axil_rdata.value) == C["RST_ID"] and int(dut.s_axil_rresp.value) == 0
            read_done = True
        if int(dut.s_axil_awready.value):
            await RisingEdge(dut.clk)
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            await ReadOnly()
        if int(dut.s_axil_bvalid.value):
            assert int(dut.s_axil_bresp.value) == 0
            write_done = True
        if read_done and write_done:
            break
    assert read_done and write_done, "access after reset did not complete"
    await RisingEdge(dut.clk)
    assert int(dut.cfg_port_en.value) == 0x155

    # A table command before sys_ready is refused
    await RisingEdge(dut.clk)
    assert not int(dut.sys_ready.value)
    axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                         reset_active_level=False)
    resp = await axil.write(C["REG_TBL_CMD"], (C["TBL_COUNTER"] | 1 << 31).to_bytes(4, "little"))
    assert resp.resp == AxiResp.SLVERR
    status = int.from_bytes((await axil.read(C["REG_TBL_STATUS"], 4)).data, "little")
    assert status == 0, f"TBL_STATUS {status:#x} after a refused command"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_table_commands(dut):
    """Table commands reach their owner with the shadow contents and report the owner's answer."""
    tb = Tb(dut)
    await tb.start(init_done=0)
    await ClockCycles(dut.clk, CLEAR_CYCLES + 20)
    status, _ = await tb.read(C["REG_SYS_STATUS"])
    assert status & 3 == 2, f"counter clear should be done, sys_ready low: {status:#x}"
    resp = await tb.write(C["REG_TBL_CMD"], C["TBL_FLOW"] | 1 << 31)
    assert resp == AxiResp.SLVERR and not tb.owner_requests
    dut.init_done.value = 7
    await tb.wait_ready()

    await tb.write(C["REG_IRQ_ENABLE"], 1 << C["IRQ_TBL_DONE_BIT"])
    expected = {}
    for _ in range(40):
        target = random.choice([C["TBL_FLOW"], C["TBL_SEQ"], C["TBL_SCHED"]])
        addr = random.randrange(8)
        if random.random() < 0.5:
            data = random.getrandbits(128)
            result, _, _ = await tb.table(target, C["TBL_OP_WRITE"], addr, data)
            assert result == C["TBL_OK"]
            expected[(target, addr)] = data
            assert tb.owner_requests[-1] == (target, C["TBL_OP_WRITE"], addr, data)
        else:
            result, rdata, _ = await tb.table(target, C["TBL_OP_READ"], addr, random.getrandbits(128))
            if (target, addr) in expected:
                assert result == C["TBL_OK"] and rdata == expected[(target, addr)]
            else:
                assert result == C["TBL_NOT_FOUND"]
        assert int(dut.irq.value), "TBL_DONE interrupt missing"
        assert await tb.write(C["REG_IRQ_STATUS"], 1 << C["IRQ_TBL_DONE_BIT"]) == AxiResp.OKAY
        await ClockCycles(dut.clk, 2)
        assert not int(dut.irq.value), "interrupt still high after clearing"

    # Hash insert, search, delete and a full table
    keys = [random.getrandbits(64) for _ in range(5)]
    for i, key in enumerate(keys):
        result, _, _ = await tb.table(C["TBL_HASH"], C["TBL_OP_INSERT"], 0, key | (i << 64))
        assert result == (C["TBL_OK"] if i < 4 else C["TBL_FULL"])
    result, rdata, _ = await tb.table(C["TBL_HASH"], C["TBL_OP_SEARCH"], 0, keys[2])
    assert result == C["TBL_OK"] and rdata == keys[2] | (2 << 64)
    result, _, _ = await tb.table(C["TBL_HASH"], C["TBL_OP_DELETE"], 0, keys[2])
    assert result == C["TBL_OK"]
    result, _, _ = await tb.table(C["TBL_HASH"], C["TBL_OP_SEARCH"], 0, keys[2])
    assert result == C["TBL_NOT_FOUND"]
    # An insert leaves the shadow data as written
    result, rdata, _ = await tb.table(C["TBL_HASH"], C["TBL_OP_INSERT"], 0, keys[2] | (7 << 64))
    assert result == C["TBL_OK"] and rdata == keys[2] | (7 << 64)

    # Shadow registers are refused while busy, and a silent owner times out
    tb.owner_silent.add(C["TBL_SEQ"])
    await tb.write(C["REG_TBL_ADDR"], 3)
    assert await tb.write(C["REG_TBL_CMD"], C["TBL_SEQ"] | 1 << 31) == AxiResp.OKAY
    start = tb.cycle
    assert await tb.write(C["REG_TBL_DATA_BASE"], 0x1234) == AxiResp.SLVERR
    assert await tb.write(C["REG_TBL_ADDR"], 4) == AxiResp.SLVERR
    assert await tb.write(C["REG_TBL_CMD"], C["TBL_FLOW"] | 1 << 31) == AxiResp.SLVERR
    assert (await tb.read(C["REG_TBL_ADDR"]))[0] == 3
    while (await tb.read(C["REG_TBL_STATUS"]))[0] & 1:
        await ClockCycles(dut.clk, 200)
    status, _ = await tb.read(C["REG_TBL_STATUS"])
    waited = tb.cycle - start
    assert status == (2 | C["TBL_ERROR"] << 4 | 1 << C["TBL_STATUS_TIMEOUT_BIT"]), hex(status)
    assert C["TBL_TIMEOUT_CYCLES"] <= waited < C["TBL_TIMEOUT_CYCLES"] + 400, waited
    # A late answer is ignored
    dut.table_fwd_done.value = 1
    dut.table_fwd_status.value = 0
    await RisingEdge(dut.clk)
    dut.table_fwd_done.value = 0
    await ClockCycles(dut.clk, 2)
    assert (await tb.read(C["REG_TBL_STATUS"]))[0] == status


async def drive_streams(tb, model, cycles, hot=None):
    """Every stream at its maximum rate: port streams every 8 cycles, the lookup and
    commit streams and the transmit pulses as often as the document allows."""
    dut = tb.dut
    phase = [random.randrange(8) for _ in range(CEV_STREAMS)]
    last_pulse = [[-100] * 10, [-100] * 10, [-100] * 10]
    flows = 16
    for cycle in range(cycles):
        valid = 0
        data = 0
        for s in range(11):
            if (cycle + phase[s]) % 8 == 0:
                draw = random.random()
                if draw < 0.2:
                    code, index = C["CEV_RX_NOCELL"], random.randrange(4)
                elif draw < 0.25:
                    code, index = C["CEV_FLOW_MAXLEN"], random.randrange(flows)
                else:
                    code, index = random.choice(RX_CODES), s
                value = random.randrange(60, 1533)
                valid |= 1 << s
                data |= cev(code, index, value) << (CEV_W * s)
                model.event(code, index, value, code != C["CEV_FLOW_MAXLEN"])
            e = EGRESS_FIRST + s
            if (cycle + phase[e]) % 8 == 0:
                code = random.choice(TX_CODES)
                value = random.randrange(60, 1533)
                valid |= 1 << e
                data |= cev(code, s, value) << (CEV_W * e)
                model.event(code, s, value, True)
        for s, codes in ((LOOKUP, ("FLOW_WINDOW", "FLOW_POLICED", "LOOKUP_MISS")),
                         (COMMIT0, ("FLOW_ACCEPT", "FLOW_DUP", "FLOW_STALE", "FLOW_LATE",
                                    "FLOW_MAXLEN", "TT_MISS")),
                         (COMMIT1, ("FLOW_OVERDUE", "QUEUE_FULL"))):
            code = C["CEV_" + random.choice(codes)]
            if code == C["CEV_QUEUE_FULL"]:
                index = random.randrange(44)
            elif code in (C["CEV_LOOKUP_MISS"], C["CEV_TT_MISS"]):
                index = random.randrange(11)
            else:
                index = random.randrange(flows)
            value = random.getrandbits(16)
            valid |= 1 << s
            data |= cev(code, index, value) << (CEV_W * s)
            model.event(code, index, value, False)
        for s, codes in ((SYNC0, ("SYNC_REJECT", "SYNC_ACCEPT")),
                         (SYNC1, ("SYNC_STATE", "SYNC_CLIQUE", "SYNC_WINDOW"))):
            code = C["CEV_" + random.choice(codes)]
            index = random.choice(SYNC_INDEXES[code])
            valid |= 1 << s
            data |= cev(code, index, random.getrandbits(16)) << (CEV_W * s)
            model.event(code, index, 0, False)
        pulses = [0, 0, 0]
        for p in range(10):
            for kind, code in enumerate(("TX_LATE", "TX_ABORT", "RX_DROP")):
                if cycle - last_pulse[kind][p] >= 24 and random.random() < 0.1:
                    last_pulse[kind][p] = cycle
                    pulses[kind] |= 1 << p
                    model.event(C["CEV_" + code], p, 0, True)
        dut.counter_event_valid.value = valid
        dut.counter_event_data.value = data
        dut.tx_late_pulse.value = pulses[0]
        dut.tx_abort_pulse.value = pulses[1]
        dut.rx_drop_pulse.value = pulses[2]
        await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    dut.tx_late_pulse.value = 0
    dut.tx_abort_pulse.value = 0
    dut.rx_drop_pulse.value = 0


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_counters_full_rate(dut):
    """Counters match the model with every stream at full rate, and reads are exact
    against concurrent increments."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    model = CounterModel()
    driver = cocotb.start_soon(drive_streams(tb, model, 3000))

    # Reads during the load see every event before the command and none after it
    hot = counter_number(C["CEV_FLOW_ACCEPT"], 3)
    reads = 0
    while not driver.done():
        before = model.count.get(hot, 0)
        count, _ = await tb.counter(hot)
        after = model.count.get(hot, 0)
        assert before <= count <= after, f"concurrent read {count} outside [{before}, {after}]"
        reads += 1
    assert reads > 5
    await ClockCycles(dut.clk, 20)

    lost, _ = await tb.read(C["REG_CNT_LOST"])
    assert lost == 0, f"{lost} counter events lost"
    numbers = set(model.count)
    for code, indexes in INDEX_RANGES.items():
        numbers.add(counter_number(code, indexes[-1]))
    for n in sorted(numbers):
        count, total = await tb.counter(n)
        exp_count, exp_sum = model.expect(n)
        assert (count, total) == (exp_count, exp_sum), \
            f"counter {n:#x}: ({count}, {total}) expected ({exp_count}, {exp_sum})"
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0
    assert (await tb.read(C["REG_IRQ_STATUS"]))[0] & (1 << C["IRQ_CNT_LOST_BIT"]) == 0

    # Write, then count on top
    n = counter_number(C["CEV_RX_OK"], 7)
    result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, 5 | (1000 << 64))
    assert result == C["TBL_OK"]
    assert await tb.counter(n) == (5, 1000)
    dut.counter_event_valid.value = 1 << 7
    dut.counter_event_data.value = cev(C["CEV_RX_OK"], 7, 64) << (CEV_W * 7)
    await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    await ClockCycles(dut.clk, 8)
    assert await tb.counter(n) == (6, 1064)

    # Unknown counter numbers end with TBL_ERROR
    for bad in (counter_number(28, 0), counter_number(C["CEV_RX_OK"], 16), 0x8000,
                counter_number(C["CEV_RX_DROP"], 16), counter_number(C["CEV_SYNC_REJECT"], SYNC_REJECT_REASONS),
                counter_number(C["CEV_SYNC_STATE"], 0), counter_number(C["CEV_SYNC_STATE"], 7),
                counter_number(C["CEV_SYNC_CLIQUE"], 2), counter_number(C["CEV_SYNC_WINDOW"], 17),
                counter_number(C["CEV_SYNC_ACCEPT"], 17)):
        result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_READ"], bad)
        assert result == C["TBL_ERROR"], hex(bad)

    # A code from a stream that does not report it is lost and counted
    for stream, code in ((LOOKUP, C["CEV_FLOW_ACCEPT"]), (COMMIT1, C["CEV_TT_MISS"]),
                         (SYNC0, C["CEV_SYNC_STATE"]), (SYNC1, C["CEV_SYNC_ACCEPT"])):
        dut.counter_event_valid.value = 1 << stream
        dut.counter_event_data.value = cev(code, 1, 0) << (CEV_W * stream)
        await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    await ClockCycles(dut.clk, 4)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 4
    await tb.write(C["REG_CNT_LOST"], 0)

    # An event outside the counter table is lost and counted
    await tb.write(C["REG_IRQ_ENABLE"], 1 << C["IRQ_CNT_LOST_BIT"])
    dut.counter_event_valid.value = (1 << 2) | (1 << LOOKUP)
    dut.counter_event_data.value = (cev(C["CEV_FLOW_ACCEPT"], 1, 0) << (CEV_W * 2)) | \
        (cev(C["CEV_RX_OK"], 1, 0) << (CEV_W * LOOKUP))
    await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    await ClockCycles(dut.clk, 4)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 2
    assert int(dut.irq.value)
    await tb.write(C["REG_CNT_LOST"], 0)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_error_log(dut):
    """Entries come out in order with their time; overflow is counted and interrupts."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    await tb.write(C["REG_IRQ_ENABLE"], (1 << C["IRQ_ELOG_BIT"]) | (1 << C["IRQ_ELOG_OVF_BIT"]))
    sent = []
    for i in range(40):
        stream = i % EEV_STREAMS
        code, port, flow = random.randrange(1, 12), random.randrange(11), random.randrange(1024)
        dut.tb_cluster_ns.value = 1_000_000 + 10 * i
        dut.error_event_valid.value = 1 << stream
        dut.error_event_data.value = (code | port << 4 | flow << 8) << (EEV_W * stream)
        sent.append((code, port, flow))
        await RisingEdge(dut.clk)
        dut.error_event_valid.value = 0
        await RisingEdge(dut.clk)
    dut.tx_late_pulse.value = 1 << 6
    await RisingEdge(dut.clk)
    dut.tx_late_pulse.value = 0
    await ClockCycles(dut.clk, 4)

    assert (await tb.read(C["REG_ELOG_STATUS"]))[0] == 32
    assert (await tb.read(C["REG_ELOG_OVERFLOW"]))[0] == 9
    irq_status, _ = await tb.read(C["REG_IRQ_STATUS"])
    assert irq_status & 3 == 3 and int(dut.irq.value)
    last_time = 0
    for i in range(32):
        info, _ = await tb.read(C["REG_ELOG_INFO"])
        time_lo, _ = await tb.read(C["REG_ELOG_TIME_LO"])
        time_hi, _ = await tb.read(C["REG_ELOG_TIME_HI"])
        code, port, flow = sent[i]
        assert info == (1 << 31) | code | port << 4 | flow << 8, f"entry {i}: {info:#x}"
        time = time_lo | time_hi << 32
        assert 1_000_000 + 10 * i <= time <= 1_000_000 + 10 * i + 10 and time >= last_time
        last_time = time
        await tb.write(C["REG_ELOG_POP"], 0)
    assert (await tb.read(C["REG_ELOG_STATUS"]))[0] == 0
    assert (await tb.read(C["REG_ELOG_INFO"]))[0] == 0

    # A late launch after the log drained
    dut.tx_late_pulse.value = 1 << 9
    await RisingEdge(dut.clk)
    dut.tx_late_pulse.value = 0
    await ClockCycles(dut.clk, 4)
    info, _ = await tb.read(C["REG_ELOG_INFO"])
    assert info == (1 << 31) | C["EEV_LATE_LAUNCH"] | 9 << 4, hex(info)

    await tb.write(C["REG_IRQ_STATUS"], 3)
    await ClockCycles(dut.clk, 2)
    assert (await tb.read(C["REG_IRQ_STATUS"]))[0] & 3 == 0 and not int(dut.irq.value)
    await tb.write(C["REG_ELOG_OVERFLOW"], 0)
    assert (await tb.read(C["REG_ELOG_OVERFLOW"]))[0] == 0


async def timed_read(dut, addr):
    """Read with the AXI4-Lite pins driven directly; returns data, response and the
    cycles from the address to the response."""
    await RisingEdge(dut.clk)
    dut.s_axil_araddr.value = addr
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        cycles += 1
        await ReadOnly()
        if int(dut.s_axil_arready.value):
            await RisingEdge(dut.clk)
            dut.s_axil_arvalid.value = 0
            cycles += 1
            await ReadOnly()
            break
    while not int(dut.s_axil_rvalid.value):
        await RisingEdge(dut.clk)
        cycles += 1
        await ReadOnly()
    result = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value), cycles
    await RisingEdge(dut.clk)
    return result


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_sync_registers(dut):
    """0x800 to 0x8FF reach the synchronization unit with the timing of the other
    registers, and its errors answer SLVERR."""
    tb = Tb(dut)
    await tb.start()
    base = C["REG_SYNC_CTRL"]
    regs = sync_registers()
    for name, off, mask, access, reset in regs:
        value, resp = await tb.read(base + off)
        assert resp == AxiResp.OKAY and value == reset, f"{name}: {value:#x} {resp}"
    shadow = {off: reset for _, off, _, _, reset in regs}
    for name, off, mask, access, _ in regs:
        value = random.getrandbits(32)
        nbytes, offset = random.choice([(4, 0), (1, 1), (2, 2), (2, 0)])
        before = len(tb.sync.writes)
        assert await tb.write(base + off, value, nbytes, offset) == AxiResp.OKAY, name
        assert len(tb.sync.writes) == before + 1, f"{name}: one write pulse expected"
        addr, data, strb = tb.sync.writes[-1]
        lanes_strb = sum(1 << (offset + k) for k in range(nbytes))
        assert addr == off and strb == lanes_strb, (name, addr, strb)
        lanes = sum(0xFF << (8 * (offset + k)) for k in range(nbytes))
        assert data & lanes == value & lanes, name
        if access == "RW":
            shadow[off] = (shadow[off] & ~lanes | value & lanes) & mask
        got, resp = await tb.read(base + off)
        assert resp == AxiResp.OKAY and got == shadow[off], f"{name}: {got:#x} {shadow[off]:#x}"

    # Offsets the unit does not know answer SLVERR both ways and read zero
    for off in (0x34, 0x3C, 0x90, 0xFC):
        before = len(tb.sync.writes)
        assert await tb.write(base + off, 0x1234) == AxiResp.SLVERR, hex(off)
        assert len(tb.sync.writes) == before + 1
        value, resp = await tb.read(base + off)
        assert resp == AxiResp.SLVERR, hex(off)
    # Neighbours outside the block are not forwarded
    before = len(tb.sync.reads), len(tb.sync.writes)
    assert (await tb.read(0x0900))[1] == AxiResp.SLVERR
    assert await tb.write(0x07FC, 1) == AxiResp.SLVERR
    assert (len(tb.sync.reads), len(tb.sync.writes)) == before

    # Same response time as a local register, and one read pulse per read
    _, _, local_cycles = await timed_read(dut, C["REG_PORT_EN"])
    reads = len(tb.sync.reads)
    data, resp, sync_cycles = await timed_read(dut, base + 0x04)
    assert sync_cycles == local_cycles, (sync_cycles, local_cycles)
    assert resp == 0 and data == shadow[0x04]
    assert len(tb.sync.reads) == reads + 1
    _, resp, _ = await timed_read(dut, base + 0x90)
    assert resp == 2


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_sync_events_and_irq(dut):
    """Synchronization counters count by index range, out-of-range events are lost,
    IRQ bits 4 and 5 follow their pulses, and a refused step is logged."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    model = CounterModel()
    expect_lost = 0
    events = []
    for code, indexes in SYNC_INDEXES.items():
        for index in range(-1, 20):
            events.append((code, index))
    random.shuffle(events)
    for code, index in events:
        if index < 0:
            continue
        stream = SYNC0 if code in (C["CEV_SYNC_REJECT"], C["CEV_SYNC_ACCEPT"]) else SYNC1
        for _ in range(random.randrange(1, 4)):
            dut.counter_event_valid.value = 1 << stream
            dut.counter_event_data.value = cev(code, index, 7) << (CEV_W * stream)
            if index in indexes_of(code):
                model.event(code, index, 0, False)
            else:
                expect_lost += 1
            await RisingEdge(dut.clk)
    for p in range(10):
        for _ in range(p % 3 + 1):
            dut.counter_event_valid.value = 0
            dut.rx_drop_pulse.value = 1 << p
            model.event(C["CEV_RX_DROP"], p, 0, True)
            await RisingEdge(dut.clk)
            dut.rx_drop_pulse.value = 0
            await ClockCycles(dut.clk, 3)
    dut.counter_event_valid.value = 0
    await ClockCycles(dut.clk, 10)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == expect_lost
    drop = C["CEV_RX_DROP"]
    for code, indexes in list(SYNC_INDEXES.items()) + [(drop, INDEX_RANGES[drop])]:
        for index in indexes:
            n = counter_number(code, index)
            got = await tb.counter(n)
            assert got[0] == model.expect(n)[0], f"code {code} index {index}: {got}"

    # Interrupt bits 4 and 5
    await tb.write(C["REG_IRQ_STATUS"], 0x3F)
    await tb.write(C["REG_IRQ_ENABLE"], 1 << C["IRQ_SYNC_STATE_BIT"])
    assert (await tb.read(C["REG_IRQ_ENABLE"]))[0] == 1 << C["IRQ_SYNC_STATE_BIT"]
    dut.sync_state_pulse.value = 1
    await RisingEdge(dut.clk)
    dut.sync_state_pulse.value = 0
    await ClockCycles(dut.clk, 3)
    assert (await tb.read(C["REG_IRQ_STATUS"]))[0] == 1 << C["IRQ_SYNC_STATE_BIT"]
    assert int(dut.irq.value)
    await tb.write(C["REG_IRQ_STATUS"], 1 << C["IRQ_SYNC_STATE_BIT"])
    await ClockCycles(dut.clk, 2)
    assert not int(dut.irq.value)

    await tb.write(C["REG_IRQ_ENABLE"], 1 << C["IRQ_CORR_REFUSED_BIT"])
    entries = (await tb.read(C["REG_ELOG_STATUS"]))[0]
    for source in (1, 0):
        dut.tb_corr_refused_valid.value = 1
        dut.tb_corr_refused_source.value = source
        await RisingEdge(dut.clk)
        dut.tb_corr_refused_valid.value = 0
        await ClockCycles(dut.clk, 2)
    await ClockCycles(dut.clk, 3)
    assert (await tb.read(C["REG_IRQ_STATUS"]))[0] & (1 << C["IRQ_CORR_REFUSED_BIT"])
    assert int(dut.irq.value)
    assert (await tb.read(C["REG_ELOG_STATUS"]))[0] == entries + 2
    for _ in range(entries):
        await tb.write(C["REG_ELOG_POP"], 0)
    for source in (1, 0):
        info, _ = await tb.read(C["REG_ELOG_INFO"])
        assert info == (1 << 31) | C["EEV_CORR_REFUSED"] | source << 4, hex(info)
        await tb.write(C["REG_ELOG_POP"], 0)

    # Error stream 2 is the synchronization unit
    dut.error_event_valid.value = 1 << 2
    dut.error_event_data.value = (C["EEV_PCF_REJECT"] | 3 << 4 | (5 | 16 << 4) << 8) << (EEV_W * 2)
    await RisingEdge(dut.clk)
    dut.error_event_valid.value = 0
    await ClockCycles(dut.clk, 4)
    info, _ = await tb.read(C["REG_ELOG_INFO"])
    assert info == (1 << 31) | C["EEV_PCF_REJECT"] | 3 << 4 | (5 | 16 << 4) << 8, hex(info)

    # Synchronization table target goes to its own owner
    result, _, _ = await tb.table(C["TBL_SYNC"], C["TBL_OP_WRITE"], 4, 0xABCDEF)
    assert result == C["TBL_OK"]
    result, rdata, _ = await tb.table(C["TBL_SYNC"], C["TBL_OP_READ"], 4)
    assert result == C["TBL_OK"] and rdata == 0xABCDEF
    assert tb.owner_requests[-1][0] == C["TBL_SYNC"]


def indexes_of(code):
    return SYNC_INDEXES[code]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_abort_held_during_clear(dut):
    """Transmit aborts before the counter clear has ended are held, one per port, and
    counted after it; other pulses in that time are not counted."""
    tb = Tb(dut)
    await tb.start()
    await ClockCycles(dut.clk, 20)
    for port, times in ((3, 2), (5, 1), (9, 3)):
        for _ in range(times):
            dut.tx_abort_pulse.value = 1 << port
            dut.tx_late_pulse.value = 1 << port
            dut.rx_drop_pulse.value = 1 << port
            await RisingEdge(dut.clk)
            dut.tx_abort_pulse.value = 0
            dut.tx_late_pulse.value = 0
            dut.rx_drop_pulse.value = 0
            await ClockCycles(dut.clk, 30)
    assert not int(dut.sys_ready.value), "the test must run during the counter clear"
    await tb.wait_ready()
    await ClockCycles(dut.clk, 50)
    for port in range(10):
        expected = 1 if port in (3, 5, 9) else 0
        assert (await tb.counter(counter_number(C["CEV_TX_ABORT"], port)))[0] == expected, port
        assert (await tb.counter(counter_number(C["CEV_TX_LATE"], port)))[0] == 0, port
        assert (await tb.counter(counter_number(C["CEV_RX_DROP"], port)))[0] == 0, port
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0


async def drive_worst_case(tb, model, cycles):
    """Every stream reports one counter in every cycle it can at line rate: the port
    streams every 8 cycles, all in the same cycle; the lookup, commit and
    synchronization streams in every cycle; the 10G ports' pulses every 24 cycles
    and the 1G ports' every 242 cycles (one minimum frame)."""
    dut = tb.dut
    hot_flow, hot_class, hot_queue, hot_port, hot_slot = 5, 2, 5, 3, 3
    for cycle in range(cycles):
        valid = 0
        data = 0
        if cycle % 8 == 0:
            for s in range(11):
                if cycle % 16 == 0:
                    code, index = C["CEV_FLOW_MAXLEN"], hot_flow
                else:
                    code, index = C["CEV_RX_NOCELL"], hot_class
                value = random.randrange(60, 1533)
                valid |= 1 << s
                data |= cev(code, index, value) << (CEV_W * s)
                model.event(code, index, value, code != C["CEV_FLOW_MAXLEN"])
                e = EGRESS_FIRST + s
                code = C["CEV_TX_ABORT"] if s == hot_port else C["CEV_TX_OK"]
                value = random.randrange(60, 1533)
                valid |= 1 << e
                data |= cev(code, s, value) << (CEV_W * e)
                model.event(code, s, value, True)
        streams = ((LOOKUP, C["CEV_FLOW_WINDOW"], hot_flow),
                   (COMMIT0, C["CEV_FLOW_MAXLEN"], hot_flow),
                   (COMMIT1, C["CEV_FLOW_OVERDUE"] if cycle % 2 else C["CEV_QUEUE_FULL"],
                    hot_flow if cycle % 2 else hot_queue),
                   (SYNC0, C["CEV_SYNC_ACCEPT"], hot_slot),
                   (SYNC1, C["CEV_SYNC_WINDOW"], hot_slot))
        for s, code, index in streams:
            value = random.getrandbits(16)
            valid |= 1 << s
            data |= cev(code, index, value) << (CEV_W * s)
            model.event(code, index, value, False)
        pulses = 0
        for p in range(10):
            if cycle % (24 if p >= 8 else 242) == 0:
                pulses |= 1 << p
        for code in ("TX_LATE", "TX_ABORT", "RX_DROP"):
            for p in range(10):
                if pulses >> p & 1:
                    model.event(C["CEV_" + code], p, 0, True)
        dut.counter_event_valid.value = valid
        dut.counter_event_data.value = data
        dut.tx_late_pulse.value = pulses
        dut.tx_abort_pulse.value = pulses
        dut.rx_drop_pulse.value = pulses
        await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    dut.tx_late_pulse.value = 0
    dut.tx_abort_pulse.value = 0
    dut.rx_drop_pulse.value = 0


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_counters_worst_case(dut):
    """No event is lost when every stream reports the same counter at its full rate,
    every count is exact, and a read under that load ends within the read bound."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    model = CounterModel()
    driver = cocotb.start_soon(drive_worst_case(tb, model, 4000))
    hot = [counter_number(C["CEV_FLOW_MAXLEN"], 5), counter_number(C["CEV_TX_ABORT"], 3),
           counter_number(C["CEV_FLOW_WINDOW"], 5), counter_number(C["CEV_SYNC_WINDOW"], 3),
           counter_number(C["CEV_RX_NOCELL"], 2), counter_number(C["CEV_QUEUE_FULL"], 5)]
    reads = 0
    while not driver.done():
        n = hot[reads % len(hot)]
        before = model.count.get(n, 0)
        await tb.write(C["REG_TBL_ADDR"], n)
        cmd = C["TBL_COUNTER"] | (C["TBL_OP_READ"] << C["TBL_CMD_OP_LSB"]) | (1 << C["TBL_CMD_GO_BIT"])
        assert await tb.write(C["REG_TBL_CMD"], cmd) == AxiResp.OKAY
        await ClockCycles(dut.clk, READ_BOUND)
        status, _ = await tb.read(C["REG_TBL_STATUS"])
        assert status & 1 == 0 and status & 2, f"read of {n:#x} still busy after {READ_BOUND} cycles"
        count, _ = await tb.read(C["REG_TBL_DATA_BASE"])
        high, _ = await tb.read(C["REG_TBL_DATA_BASE"] + 4)
        count |= (high & 0xFFFF) << 32
        after = model.count.get(n, 0)
        assert before <= count <= after, f"read of {n:#x}: {count} outside [{before}, {after}]"
        reads += 1
    assert reads > 20, reads
    await ClockCycles(dut.clk, 40)

    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0, "events lost"
    assert (await tb.read(C["REG_IRQ_STATUS"]))[0] & (1 << C["IRQ_CNT_LOST_BIT"]) == 0
    for n in sorted(model.count):
        got = await tb.counter(n)
        assert got == model.expect(n), f"counter {n:#x}: {got}, expected {model.expect(n)}"


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_pulse_overrun_and_stream_write(dut):
    """Pulses faster than the pulse lane serves them overflow the pending
    counts: every pulse is either counted or adds one to CNT_LOST. A counter
    write to a stream bank waits while its stream reports in every cycle,
    and no event of the stream is lost meanwhile."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0

    # ten late launches a cycle for 40 cycles, against one served a cycle
    dut.tx_late_pulse.value = (1 << 10) - 1
    await ClockCycles(dut.clk, 40)
    dut.tx_late_pulse.value = 0
    await ClockCycles(dut.clk, 60)
    lost, _ = await tb.read(C["REG_CNT_LOST"])
    counted = 0
    for p in range(10):
        count, _ = await tb.counter(counter_number(C["CEV_TX_LATE"], p))
        counted += count
    assert lost > 0, "no pulse lost at ten pulses a cycle"
    assert counted + lost == 400, f"{counted} counted and {lost} lost of 400 pulses"
    await tb.write(C["REG_CNT_LOST"], 0)

    # commit stream 0 reports FLOW_ACCEPT in every cycle while flow 3 is written
    busy_cycles = 400
    sent = {}

    async def commit_stream():
        for cycle in range(busy_cycles):
            flow = cycle % 5
            sent[flow] = sent.get(flow, 0) + 1
            dut.counter_event_valid.value = 1 << COMMIT0
            dut.counter_event_data.value = cev(C["CEV_FLOW_ACCEPT"], flow, 0) << (CEV_W * COMMIT0)
            await RisingEdge(dut.clk)
        dut.counter_event_valid.value = 0

    stream = cocotb.start_soon(commit_stream())
    await ClockCycles(dut.clk, 20)
    n = counter_number(C["CEV_FLOW_ACCEPT"], 3)
    result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, 7)
    assert stream.done(), "the write ended while its stream reported in every cycle"
    assert result == C["TBL_OK"]
    await ClockCycles(dut.clk, 10)
    assert (await tb.counter(n))[0] == 7
    for flow in (0, 1, 2, 4):
        count, _ = await tb.counter(counter_number(C["CEV_FLOW_ACCEPT"], flow))
        assert count == sent[flow], f"flow {flow}: {count} of {sent[flow]} events counted"
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_lost_counts_saturate_and_readback(dut):
    """CNT_LOST and ELOG_OVERFLOW saturate at 2^32 - 1. Both counts are
    deposited just below the limit, because 2^32 losses do not fit in a
    simulation. TBL_CMD reads back TARGET, OP and GO while busy, ELOG_POP
    reads zero, and writes to HOST_CTRL and SC_CTRL without byte lane 0
    change nothing."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()

    # CNT_LOST: codes that the lookup stream does not report
    await FallingEdge(dut.clk)
    dut.cnt_lost.value = 0xFFFF_FFFE
    await RisingEdge(dut.clk)
    for _ in range(3):
        dut.counter_event_valid.value = 1 << LOOKUP
        dut.counter_event_data.value = cev(C["CEV_FLOW_ACCEPT"], 1, 0) << (CEV_W * LOOKUP)
        await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    await ClockCycles(dut.clk, 4)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0xFFFF_FFFF
    await tb.write(C["REG_CNT_LOST"], 0)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0

    # ELOG_OVERFLOW: a full log of 32 entries, then three more
    for i in range(35):
        if i == 32:
            await FallingEdge(dut.clk)
            dut.u_error_log.overflow_count.value = 0xFFFF_FFFE
            await RisingEdge(dut.clk)
        dut.error_event_valid.value = 1
        dut.error_event_data.value = C["EEV_LATE_LAUNCH"] | (i % 10) << 4
        await RisingEdge(dut.clk)
        dut.error_event_valid.value = 0
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 4)
    assert (await tb.read(C["REG_ELOG_STATUS"]))[0] == 32
    assert (await tb.read(C["REG_ELOG_OVERFLOW"]))[0] == 0xFFFF_FFFF
    assert (await tb.read(C["REG_ELOG_POP"])) == (0, AxiResp.OKAY)
    await tb.write(C["REG_ELOG_OVERFLOW"], 0)
    assert (await tb.read(C["REG_ELOG_OVERFLOW"]))[0] == 0

    # TBL_CMD while a silent owner keeps the command busy, then after its answer
    tb.owner_silent.add(C["TBL_SEQ"])
    cmd = C["TBL_SEQ"] | (C["TBL_OP_READ"] << C["TBL_CMD_OP_LSB"])
    assert await tb.write(C["REG_TBL_CMD"], cmd | 1 << C["TBL_CMD_GO_BIT"]) == AxiResp.OKAY
    assert (await tb.read(C["REG_TBL_CMD"]))[0] == cmd | 1 << C["TBL_CMD_GO_BIT"]
    dut.table_fwd_status.value = C["TBL_OK"]
    dut.table_fwd_done.value = 1
    await RisingEdge(dut.clk)
    dut.table_fwd_done.value = 0
    await ClockCycles(dut.clk, 2)
    assert (await tb.read(C["REG_TBL_CMD"]))[0] == cmd

    # byte lane 0 holds the only bit of HOST_CTRL and of SC_CTRL
    for reg, port in (("REG_HOST_CTRL", dut.cfg_pcf_to_host), ("REG_SC_CTRL", dut.cfg_sc_tt_en)):
        assert await tb.write(C[reg], 0xFFFF_FFFE, nbytes=3, offset=1) == AxiResp.OKAY
        assert (await tb.read(C[reg]))[0] == 0 and int(port.value) == 0, reg
        assert await tb.write(C[reg], 1) == AxiResp.OKAY
        assert await tb.write(C[reg], 0xFFFF_FF00, nbytes=3, offset=1) == AxiResp.OKAY
        assert (await tb.read(C[reg]))[0] == 1 and int(port.value) == 1, reg


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_commit_stage_losses(dut):
    """Refused copies that the commit stage could not hold arrive as a count
    on fwd_counter_event_lost, up to 11 in a cycle. Each count adds to CNT_LOST, also
    in the cycle the engine loses an event of its own, and sets the
    interrupt bit."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    await tb.write(C["REG_IRQ_ENABLE"], 1 << C["IRQ_CNT_LOST_BIT"])
    assert not int(dut.irq.value)

    # Counts alone
    sent = 0
    for count in (1, 11, 0, 5):
        await FallingEdge(dut.clk)
        dut.fwd_counter_event_lost.value = count
        sent += count
    await FallingEdge(dut.clk)
    dut.fwd_counter_event_lost.value = 0
    await ClockCycles(dut.clk, 4)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == sent
    assert (await tb.read(C["REG_IRQ_STATUS"]))[0] & (1 << C["IRQ_CNT_LOST_BIT"])
    assert int(dut.irq.value)
    await tb.write(C["REG_IRQ_STATUS"], 1 << C["IRQ_CNT_LOST_BIT"])
    await tb.write(C["REG_CNT_LOST"], 0)

    # Together with an event the engine loses (a code the lookup stream does
    # not report)
    await FallingEdge(dut.clk)
    dut.fwd_counter_event_lost.value = 7
    dut.counter_event_valid.value = 1 << LOOKUP
    dut.counter_event_data.value = cev(C["CEV_FLOW_ACCEPT"], 1, 0) << (CEV_W * LOOKUP)
    await FallingEdge(dut.clk)
    dut.fwd_counter_event_lost.value = 0
    dut.counter_event_valid.value = 0
    await ClockCycles(dut.clk, 4)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 8
    assert (await tb.read(C["REG_IRQ_STATUS"]))[0] & (1 << C["IRQ_CNT_LOST_BIT"])
    assert int(dut.irq.value)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_rx_drop_from_ingress(dut):
    """RX_DROP of a port counts the ingress stream's RX_DROP events (a
    frame too old for its arrival cycle) as well as the port's drop pulses,
    also when both come in the same cycle and every ingress stream reports
    at line rate. None of them is lost. The host port has RX_DROP[10],
    which only its ingress stream counts."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    model = CounterModel()
    drop_ports = INDEX_RANGES[C["CEV_RX_DROP"]]

    # One event a port, alone
    await send_events(dut, [(p, C["CEV_RX_DROP"], p, 1) for p in drop_ports])
    lost, _ = await tb.read(C["REG_CNT_LOST"])
    reads = []
    expected = []
    for p in drop_ports:
        n = counter_number(C["CEV_RX_DROP"], p)
        model.event(C["CEV_RX_DROP"], p, 1, True)
        result, rdata, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_READ"], n)
        reads.append((result, rdata & ((1 << 48) - 1)))
        expected.append((C["TBL_OK"], model.expect(n)[0]))
    assert (lost, reads) == (0, expected), \
        f"CNT_LOST {lost}, RX_DROP of ports 0 to 10 as (status, count) {reads}"

    # Every ingress stream every 8 cycles in the same cycle, with RX_DROP on
    # every other turn and RX_NOCELL or another receive code between, and
    # each network port's drop pulse at its minimum frame time, in a cycle
    # of its own ingress event
    for cycle in range(2400):
        valid = data = pulses = 0
        if cycle % 8 == 0:
            turn = cycle // 8
            for s in range(11):
                if turn % 2 == 0:
                    code, index, value = C["CEV_RX_DROP"], s, 1
                elif turn % 4 == 1:
                    code, index, value = C["CEV_RX_NOCELL"], (s + turn) % 4, 64 + s
                else:
                    code, index, value = random.choice(RX_CODES), s, random.randrange(60, 1533)
                valid |= 1 << s
                data |= cev(code, index, value) << (CEV_W * s)
                model.event(code, index, value, True)
            for p in range(10):
                if cycle % (24 if p >= 8 else 248) == 0:
                    pulses |= 1 << p
                    model.event(C["CEV_RX_DROP"], p, 0, True)
        dut.counter_event_valid.value = valid
        dut.counter_event_data.value = data
        dut.rx_drop_pulse.value = pulses
        await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    dut.rx_drop_pulse.value = 0
    await ClockCycles(dut.clk, 40)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0, "events lost at line rate"
    numbers = set(model.count)
    numbers.update(counter_number(C["CEV_RX_NOCELL"], c) for c in range(4))
    for n in sorted(numbers):
        count, total = await tb.counter(n)
        exp_count, exp_sum = model.expect(n)
        assert count == exp_count, f"counter {n:#x}: count {count}, expected {exp_count}"
        if n // C["CNT_CODE_STRIDE"] != C["CEV_RX_DROP"]:
            assert total == exp_sum, f"counter {n:#x}: sum {total}, expected {exp_sum}"

    # A written RX_DROP wraps at 48 bits with an event and a pulse on top
    n = counter_number(C["CEV_RX_DROP"], 4)
    await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word((1 << 48) - 1))
    model.write(n, (1 << 48) - 1)
    dut.counter_event_valid.value = 1 << 4
    dut.counter_event_data.value = cev(C["CEV_RX_DROP"], 4, 1) << (CEV_W * 4)
    dut.rx_drop_pulse.value = 1 << 4
    model.event(C["CEV_RX_DROP"], 4, 1, True)
    model.event(C["CEV_RX_DROP"], 4, 0, True)
    await RisingEdge(dut.clk)
    dut.counter_event_valid.value = 0
    dut.rx_drop_pulse.value = 0
    await ClockCycles(dut.clk, 40)
    assert (await tb.counter(n))[0] == model.expect(n)[0]
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0

    # RX_DROP[10] reads back what was written, wraps with a host event on
    # top, and its words touch no neighbour in the receive lanes
    host = counter_number(C["CEV_RX_DROP"], 10)
    for value in (0x9876_5432_10FE, (1 << 48) - 1):
        result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], host, counter_word(value))
        assert result == C["TBL_OK"], f"RX_DROP[10] write gave {result}"
        model.write(host, value)
        count = (await tb.counter(host))[0]
        assert count == model.expect(host)[0], f"RX_DROP[10] read {count:#x} after writing {value:#x}"
    await send_events(dut, [(10, C["CEV_RX_DROP"], 10, 1), (10, C["CEV_RX_DROP"], 10, 1)])
    model.event(C["CEV_RX_DROP"], 10, 1, True)
    model.event(C["CEV_RX_DROP"], 10, 1, True)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0, "host RX_DROP event lost"
    neighbours = [counter_number(C["CEV_RX_DROP"], p) for p in drop_ports]
    neighbours += [counter_number(C["CEV_RX_NOCELL"], c) for c in range(4)]
    neighbours += [counter_number(code, 10) for code in RX_CODES]
    for n in neighbours:
        count = (await tb.counter(n))[0]
        expected = model.expect(n)[0]
        assert count == expected, f"counter {n:#x}: count {count}, expected {expected}"


COUNT_W = C["CNT_COUNT_W"]
FLOW_COUNT_W = C["CNT_FLOW_COUNT_W"]
SUM_LSB = C["CNT_RDATA_SUM_LSB"]


def counter_word(count, total=0):
    return count | total << SUM_LSB


async def send_events(dut, events):
    """events: (stream, code, index, value), one at a time and 8 cycles apart,
    so that no port FIFO can fill"""
    for stream, code, index, value in events:
        dut.counter_event_valid.value = 1 << stream
        dut.counter_event_data.value = cev(code, index, value) << (CEV_W * stream)
        await RisingEdge(dut.clk)
        dut.counter_event_valid.value = 0
        await ClockCycles(dut.clk, 7)
    await ClockCycles(dut.clk, 10)


async def send_pulses(dut, name, port, times):
    for _ in range(times):
        getattr(dut, name).value = 1 << port
        await RisingEdge(dut.clk)
        getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 30)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_counter_unsupported_operations(dut):
    """Target COUNTER supports READ and WRITE only. Every other operation
    ends with TBL_ERROR, leaves the counter and TBL_DATA as they were and
    puts nothing on the table bus."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    n = counter_number(C["CEV_RX_ABORT"], 3)
    result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(5, 77))
    assert result == C["TBL_OK"]
    assert await tb.counter(n) == (5, 77)
    bus_requests = len(tb.owner_requests)

    # The command is busy for the one cycle after the edge that takes GO
    busy_cycles = []

    async def count_busy():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            busy_cycles[-1] += int(dut.table_busy.value)

    watcher = cocotb.start_soon(count_busy())
    for op in range(2, 8):
        staged = counter_word(1000 + op, 2000 + op)
        busy_cycles.append(0)
        result, rdata, status = await tb.table(C["TBL_COUNTER"], op, n, staged)
        assert busy_cycles[-1] == 1, f"op {op} busy for {busy_cycles[-1]} cycles"
        assert result == C["TBL_ERROR"], f"op {op}: result {result}, TBL_STATUS {status:#x}"
        assert not status & (1 << C["TBL_STATUS_TIMEOUT_BIT"]), f"op {op} timed out"
        assert rdata == staged, f"op {op} changed TBL_DATA to {rdata:#x}"
        assert await tb.counter(n) == (5, 77), f"op {op} changed the counter"
    watcher.cancel()
    assert len(tb.owner_requests) == bus_requests, "a counter command reached the table bus"
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_counter_index_ranges(dut):
    """Every code has its own index range. A read or write outside it ends
    with TBL_ERROR and changes no counter, and the read loads zero into
    TBL_DATA like a number outside the counter table; an event outside it
    is not counted and adds one to CNT_LOST. The last index of every range
    is a counter."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()

    # The last index of every code reads and writes
    for code, indexes in INDEX_RANGES.items():
        n = counter_number(code, indexes[-1])
        result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(code + 1))
        assert result == C["TBL_OK"], f"code {code} index {indexes[-1]}: write gave {result}"
        assert (await tb.counter(n))[0] == code + 1, f"code {code} index {indexes[-1]}"

    # Indexes past each range, up to the next power of two and a few more
    bad = []
    for code, indexes in INDEX_RANGES.items():
        if indexes.start > 0:
            bad.append((code, indexes.start - 1))
        top = 1 << max(4, (indexes.stop - 1).bit_length())
        bad += [(code, i) for i in range(indexes.stop, min(top, 1024))]
        bad += [(code, i) for i in (511, 1023) if i >= indexes.stop and (code, i) not in bad]
    named = [(C["CEV_RX_OK"], 11), (C["CEV_TX_OK"], 15), (C["CEV_RX_DROP"], 11),
             (C["CEV_RX_NOCELL"], 4), (C["CEV_QUEUE_FULL"], 44)]
    assert all(pair in bad for pair in named)
    random.shuffle(bad)
    for code, index in named + bad[:60]:
        n = counter_number(code, index)
        staged = counter_word(0x1234_5678_9ABC, 0x0FED_CBA9_8765)
        result, rdata, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, staged)
        assert result == C["TBL_ERROR"], f"write of code {code} index {index} gave {result}"
        staged = counter_word(code, index)
        result, rdata, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_READ"], n, staged)
        assert result == C["TBL_ERROR"], f"read of code {code} index {index} gave {result}"
        assert rdata == 0, f"read of code {code} index {index} loaded TBL_DATA {rdata:#x}"

    # The writes outside the ranges changed no counter inside them
    for code, indexes in INDEX_RANGES.items():
        for index in sorted({indexes[0], indexes[-1]}):
            expected = code + 1 if index == indexes[-1] else 0
            got = await tb.counter(counter_number(code, index))
            assert got[0] == expected, f"code {code} index {index}: {got}"

    # Events outside the ranges are lost and counted
    await tb.write(C["REG_CNT_LOST"], 0)
    events = [(1, C["CEV_RX_OK"], 11, 64), (2, C["CEV_RX_NOCELL"], 4, 64),
              (3, C["CEV_RX_DISABLED"], 15, 64), (EGRESS_FIRST + 5, C["CEV_TX_OK"], 15, 64),
              (EGRESS_FIRST + 6, C["CEV_TT_MISS"], 11, 0), (LOOKUP, C["CEV_LOOKUP_MISS"], 11, 0),
              (COMMIT0, C["CEV_TT_MISS"], 12, 0), (COMMIT1, C["CEV_QUEUE_FULL"], 44, 3),
              (COMMIT1, C["CEV_QUEUE_FULL"], 63, 3)]
    await send_events(dut, events)
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == len(events)
    for code, indexes in ((C["CEV_RX_OK"], range(11)), (C["CEV_RX_NOCELL"], range(4)),
                          (C["CEV_TX_OK"], range(11)), (C["CEV_QUEUE_FULL"], range(44))):
        for index in indexes:
            expected = code + 1 if index == indexes[-1] else 0
            assert (await tb.counter(counter_number(code, index)))[0] == expected, (code, index)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_counter_wrap_across_banks(dut):
    """A counter held in several banks is their sum modulo its width: flow
    counters wrap at 2^32, port counters and byte sums at 2^48. A written
    value is the counter's value, and events that arrive later on any lane
    add to it modulo the width."""
    tb = Tb(dut)
    await tb.start()
    await tb.wait_ready()
    flow_mask = (1 << FLOW_COUNT_W) - 1
    wide_mask = (1 << COUNT_W) - 1

    # FLOW_MAXLEN written to 2^32 - 2, then three events from one stream
    streams = list(range(11)) + [COMMIT0]
    for flow, stream in enumerate(streams, start=100):
        n = counter_number(C["CEV_FLOW_MAXLEN"], flow)
        start = (1 << 32) - 2
        result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(start))
        assert result == C["TBL_OK"]
        await send_events(dut, [(stream, C["CEV_FLOW_MAXLEN"], flow, 0)] * 3)
        expected = (start + 3) & flow_mask
        got = await tb.counter(n)
        assert got == (expected, 0), f"FLOW_MAXLEN[{flow}] from stream {stream}: {got}, expected {expected}"

    # Events from every lane that holds the flow, on top of a written value
    flow = 200
    n = counter_number(C["CEV_FLOW_MAXLEN"], flow)
    start = (1 << 32) - 5
    await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(start))
    events = [(s, C["CEV_FLOW_MAXLEN"], flow, 0) for s in (0, 4, 6, 10, COMMIT0, 7, COMMIT0)]
    await send_events(dut, events)
    assert await tb.counter(n) == ((start + len(events)) & flow_mask, 0)

    # A written flow value wraps at 32 bits
    result, _, _ = await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word((1 << 32) + 9))
    assert result == C["TBL_OK"]
    assert await tb.counter(n) == (9, 0)

    # RX_NOCELL is held in both receive lanes; count and byte sum wrap at 48 bits
    n = counter_number(C["CEV_RX_NOCELL"], 2)
    count, total = (1 << 48) - 2, (1 << 48) - 100
    await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(count, total))
    events = [(s, C["CEV_RX_NOCELL"], 2, 60 + s) for s in (1, 7, 9, 3)]
    await send_events(dut, events)
    count = (count + len(events)) & wide_mask
    total = (total + sum(e[3] for e in events)) & wide_mask
    assert await tb.counter(n) == (count, total)

    # TT_MISS is held in the transmit lanes and in commit stream 0's bank
    n = counter_number(C["CEV_TT_MISS"], 4)
    count = (1 << 48) - 1
    await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(count, 0))
    await send_events(dut, [(COMMIT0, C["CEV_TT_MISS"], 4, 0), (EGRESS_FIRST + 4, C["CEV_TT_MISS"], 4, 0),
                            (COMMIT0, C["CEV_TT_MISS"], 4, 0)])
    assert (await tb.counter(n))[0] == (count + 3) & wide_mask

    # TX_LATE is held in the transmit lanes and the pulse lane
    n = counter_number(C["CEV_TX_LATE"], 4)
    count, total = (1 << 48) - 2, (1 << 48) - 50
    await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(count, total))
    await send_pulses(dut, "tx_late_pulse", 4, 2)
    await send_events(dut, [(EGRESS_FIRST + 4, C["CEV_TX_LATE"], 4, 100)])
    assert await tb.counter(n) == ((count + 3) & wide_mask, (total + 100) & wide_mask)

    # QUEUE_FULL adds the refused copies and wraps at 48 bits
    n = counter_number(C["CEV_QUEUE_FULL"], 43)
    count = (1 << 48) - 3
    await tb.table(C["TBL_COUNTER"], C["TBL_OP_WRITE"], n, counter_word(count))
    await send_events(dut, [(COMMIT1, C["CEV_QUEUE_FULL"], 43, 5)])
    assert (await tb.counter(n))[0] == (count + 5) & wide_mask
    assert (await tb.read(C["REG_CNT_LOST"]))[0] == 0
