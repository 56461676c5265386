"""Host registers, table commands, counters and the error log at the pins."""

import struct

from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from top_common import HOST, P, am, bring_up, cocotb, frames, settle, station
from als_env import AlsEnv, H

OKAY = 0
SLVERR = 2

GO = 1 << H["TBL_CMD_GO_BIT"]
IRQ_ELOG = 1 << H["IRQ_ELOG_BIT"]
IRQ_ELOG_OVF = 1 << H["IRQ_ELOG_OVF_BIT"]
IRQ_TBL_DONE = 1 << H["IRQ_TBL_DONE_BIT"]
READY_ALL = (1 << H["SYS_STATUS_READY_BIT"]) | (1 << H["SYS_STATUS_CNT_CLEAR_BIT"]) | \
    (((1 << H["SYS_STATUS_INIT_W"]) - 1) << H["SYS_STATUS_INIT_LSB"])
MIN_LEN = P["MIN_FRAME_STORED"]


class RegEnv(AlsEnv):
    """Leaves the rate at its reset value, so every register is read as
    reset left it."""

    async def set_rate(self):
        pass


def rw_registers():
    """(name, address, implemented bits, reset value) of every RW register."""
    regs = [("IRQ_ENABLE", H["REG_IRQ_ENABLE"], (1 << H["IRQ_W"]) - 1, H["RST_IRQ_ENABLE"]),
            ("PORT_EN", H["REG_PORT_EN"], 0x7FF, H["RST_PORT_EN"]),
            ("PORT_ES", H["REG_PORT_ES"], 0x7FF, H["RST_PORT_ES"]),
            ("PORT_HOLD", H["REG_PORT_HOLD"], 0x7FF, H["RST_PORT_HOLD"]),
            ("PORT_SHUFFLE", H["REG_PORT_SHUFFLE"], 0x7FF, H["RST_PORT_SHUFFLE"]),
            ("HOST_CTRL", H["REG_HOST_CTRL"], 1 << H["HOST_CTRL_PCF_TO_HOST_BIT"],
             H["RST_HOST_CTRL"]),
            ("SWITCH_MAC_LO", H["REG_SWITCH_MAC_LO"], 0xFFFFFFFF, H["RST_SWITCH_MAC_LO"]),
            ("SWITCH_MAC_HI", H["REG_SWITCH_MAC_HI"], 0xFFFF, H["RST_SWITCH_MAC_HI"]),
            ("RTAG_ETYPE", H["REG_RTAG_ETYPE"], 0xFFFF, H["RST_RTAG_ETYPE"]),
            ("PCF_ETYPE", H["REG_PCF_ETYPE"], 0xFFFF, H["RST_PCF_ETYPE"]),
            ("RSV_TT", H["REG_RSV_TT"], 0xFFF, H["RST_RSV_TT"]),
            ("RSV_PCF", H["REG_RSV_PCF"], 0xFFF, H["RST_RSV_PCF"]),
            ("POOL_RSV_PCF", H["REG_POOL_RSV_PCF"], 0xFFF, H["RST_POOL_RSV_PCF"]),
            ("POOL_RSV_RACE", H["REG_POOL_RSV_RACE"], 0xFFF, H["RST_POOL_RSV_RACE"]),
            ("TB_RATE_LO", H["REG_TB_RATE_LO"], 0xFFFFFFFF, H["RST_TB_RATE_LO"]),
            ("TB_RATE_HI", H["REG_TB_RATE_HI"], 0xFF, H["RST_TB_RATE_HI"]),
            ("ICYCLE_LEN", H["REG_ICYCLE_LEN"], 0xFFFFFFFF, H["RST_ICYCLE_LEN"]),
            ("CLUSTER_K", H["REG_CLUSTER_K"], 0x7, H["RST_CLUSTER_K"]),
            ("TB_CORR_LO", H["REG_TB_CORR_LO"], 0xFFFFFFFF, 0),
            ("TB_CORR_HI", H["REG_TB_CORR_HI"], 0xFFFFFFFF, 0),
            ("SEQ_WINDOW", H["REG_SEQ_WINDOW"], 0xFFFF, H["RST_SEQ_WINDOW"]),
            ("SEQ_RESYNC", H["REG_SEQ_RESYNC"], 0xFF, H["RST_SEQ_RESYNC"]),
            ("TBL_ADDR", H["REG_TBL_ADDR"], 0xFFFF, 0),
            ("TBL_CMD", H["REG_TBL_CMD"], 0x77, 0)]
    quota = {P["CLASS_BE"]: H["RST_QUOTA_BE"], P["CLASS_RC"]: H["RST_QUOTA_RC"],
             P["CLASS_TT"]: H["RST_QUOTA_TT"], P["CLASS_PCF"]: H["RST_QUOTA_PCF"]}
    for c in range(4):
        regs.append((f"QUOTA({c})", H["REG_QUOTA_BASE"] + 4 * c, 0xFFF, quota[c]))
    qlim = {P["QTYPE_PCF"]: H["RST_QLIM_PCF"], P["QTYPE_RACE"]: H["RST_QLIM_RACE"],
            P["QTYPE_RC"]: H["RST_QLIM_RC"], P["QTYPE_BE"]: H["RST_QLIM_BE"]}
    for q in range(P["ALL_PORTS"] * 4):
        regs.append((f"QLIM({q})", H["REG_QLIM_BASE"] + 4 * q, 0xFFF, qlim[q % 4]))
    for i in range(4):
        regs.append((f"TBL_DATA({i})", H["REG_TBL_DATA_BASE"] + 4 * i, 0xFFFFFFFF, 0))
    return regs


# Read-only registers whose value is fixed with the core idle after the clear
def ro_registers():
    regs = [("ID", H["REG_ID"], H["RST_ID"]),
            ("SYS_STATUS", H["REG_SYS_STATUS"], READY_ALL),
            ("CNT_LOST", H["REG_CNT_LOST"], 0),
            ("SC_STATUS", H["REG_SC_STATUS"], 0),
            ("FREE_CELLS", H["REG_FREE_CELLS"], P["CELLS"] - P["ALL_PORTS"]),
            ("POOL_FREE", H["REG_POOL_FREE"], P["QPOOL_ENTRIES"]),
            ("ICYCLE_NUM", H["REG_ICYCLE_NUM"], 0),
            ("TBL_STATUS", H["REG_TBL_STATUS"], 0),
            ("ELOG_STATUS", H["REG_ELOG_STATUS"], 0),
            ("ELOG_TIME_LO", H["REG_ELOG_TIME_LO"], 0),
            ("ELOG_TIME_HI", H["REG_ELOG_TIME_HI"], 0),
            ("ELOG_INFO", H["REG_ELOG_INFO"], 0),
            ("ELOG_OVERFLOW", H["REG_ELOG_OVERFLOW"], 0)]
    for c in range(4):
        regs.append((f"CLASS_CELLS({c})", H["REG_CLASS_CELLS_BASE"] + 4 * c, 0))
    return regs


# Word addresses between and after the listed registers
UNLISTED = [0x014, 0x0FC, 0x114, 0x13C, 0x16C, 0x190, 0x220, 0x2FC, 0x3B0, 0x41C,
            0x428, 0x43C, 0x508, 0x52C, 0x61C, 0x718, 0x900, 0xFFFC]


async def rd(env, addr):
    resp = await env.axil.read(addr, 4)
    return struct.unpack("<I", resp.data)[0], int(resp.resp)


async def wr(env, addr, value):
    resp = await env.axil.write(addr, struct.pack("<I", value & 0xFFFFFFFF))
    return int(resp.resp)


async def wr_bytes(env, addr, data):
    resp = await env.axil.write(addr, bytes(data))
    return int(resp.resp)


def flood_ok(port, written, seen):
    # The lookup ignores bit p, and the map leaves open whether it is stored
    return seen in (written & 0x7FF, written & 0x7FF & ~(1 << port))


@cocotb.test()
async def register_reset_values_and_access(dut):
    env = RegEnv(dut, seed=71)
    await env.start(budget_cycles=14_000)
    chk = env.check

    # reset values, read before any write
    for name, addr, mask, reset in rw_registers():
        value, resp = await rd(env, addr)
        chk(resp == OKAY and value == reset,
            f"{name} at {addr:#05x}: reset read {value:#x} resp {resp}, expected {reset:#x}")
    for p in range(P["ALL_PORTS"]):
        addr = H["REG_FLOOD_MASK_BASE"] + 4 * p
        want = H["RST_FLOOD_NET"] & ~(1 << p)
        value, resp = await rd(env, addr)
        chk(resp == OKAY and value == want,
            f"FLOOD_MASK({p}): reset read {value:#x} resp {resp}, expected {want:#x}")
    for name, addr, want in ro_registers():
        value, resp = await rd(env, addr)
        chk(resp == OKAY and value == want,
            f"{name} at {addr:#05x}: read {value:#x} resp {resp}, expected {want:#x} idle")
    for name, addr in (("IRQ_STATUS", H["REG_IRQ_STATUS"]), ("SC_CTRL", H["REG_SC_CTRL"]),
                       ("TB_CORR_CTRL", H["REG_TB_CORR_CTRL"]),
                       ("ELOG_POP", H["REG_ELOG_POP"])):
        value, resp = await rd(env, addr)
        chk(resp == OKAY and value == 0, f"{name}: reset read {value:#x} resp {resp}")
    lo, _ = await rd(env, H["REG_CLUSTER_NS_LO"])
    hi, _ = await rd(env, H["REG_CLUSTER_NS_HI"])
    lo2, _ = await rd(env, H["REG_CLUSTER_NS_LO"])
    chk(hi == 0 and 0 < lo < lo2 < 100_000,
        f"cluster time at the reset rate: {hi:#x}_{lo:#x} then {lo2:#x}")
    chk(int(dut.irq.value) == 0, "irq high after reset")

    # read and write access of every RW register, then back to the reset value
    for name, addr, mask, reset in rw_registers():
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A):
            if name == "TBL_CMD":
                # GO would start a command for an unknown target
                pattern &= ~GO
            resp = await wr(env, addr, pattern)
            value, rresp = await rd(env, addr)
            chk(resp == OKAY and rresp == OKAY and value == pattern & mask,
                f"{name}: wrote {pattern:#x} (resp {resp}), read {value:#x}, "
                f"expected {pattern & mask:#x}")
        await wr(env, addr, reset)
        value, _ = await rd(env, addr)
        chk(value == reset, f"{name}: restored {reset:#x}, read {value:#x}")
    kept = []
    for p in range(P["ALL_PORTS"]):
        addr = H["REG_FLOOD_MASK_BASE"] + 4 * p
        for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0xA5A5A5A5):
            resp = await wr(env, addr, pattern)
            value, _ = await rd(env, addr)
            chk(resp == OKAY and flood_ok(p, pattern, value),
                f"FLOOD_MASK({p}): wrote {pattern:#x}, read {value:#x}")
            if pattern == 0xFFFFFFFF:
                kept.append(value)
        await wr(env, addr, H["RST_FLOOD_NET"] & ~(1 << p))
    env.log.info("FLOOD_MASK(p) after writing ones: %s", [hex(v) for v in kept])

    # byte lanes: a lane with its strobe low keeps its old value
    mac_lo = H["REG_SWITCH_MAC_LO"]
    await wr(env, mac_lo, 0x11223344)
    await wr_bytes(env, mac_lo + 2, b"\xEE")
    value, _ = await rd(env, mac_lo)
    chk(value == 0x11EE3344, f"SWITCH_MAC_LO after a lane-2 write: {value:#x}, want 0x11ee3344")
    await wr_bytes(env, mac_lo, b"\x99\x88")
    value, _ = await rd(env, mac_lo)
    chk(value == 0x11EE8899, f"SWITCH_MAC_LO after a lane 0-1 write: {value:#x}")
    await wr(env, mac_lo, 0)
    icl = H["REG_ICYCLE_LEN"]
    await wr_bytes(env, icl + 3, b"\x7F")
    value, _ = await rd(env, icl)
    want = 0x7F000000 | H["RST_ICYCLE_LEN"]
    chk(value == want, f"ICYCLE_LEN after a lane-3 write: {value:#x}, want {want:#x}")
    await wr(env, icl, H["RST_ICYCLE_LEN"])
    flood0 = H["REG_FLOOD_MASK_BASE"]
    await wr_bytes(env, flood0 + 1, b"\x00")
    value, _ = await rd(env, flood0)
    want = (H["RST_FLOOD_NET"] & ~1) & 0xFF
    chk(value == want, f"FLOOD_MASK(0) after clearing lane 1: {value:#x}, want {want:#x}")
    await wr(env, flood0, H["RST_FLOOD_NET"] & ~1)

    # writes to read-only registers are ignored and answered OKAY
    for name, addr, want in ro_registers():
        resp = await wr(env, addr, 0xFFFFFFFF)
        value, _ = await rd(env, addr)
        chk(resp == OKAY and value == want,
            f"{name}: write of ones answered {resp}, then read {value:#x}, expected {want:#x}")
    for addr in (H["REG_CLUSTER_NS_LO"], H["REG_CLUSTER_NS_HI"]):
        resp = await wr(env, addr, 0)
        chk(resp == OKAY, f"write to cluster time {addr:#x} answered {resp}")
    hi, _ = await rd(env, H["REG_CLUSTER_NS_HI"])
    chk(hi == 0, f"CLUSTER_NS_HI written: {hi:#x}")

    # write-only registers read zero
    for name in ("REG_TB_CORR_CTRL", "REG_ELOG_POP"):
        resp = await wr(env, H[name], 1)
        value, _ = await rd(env, H[name])
        chk(resp == OKAY and value == 0, f"{name}: write answered {resp}, read {value:#x}")

    # unlisted addresses answer SLVERR and read zero
    for addr in UNLISTED:
        resp = await wr(env, addr, 0xFFFFFFFF)
        value, rresp = await rd(env, addr)
        chk(resp == SLVERR and rresp == SLVERR and value == 0,
            f"unlisted {addr:#06x}: write {resp}, read {value:#x} resp {rresp}, "
            f"expected SLVERR and zero")

    # TBL_DONE set by a table command, kept by zeros and cleared by a one
    key = am.HashEntry(station(0x777)).word()
    result, _ = await env.table(P["TBL_HASH"], P["TBL_OP_SEARCH"], 0, key)
    chk(result == P["TBL_NOT_FOUND"], f"search of an empty table: result {result}")
    status, _ = await rd(env, H["REG_TBL_STATUS"])
    want = (1 << H["TBL_STATUS_DONE_BIT"]) | (P["TBL_NOT_FOUND"] << H["TBL_STATUS_RESULT_LSB"])
    chk(status == want, f"TBL_STATUS after a search miss: {status:#x}, want {want:#x}")
    await wr(env, H["REG_TBL_STATUS"], 0)
    status, _ = await rd(env, H["REG_TBL_STATUS"])
    chk(status == want, f"TBL_STATUS after a write: {status:#x}, want {want:#x}")
    irq, _ = await rd(env, H["REG_IRQ_STATUS"])
    chk(irq == IRQ_TBL_DONE, f"IRQ_STATUS after a table command: {irq:#x}")
    chk(int(dut.irq.value) == 0, "irq high with IRQ_ENABLE zero")
    await wr(env, H["REG_IRQ_ENABLE"], IRQ_TBL_DONE)
    await RisingEdge(dut.clk)
    chk(int(dut.irq.value) == 1, "irq low with TBL_DONE set and enabled")
    await wr(env, H["REG_IRQ_STATUS"], 0xFFFFFFFF & ~IRQ_TBL_DONE)
    irq, _ = await rd(env, H["REG_IRQ_STATUS"])
    chk(irq == IRQ_TBL_DONE, f"IRQ_STATUS after writing zero to TBL_DONE: {irq:#x}")
    await wr(env, H["REG_IRQ_STATUS"], IRQ_TBL_DONE)
    irq, _ = await rd(env, H["REG_IRQ_STATUS"])
    chk(irq == 0, f"IRQ_STATUS after W1C: {irq:#x}")
    await RisingEdge(dut.clk)
    chk(int(dut.irq.value) == 0, "irq high after TBL_DONE was cleared")
    await wr(env, H["REG_IRQ_ENABLE"], 0)

    # TBL_CMD without GO
    await wr(env, H["REG_TBL_CMD"], 0x34)
    value, _ = await rd(env, H["REG_TBL_CMD"])
    chk(value == 0x34, f"TBL_CMD without GO: {value:#x}")

    # SWITCH reads zero and leaves a switch pending
    resp = await wr(env, H["REG_SC_CTRL"], 1 << H["SC_CTRL_SWITCH_BIT"])
    value, _ = await rd(env, H["REG_SC_CTRL"])
    status, _ = await rd(env, H["REG_SC_STATUS"])
    chk(resp == OKAY and value == 0, f"SC_CTRL after a SWITCH write: {value:#x}")
    chk(status == 1 << H["SC_STATUS_PENDING_BIT"],
        f"SC_STATUS with a switch requested 1 ms before the boundary: {status:#x}")
    env.log.info("%d RW, %d RO and %d unlisted registers read and written",
                 len(rw_registers()) + P["ALL_PORTS"], len(ro_registers()), len(UNLISTED))
    await env.check_all_counters(env.loose_slack())
    env.finish()


async def go_command(env, target, op, addr, data):
    """Stage and start one command; returns the cluster times just before the
    GO write and when DONE was read, and the result."""
    for i in range(4):
        await env.write("REG_TBL_DATA_BASE", (data >> (32 * i)) & 0xFFFFFFFF, index=i)
    await env.write("REG_TBL_ADDR", addr)
    t_go = env.cluster_ns()
    await env.write("REG_TBL_CMD", (target << H["TBL_CMD_TARGET_LSB"])
                    | (op << H["TBL_CMD_OP_LSB"]) | GO)
    for _ in range(200):
        status = await env.read("REG_TBL_STATUS")
        if (status >> H["TBL_STATUS_DONE_BIT"]) & 1 and not status & 1:
            return t_go, env.cluster_ns(), (status >> H["TBL_STATUS_RESULT_LSB"]) & 3
    raise AssertionError("table command never ended")


@cocotb.test()
async def table_write_against_lookup(dut):
    env = await bring_up(dut, seed=72, budget=14_000, flood={0: 1 << 9, 8: 1 << 9})
    dst = station(0x2F0)
    # entry states in command order, each with the ports its frames reach
    states = [{9}, {HOST}, {9, HOST}, {9}]
    commands = [(P["TBL_OP_INSERT"], am.HashEntry(dst, mask=1 << HOST)),
                (P["TBL_OP_INSERT"], am.HashEntry(dst, mask=(1 << 9) | (1 << HOST))),
                (P["TBL_OP_DELETE"], am.HashEntry(dst))]
    sent = {0: [], 8: []}
    for i in range(44):
        port = 0 if i % 11 == 0 else 8
        data = frames.build(dst, station(0x300 + port), payload=frames.filler(i, 40),
                            length=MIN_LEN)
        sent[port].append((i, data, env.send(port, data, model=False)))
    await Timer(300, "ns")
    times = []
    for n, (op, entry) in enumerate(commands):
        t_go, t_done, result = await go_command(env, P["TBL_HASH"], op, 0, entry.word())
        env.check(result == P["TBL_OK"], f"hash command {n} (op {op}): result {result}")
        times.append((t_go, t_done))
        env.log.info("command %d: GO written after %.1f ns, DONE read at %.1f ns", n,
                     t_go, t_done)
        await Timer(250, "ns")
    await env.idle_sources()
    await Timer(1_500, "ns")

    where = {}
    for port in (9, HOST):
        for s in env.seen[port]:
            where.setdefault(s.data, []).append(port)
    for port, lst in env.seen.items():
        if port not in (9, HOST):
            env.check(not lst, f"port {port}: {len(lst)} frames, expected none")
    # The request leaves once 24 bytes are in. The 150 ns after that is our
    # own allowance for the clock crossing and the arbiter, not a specified
    # figure, so frames inside it may see either entry.
    slack_ns = 150.0
    ambiguous = 0
    flooded = {0: 0, 8: 0}
    trace = {0: "", 8: ""}
    for port, lst in sent.items():
        key_ns = (8 + P["KEY_BYTES"]) * am.port_byte_ns(port)
        state = 0
        for i, data, rec in lst:
            got = where.get(data, [])
            ports = set(got)
            early = rec["t_sof"] + key_ns
            late = early + slack_ns
            lo = sum(1 for _, t_done in times if t_done <= early)
            hi = sum(1 for t_go, _ in times if t_go < late)
            ambiguous += lo != hi
            fits = [n for n in range(lo, hi + 1) if n >= state and states[n] == ports]
            env.check(len(got) == len(ports) and fits,
                      f"port {port} frame {i} (start {rec['t_sof']:.1f} ns): reached {got}, "
                      f"expected the entry of state {lo} to {hi} (from {state}): "
                      f"{[sorted(states[n]) for n in range(lo, hi + 1)]}")
            if fits:
                state = fits[0]
            trace[port] += str(state) if fits else "x"
            if ports == {9}:
                flooded[port] += 1
    env.log.info("%d frames looked up near a command; states by port %s", ambiguous, trace)

    # counters agree with the outcome of every frame
    for port in (0, 8):
        count, total = await env.read_counter(P["CEV_RX_OK"], port)
        n = len(sent[port])
        env.check((count, total) == (n, n * MIN_LEN),
                  f"RX_OK[{port}] = {count}/{total}, expected {n}/{n * MIN_LEN}")
        count, _ = await env.read_counter(P["CEV_LOOKUP_MISS"], port)
        env.check(count == flooded[port],
                  f"LOOKUP_MISS[{port}] = {count}, {flooded[port]} frames were flooded")
    count, total = await env.read_counter(P["CEV_TX_OK"], 9)
    n = len(env.seen[9])
    env.check((count, total) == (n, n * (MIN_LEN + P["FCS_BYTES"])),
              f"TX_OK[9] = {count}/{total}, {n} frames seen")
    count, total = await env.read_counter(P["CEV_TX_OK"], HOST)
    n = len(env.seen[HOST])
    env.check((count, total) == (n, n * MIN_LEN), f"TX_OK[host] = {count}/{total}, {n} seen")
    # those four were checked against the frames seen just above
    slack = env.loose_slack()
    for port in (9, HOST):
        slack[("CEV_TX_OK", port)] = (0, sum(len(lst) for lst in sent.values()))
    await env.check_all_counters(slack)
    env.finish()


@cocotb.test()
async def counters_under_minimum_frame_load(dut):
    env = await bring_up(dut, seed=73, budget=16_000)
    partner = {0: 1, 1: 0, 2: 3, 3: 2, 4: 5, 5: 4, 6: 7, 7: 6, 8: 9, 9: 8}
    for p in range(P["NET_PORTS"]):
        await env.insert_hash(am.HashEntry(station(0x200 + p), mask=1 << p))
    # 3 us of back-to-back 64-byte frames on every port, and the host
    # looping minimum frames through the switch's own address
    counts = {p: (4 if p < P["FIRST_XGMII_PORT"] else 44) for p in range(P["NET_PORTS"])}
    for i in range(44):
        for p, q in partner.items():
            if i < counts[p]:
                env.send(p, frames.build(station(0x200 + q), station(0x200 + p),
                                         payload=frames.filler(i + 16 * p, 40), length=MIN_LEN))
    for i in range(100):
        env.send(HOST, frames.build(0x020000000000, station(0x20A),
                                    payload=frames.filler(200 + i, 40), length=MIN_LEN))
    await settle(env, 4_000)
    env.scoreboard()
    env.log.info("frames seen by port %s, model %s",
                 [len(env.seen[p]) for p in range(P["ALL_PORTS"])],
                 [len(env.model.out[p]) for p in range(P["ALL_PORTS"])])
    keys = [(c, p) for p in range(P["ALL_PORTS"]) for c in ("CEV_RX_OK", "CEV_TX_OK")]
    await env.check_counters(keys)
    for p in range(P["ALL_PORTS"]):
        rx = env.model.counter("CEV_RX_OK", p)
        want = 100 if p == HOST else counts[p]
        env.check(rx == want, f"model RX_OK[{p}] = {rx}, {want} frames sent")
    lost = await env.read("REG_CNT_LOST")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(lost == 0 and not irq & (1 << H["IRQ_CNT_LOST_BIT"]),
              f"CNT_LOST {lost}, IRQ_STATUS {irq:#x} under minimum-frame load")
    await env.check_all_counters(env.loose_slack())
    env.finish()


def counter_number(code, index):
    return P[code] * H["CNT_CODE_STRIDE"] + index


# Counter numbers outside the counter table's index ranges: ports 0 to 10,
# classes 0 to 3, queues 0 to 43, the synchronization indexes, and a code
# the table does not list.
OUT_OF_RANGE = [("CEV_RX_OK", 11), ("CEV_TX_OK", 15), ("CEV_RX_DROP", 11),
                ("CEV_RX_NOCELL", 4), ("CEV_QUEUE_FULL", 44), ("CEV_TT_MISS", 11),
                ("CEV_RX_OK", 1023), ("CEV_SYNC_REJECT", 13), ("CEV_SYNC_STATE", 0),
                ("CEV_SYNC_STATE", 7), ("CEV_SYNC_CLIQUE", 2), ("CEV_SYNC_WINDOW", 17),
                ("CEV_SYNC_ACCEPT", 17)]
UNLISTED_CODE = 28
FLOW_COUNT_MASK = (1 << H["CNT_FLOW_COUNT_W"]) - 1


@cocotb.test()
async def counter_commands_out_of_range_and_flow_wrap(dut):
    """COUNTER takes READ and WRITE only, and only inside its index ranges;
    every other command ends with ERROR and changes nothing. A flow counter
    written near its top wraps at 32 bits for frames from any ingress
    port."""
    env = await bring_up(dut, seed=78, budget=40_000)
    counter, ok, error = P["TBL_COUNTER"], P["TBL_OK"], P["TBL_ERROR"]
    read, write = P["TBL_OP_READ"], P["TBL_OP_WRITE"]

    # unsupported operations on RX_ABORT[3]
    abort3 = counter_number("CEV_RX_ABORT", 3)
    value = 0x12345678
    result, _ = await env.table(counter, write, abort3, value)
    count, _ = await env.read_counter(P["CEV_RX_ABORT"], 3)
    env.check(result == ok and count == value,
              f"RX_ABORT[3] write: result {result}, read back {count:#x}")
    for op in range(2, 1 << P["TBL_OP_W"]):
        result, _ = await env.table(counter, op, abort3, 0x5A5A + op)
        count, _ = await env.read_counter(P["CEV_RX_ABORT"], 3)
        env.check(result == error and count == value,
                  f"COUNTER op {op} on RX_ABORT[3]: result {result}, count {count:#x}, "
                  f"expected ERROR and {value:#x}")
    result, _ = await env.table(counter, write, abort3, 0)
    env.check(result == ok, f"RX_ABORT[3] cleared: result {result}")

    # indexes out of range
    numbers = [(f"{code[4:]}[{index}]", counter_number(code, index))
               for code, index in OUT_OF_RANGE]
    numbers.append((f"code {UNLISTED_CODE}", UNLISTED_CODE * H["CNT_CODE_STRIDE"]))
    for i, (name, number) in enumerate(numbers):
        wrote, _ = await env.table(counter, write, number, 0x1000 + i)
        result, rdata = await env.table(counter, read, number, data=None)
        env.check(wrote == error and result == error,
                  f"COUNTER {name} ({number:#x}): write {wrote}, read {result} with "
                  f"{rdata & ((1 << 48) - 1):#x}, expected ERROR for both")

    # flow counters wrap at 32 bits
    ports = (0, 5, 6, 7, 8, 9, HOST)
    flows = {p: 300 + p for p in ports}
    top = FLOW_COUNT_MASK - 1
    for p, flow in flows.items():
        await env.insert_hash(am.HashEntry(station(0x500 + p), klass=P["CLASS_RC"],
                                           mask=1 << 1, flow=flow))
        for bank in (0, 1):
            await env.write_flow(bank, flow, am.FlowEntry(max_len=64), rc=True)
        result, _ = await env.table(counter, write, counter_number("CEV_FLOW_MAXLEN", flow), top)
        env.check(result == ok, f"FLOW_MAXLEN[{flow}] write: result {result}")
    for i in range(3):
        for p in ports:
            env.send(p, frames.build(station(0x500 + p), station(0x600 + p),
                                     payload=frames.filler(16 * p + i, 40), length=114))
    await settle(env, 6_000)
    env.scoreboard()
    for p, flow in flows.items():
        dropped = env.model.counter("CEV_FLOW_MAXLEN", flow)
        env.check(dropped == 3, f"model FLOW_MAXLEN[{flow}] = {dropped}, 3 frames sent")
        want = (top + dropped) & FLOW_COUNT_MASK
        count, _ = await env.read_counter(P["CEV_FLOW_MAXLEN"], flow, with_sum=False)
        env.check(count == want, f"FLOW_MAXLEN[{flow}] from port {p}: {count}, written "
                                 f"{top} and {dropped} frames counted, expected {want}")
        # the model takes no counter writes, so it is given the count read
        env.model.counters[(P["CEV_FLOW_MAXLEN"], flow)] = want
    await env.check_all_counters(env.loose_slack())
    env.finish()


@cocotb.test()
async def error_log_overflow_and_interrupt(dut):
    env = await bring_up(dut, seed=74, budget=14_000)
    flows = {0: 41, 8: 40}
    for port, flow in flows.items():
        dst = station(0x2A0 + port)
        await env.insert_hash(am.HashEntry(dst, klass=P["CLASS_RC"], mask=1 << HOST, flow=flow))
        # a 1 ms gap: every frame after the first is policed and logged
        for bank in (0, 1):
            await env.write_flow(bank, flow, am.FlowEntry(gap=1_000_000, burst=1), rc=True)
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == IRQ_TBL_DONE, f"IRQ_STATUS after the table writes: {irq:#x}")
    await env.write("REG_IRQ_STATUS", IRQ_TBL_DONE)

    def burst(port, count, tag):
        out = []
        for i in range(count):
            out.append(env.send(port, frames.build(station(0x2A0 + port), station(0x300 + port),
                                                   payload=frames.filler(tag + i, 40),
                                                   length=MIN_LEN)))
        return out

    # three entries from port 0, with the interrupt still disabled
    recs = burst(0, 4, 0)[1:]
    await settle(env, 3_000)
    status = await env.read("REG_ELOG_STATUS")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(status == 3 and irq == IRQ_ELOG,
              f"after 3 policed frames: ELOG_STATUS {status}, IRQ_STATUS {irq:#x}")
    env.check(int(dut.irq.value) == 0, "irq high with IRQ_ENABLE zero")
    await env.write("REG_IRQ_ENABLE", IRQ_ELOG)
    await RisingEdge(dut.clk)
    env.check(int(dut.irq.value) == 1, "irq low with ELOG set and enabled")
    await env.write("REG_IRQ_STATUS", IRQ_ELOG)
    await RisingEdge(dut.clk)
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == 0 and int(dut.irq.value) == 0,
              f"after W1C of ELOG: IRQ_STATUS {irq:#x}, irq {dut.irq.value}")
    await env.write("REG_IRQ_ENABLE", IRQ_ELOG | IRQ_ELOG_OVF)

    # 35 more from port 8 at 10G line rate: the log fills and overflows
    rise = []

    async def watch_irq():
        await RisingEdge(dut.irq)
        rise.append(env.cluster_ns())
    watcher = cocotb.start_soon(watch_irq())
    recs += burst(8, 36, 100)[1:]
    await settle(env, 3_000)
    watcher.cancel()
    env.model.run_until(env.cluster_ns())
    errors = env.model.errors
    depth = H["ELOG_DEPTH"]
    status = await env.read("REG_ELOG_STATUS")
    overflow = await env.read("REG_ELOG_OVERFLOW")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(status == depth, f"ELOG_STATUS {status}, expected {depth}")
    env.check(overflow == len(errors) - depth,
              f"ELOG_OVERFLOW {overflow}, model {len(errors) - depth} ({len(errors)} events)")
    env.check(irq == IRQ_ELOG | IRQ_ELOG_OVF and int(dut.irq.value) == 1,
              f"after the overflow: IRQ_STATUS {irq:#x}, irq {dut.irq.value}")
    env.check(rise and recs[3]["t_sof"] < rise[0] < recs[3]["t_sof"] + 1_000,
              f"irq rose at {rise} ns, first port 8 entry starts at {recs[3]['t_sof']:.1f} ns")

    # W1C, with irq following
    await env.write("REG_IRQ_STATUS", 0)
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == IRQ_ELOG | IRQ_ELOG_OVF, f"IRQ_STATUS after writing zero: {irq:#x}")
    await env.write("REG_IRQ_STATUS", IRQ_ELOG_OVF)
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == IRQ_ELOG and int(dut.irq.value) == 1,
              f"after clearing ELOG_OVF: IRQ_STATUS {irq:#x}, irq {dut.irq.value}")
    await env.write("REG_IRQ_STATUS", IRQ_ELOG)
    await RisingEdge(dut.clk)
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == 0 and int(dut.irq.value) == 0,
              f"after clearing ELOG: IRQ_STATUS {irq:#x}, irq {dut.irq.value}")

    # any write clears the overflow count
    await env.write("REG_ELOG_OVERFLOW", 0)
    overflow = await env.read("REG_ELOG_OVERFLOW")
    env.check(overflow == 0, f"ELOG_OVERFLOW after a write: {overflow}")

    # the entries, oldest first, against the model and the frames' times
    last_ns = 0
    for i in range(depth):
        status = await env.read("REG_ELOG_STATUS")
        info = await env.read("REG_ELOG_INFO")
        lo = await env.read("REG_ELOG_TIME_LO")
        hi = await env.read("REG_ELOG_TIME_HI")
        ns = (hi << 32) | lo
        got = ((info >> H["ELOG_INFO_CODE_LSB"]) & 0xF, (info >> H["ELOG_INFO_PORT_LSB"]) & 0xF,
               (info >> H["ELOG_INFO_FLOW_LSB"]) & 0x3FF)
        want = errors[i] if i < len(errors) else None
        env.check(status == depth - i and (info >> H["ELOG_INFO_VALID_BIT"]) & 1 and got == want,
                  f"log entry {i}: status {status}, info {info:#x} {got}, model {want}")
        t_sof = recs[i]["t_sof"]
        env.check(t_sof < ns < t_sof + 1_000 and ns >= last_ns,
                  f"log entry {i}: time {ns} ns, frame started at {t_sof:.1f} ns")
        last_ns = ns
        await env.write("REG_ELOG_POP", 0)
    status = await env.read("REG_ELOG_STATUS")
    info = await env.read("REG_ELOG_INFO")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(status == 0 and not (info >> H["ELOG_INFO_VALID_BIT"]) & 1 and irq == 0,
              f"emptied log: ELOG_STATUS {status}, ELOG_INFO {info:#x}, IRQ_STATUS {irq:#x}")
    await env.check_counters([("CEV_FLOW_POLICED", 40), ("CEV_FLOW_POLICED", 41),
                              ("CEV_RX_OK", 0), ("CEV_RX_OK", 8), ("CEV_TX_OK", HOST)])
    await env.check_all_counters(env.loose_slack())
    env.finish()


async def raw_access(env, read_addr, write_addr, write_data, max_cycles=12):
    """Offer one read and one write on the AXI4-Lite pins from the next
    cycle on and return the cycles of each handshake and response, with
    the response codes and read data."""
    dut = env.dut
    out = {}
    await RisingEdge(dut.clk)
    await Timer(1, "ps")
    dut.s_axil_araddr.value = read_addr
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = write_addr
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = write_data
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    drop = []
    for cycle in range(1, max_cycles + 1):
        await RisingEdge(dut.clk)
        if "ar" not in out and int(dut.s_axil_arready.value):
            out["ar"] = cycle
            drop.append(dut.s_axil_arvalid)
        if "aw" not in out and int(dut.s_axil_awready.value):
            out["aw"] = cycle
            drop.append(dut.s_axil_awvalid)
        if "w" not in out and int(dut.s_axil_wready.value):
            out["w"] = cycle
            drop.append(dut.s_axil_wvalid)
        if "r" not in out and int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            out["r"] = cycle
            out["rdata"] = int(dut.s_axil_rdata.value)
            out["rresp"] = int(dut.s_axil_rresp.value)
        if "b" not in out and int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
            out["b"] = cycle
            out["bresp"] = int(dut.s_axil_bresp.value)
        if drop:
            await Timer(1, "ps")
            for handle in drop:
                handle.value = 0
            drop = []
        if "r" in out and "b" in out:
            break
    for handle in (dut.s_axil_arvalid, dut.s_axil_awvalid, dut.s_axil_wvalid):
        handle.value = 0
    # the master's response sinks took these beats too
    env.axil.read_if.r_channel.clear()
    env.axil.write_if.b_channel.clear()
    return out


async def core_reset(env, cycles=8):
    """Core reset alone; checks that no channel is ready and no response is
    valid while it is low, and releases it between two clock edges."""
    dut = env.dut
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        busy = [n for n in ("arready", "awready", "wready", "rvalid", "bvalid")
                if int(getattr(dut, "s_axil_" + n).value)]
        env.check(not busy, f"AXI4-Lite {busy} high in core reset")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def after_release(env, label, out, control):
    """An access offered in the first cycle after a core reset is taken
    and answered one cycle later than one offered in normal operation,
    because the core leaves reset at the second clock edge after rst_n
    rises and the access is offered after the first."""
    keys = ("ar", "aw", "w", "r", "b")
    want = [control[k] + 1 if k in control else None for k in keys]
    env.check([out.get(k) for k in keys] == want,
              f"{label}: handshakes in cycles {[out.get(k) for k in keys]} (ar aw w r b), "
              f"expected {want}, one after normal operation")


def check_access(env, label, out, control, rdata, rresp, bresp):
    env.log.info("%s: %s", label, out)
    env.check("ar" in out and "aw" in out and "w" in out,
              f"{label}: access not taken within 12 cycles: {out}")
    env.check(out.get("rresp") == rresp and (rdata is None or out.get("rdata") == rdata),
              f"{label}: read answered {out.get('rresp')} with {out.get('rdata')}, "
              f"expected {rresp} with {rdata}")
    env.check(out.get("bresp") == bresp, f"{label}: write answered {out.get('bresp')}, "
                                         f"expected {bresp}")
    for a, r in (("ar", "r"), ("aw", "b")):
        if a in out and r in out:
            env.check(out[r] - out[a] == control[r] - control[a],
                      f"{label}: response {out[r] - out[a]} cycles after the address, "
                      f"{control[r] - control[a]} in normal operation")


@cocotb.test()
async def access_right_after_core_reset(dut):
    env = RegEnv(dut, seed=75)
    await env.start(budget_cycles=12_000)
    mac_lo = H["REG_SWITCH_MAC_LO"]
    seq_window = H["REG_SEQ_WINDOW"]

    # the same access in normal operation sets the response latency
    control = await raw_access(env, H["REG_ID"], mac_lo, 0x0BADF00D)
    check_access(env, "normal operation", control, control, H["RST_ID"], OKAY, OKAY)

    # first cycle after a core reset: a register read and a table command
    await core_reset(env)
    out = await raw_access(env, H["REG_ID"], H["REG_TBL_CMD"],
                           GO | (P["TBL_OP_SEARCH"] << H["TBL_CMD_OP_LSB"]))
    check_access(env, "first cycle, ID and GO", out, control, H["RST_ID"], OKAY, SLVERR)
    after_release(env, "first cycle, ID and GO", out, control)
    status = await env.read("REG_TBL_STATUS")
    env.check(status == 0, f"TBL_STATUS after a refused GO: {status:#x}")

    # again, with a register write in the first cycle
    await core_reset(env)
    out = await raw_access(env, H["REG_SYS_STATUS"], mac_lo, 0x12345678)
    check_access(env, "first cycle, SYS_STATUS and SWITCH_MAC_LO", out, control, None, OKAY,
                 OKAY)
    after_release(env, "first cycle, SYS_STATUS and SWITCH_MAC_LO", out, control)
    env.check(not out.get("rdata", 1) & (1 << H["SYS_STATUS_READY_BIT"]),
              f"SYS_STATUS {out.get('rdata')} shows READY in the first cycle after reset")
    value = await env.read("REG_SWITCH_MAC_LO")
    env.check(value == 0x12345678, f"SWITCH_MAC_LO written in the first cycle: {value:#x}")
    env.check(await env.read("REG_SWITCH_MAC_HI") == H["RST_SWITCH_MAC_HI"],
              "SWITCH_MAC_HI not at its reset value after a core reset")

    # during the table and counter clear
    sys_status = await env.read("REG_SYS_STATUS")
    env.check(not sys_status & 1, f"SYS_STATUS {sys_status:#x} ready during the clear")
    await env.write("REG_SEQ_WINDOW", 0x20)
    await env.write("REG_TBL_ADDR", 0x155)
    clear = await raw_access(env, H["REG_SEQ_WINDOW"], H["REG_TBL_CMD"],
                             GO | (P["TBL_HASH"] << H["TBL_CMD_TARGET_LSB"])
                             | (P["TBL_OP_READ"] << H["TBL_CMD_OP_LSB"]))
    check_access(env, "during the clear, SEQ_WINDOW and GO", clear, control, 0x20, OKAY, SLVERR)
    status = await env.read("REG_TBL_STATUS")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(status == 0 and irq == 0,
              f"after GO during the clear: TBL_STATUS {status:#x}, IRQ_STATUS {irq:#x}")
    sys_status = await env.read("REG_SYS_STATUS")
    env.check(not sys_status & 1, f"clear ended before the checks: SYS_STATUS {sys_status:#x}")
    t_ready = get_sim_time("ps")
    await env.wait_ready()
    env.log.info("ready %.1f us after the clear checks", (get_sim_time("ps") - t_ready) / 1e6)

    # the configuration written during the clear is kept
    sys_status = await env.read("REG_SYS_STATUS")
    env.check(sys_status == READY_ALL, f"SYS_STATUS after the clear: {sys_status:#x}")
    for name, addr, want in (("SWITCH_MAC_LO", mac_lo, 0x12345678),
                             ("SEQ_WINDOW", seq_window, 0x20),
                             ("TBL_ADDR", H["REG_TBL_ADDR"], 0x155)):
        value, _ = await rd(env, addr)
        env.check(value == want, f"{name} written during the clear: {value:#x}, want {want:#x}")
    result, rdata = await env.table(P["TBL_HASH"], P["TBL_OP_READ"], 0x155)
    env.check(result == P["TBL_OK"] and rdata == 0x155 << P["HE_LOC_LSB"],
              f"hash read after the clear: result {result}, data {rdata:#x}")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == IRQ_TBL_DONE, f"IRQ_STATUS after the first command: {irq:#x}")
    await env.check_all_counters(env.loose_slack())
    env.finish()


async def watch_write(env, addr, data, after=8):
    """One AXI4-Lite write with irq sampled at every clock edge from its
    start to `after` edges past the response. Returns the response, the
    samples and the index of the sample that took the response."""
    dut = env.dut
    samples = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            took = int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value)
            samples.append((int(dut.irq.value), took))
    task = cocotb.start_soon(watch())
    resp = await env.axil.write(addr, bytes(data))
    for _ in range(after):
        await RisingEdge(dut.clk)
    task.cancel()
    answer = next((i for i, (_, took) in enumerate(samples) if took), len(samples) - after)
    return int(resp.resp), [irq for irq, _ in samples], answer


@cocotb.test()
async def irq_status_write_one_to_clear(dut):
    env = await bring_up(dut, seed=76, budget=20_000)
    status_addr = H["REG_IRQ_STATUS"]
    irq_corr = 1 << H["IRQ_CORR_REFUSED_BIT"]
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == 0, f"IRQ_STATUS before any table command: {irq:#x}")

    # a table command sets TBL_DONE, and a refused step sets CORR_REFUSED and ELOG
    result, _ = await env.table(P["TBL_HASH"], P["TBL_OP_SEARCH"], 0,
                                am.HashEntry(station(0x777)).word())
    env.check(result == P["TBL_NOT_FOUND"], f"search of an empty table: result {result}")
    await env.enable_tt(True)
    quarter = env.cfg.icycle_len // 4
    await env.write("REG_TB_CORR_LO", (2 * quarter) << 16)
    await env.write("REG_TB_CORR_HI", 0)
    await env.write("REG_TB_CORR_CTRL", 1 << H["TB_CORR_APPLY_BIT"])
    all_three = IRQ_TBL_DONE | IRQ_ELOG | irq_corr
    for _ in range(100):
        irq = await env.read("REG_IRQ_STATUS")
        if irq & irq_corr:
            break
        await Timer(200, "ns")
    env.check(irq == all_three, f"IRQ_STATUS after a table command and a refused step of "
                                f"{2 * quarter} ns: {irq:#x}, expected {all_three:#x}")
    await env.enable_tt(False)
    info = await env.read("REG_ELOG_INFO")
    code = (info >> H["ELOG_INFO_CODE_LSB"]) & 0xF
    port = (info >> H["ELOG_INFO_PORT_LSB"]) & 0xF
    env.check(code == P["EEV_CORR_REFUSED"] and port == 0,
              f"log entry of the refused step: code {code} port {port}")

    await env.write("REG_IRQ_ENABLE", IRQ_TBL_DONE)
    await RisingEdge(dut.clk)
    env.check(int(dut.irq.value) == 1, "irq low with TBL_DONE set and enabled")

    # zeros, ones in other lanes and ones to clear bits leave TBL_DONE set
    for label, offset, data in (("zero to every bit", 0, b"\x00\x00\x00\x00"),
                                ("ones with lane 0 off", 1, b"\xff\xff\xff"),
                                ("ones to every bit but TBL_DONE", 0,
                                 struct.pack("<I", 0xFFFFFFFF & ~IRQ_TBL_DONE))):
        resp, trace, answer = await watch_write(env, status_addr + offset, data)
        irq = await env.read("REG_IRQ_STATUS")
        env.check(resp == OKAY and irq & IRQ_TBL_DONE and all(trace),
                  f"after writing {label}: resp {resp}, IRQ_STATUS {irq:#x}, irq {trace}")
    env.check(irq == IRQ_TBL_DONE, f"IRQ_STATUS after ones to the other bits: {irq:#x}, "
                                   f"expected {IRQ_TBL_DONE:#x}")

    # set the other two again, then clear TBL_DONE alone
    await env.write("REG_IRQ_ENABLE", 0)
    await env.enable_tt(True)
    await env.write("REG_TB_CORR_CTRL", 1 << H["TB_CORR_APPLY_BIT"])
    for _ in range(100):
        irq = await env.read("REG_IRQ_STATUS")
        if irq & irq_corr:
            break
        await Timer(200, "ns")
    await env.enable_tt(False)
    env.check(irq == all_three, f"IRQ_STATUS after a second refused step: {irq:#x}")
    await env.write("REG_IRQ_ENABLE", IRQ_TBL_DONE)
    resp, trace, answer = await watch_write(env, status_addr, struct.pack("<I", IRQ_TBL_DONE))
    irq = await env.read("REG_IRQ_STATUS")
    fall = next((i for i, level in enumerate(trace) if not level), None)
    env.check(resp == OKAY and irq == IRQ_ELOG | irq_corr,
              f"IRQ_STATUS after writing one to TBL_DONE: {irq:#x} (resp {resp}), "
              f"expected {IRQ_ELOG | irq_corr:#x}")
    env.check(trace[0] == 1 and fall is not None and fall <= answer + 2
              and not any(trace[fall:]),
              f"irq while TBL_DONE is cleared: {trace}, response at sample {answer}")
    env.log.info("irq fell %s clock edges after the write response",
                 None if fall is None else fall - answer)

    # the other bits clear one at a time, and a one never sets a clear bit
    await env.write("REG_IRQ_ENABLE", IRQ_ELOG | irq_corr)
    for bit, left in ((irq_corr, IRQ_ELOG), (IRQ_ELOG, 0)):
        resp, trace, answer = await watch_write(env, status_addr, struct.pack("<I", bit))
        irq = await env.read("REG_IRQ_STATUS")
        env.check(irq == left and int(dut.irq.value) == int(left != 0),
                  f"after clearing {bit:#x}: IRQ_STATUS {irq:#x}, irq {dut.irq.value}, "
                  f"expected {left:#x}")
    await env.write("REG_IRQ_ENABLE", (1 << H["IRQ_W"]) - 1)
    resp, trace, answer = await watch_write(env, status_addr, b"\xff\xff\xff\xff")
    irq = await env.read("REG_IRQ_STATUS")
    env.check(irq == 0 and not any(trace),
              f"after writing ones to a clear IRQ_STATUS: {irq:#x}, irq {trace}")
    await env.write("REG_IRQ_ENABLE", 0)
    await env.check_all_counters(env.loose_slack())
    env.finish()
