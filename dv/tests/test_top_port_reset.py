"""Every port's receive and transmit reset alone in mid-traffic, and a frame
in the first cycle after each reset ends."""

import random

from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from top_common import HOST, add_unicast, bring_up, cocotb, frames, settle, station
from als_env import NET_PORTS
from vh import P

# Receive reset rule of the interface page (Resets), written again here
# from the page. Rising edges of the receive clock are numbered from the
# first one after the reset input rises (edge 1). The MAC samples the pins
# from edge 3 and receives a frame whose delimiter it samples at edge 23 or
# later. When the release meets edge 1 both edges may move on by one.
RX_FIRST_SAMPLE_EDGE = 3
RX_FIRST_OPEN_EDGE = 23
XGMII_START = 0xFB
ETH_SFD = 0xD5


def stream(env, port, dst_port, count, model=True, length=100, tag=0):
    return [env.send(port, frames.build(station(0x200 + dst_port), station(0x300 + port),
                                        payload=frames.filler(tag + i, 40), length=length),
                     model=model)["data"] for i in range(count)]


def is_gmii(port):
    return port < P["FIRST_XGMII_PORT"]


class RxPins:
    """The receive pins as the MAC samples them, by edge number from the
    release (the value driven after edge n is sampled at edge n + 1)."""

    def __init__(self, env, port):
        prefix = env.port_prefix(port)
        self.gmii = is_gmii(port)
        self.clk = env.sig(f"{prefix}_rx_clk")
        if self.gmii:
            self.pins = (env.sig(f"gmii{port}_rxd"), env.sig(f"gmii{port}_rx_dv"))
        else:
            self.pins = (env.sig(f"xgmii{port}_rxd"), env.sig(f"xgmii{port}_rxc"))
        self.sampled = {}

    def read(self):
        return tuple(int(p.value) for p in self.pins)

    async def record(self, edges):
        self.sampled[1] = self.read()
        for edge in range(1, edges):
            await RisingEdge(self.clk)
            await ReadOnly()
            self.sampled[edge + 1] = self.read()

    def first_frame(self):
        """Start edge, delimiter edge and the edges the MAC can tell belong
        to a frame without its start (any byte on GMII, a word of eight
        data bytes on XGMII) of the first frame after the release."""
        edges = sorted(self.sampled)
        if self.gmii:
            active = [e for e in edges if self.sampled[e][1]]
            start = active[0]
            frame = [e for e in active if e - start == active.index(e)]
            delimiter = next(e for e in frame if self.sampled[e][0] == ETH_SFD)
            return start, delimiter, frame
        for e in edges:
            rxd, rxc = self.sampled[e]
            lanes = [k for k in (0, 4) if (rxc >> k) & 1 and (rxd >> (8 * k)) & 0xFF == XGMII_START]
            if lanes:
                start, lane = e, lanes[0]
                break
        delimiter = start if lane == 0 else start + 1
        data = []
        for e in edges:
            if e <= start:
                continue
            if self.sampled[e][1] != 0:
                break
            data.append(e)
        return start, delimiter, data


def rx_reset_outcomes(start, delimiter, data_edges):
    """'received', 'dropped' (whole, counted RX_DROP) or 'lost', for both
    edges at which the synchronizer may take the release."""
    outcomes = set()
    for late in (0, 1):
        sample_from = RX_FIRST_SAMPLE_EDGE + late
        if start >= sample_from:
            received = delimiter >= RX_FIRST_OPEN_EDGE + late
            outcomes.add("received" if received else "dropped")
        elif any(e >= sample_from for e in data_edges):
            outcomes.add("dropped")
        else:
            outcomes.add("lost")
    return outcomes


async def receive_reset_case(env, port):
    """Reset the receive side of `port` while frames pass through it, keep
    it in reset until the wire is idle, and queue a frame as it is
    released, so that the frame's first byte is driven in the first cycle
    after the release. Its outcome and RX_DROP count follow from the rule;
    a frame sent once the start delay is over must pass."""
    dst = 8 if port != 8 else 0
    prefix = env.port_prefix(port)
    clk = env.sig(f"{prefix}_rx_clk")
    rst = env.sig(f"{prefix}_rx_rst_n")
    env.model.out[dst].clear()
    env.seen[dst].clear()
    loose = stream(env, port, dst, 2, model=False, tag=port * 64)
    # into the second frame on the wire
    await Timer(1_200 if is_gmii(port) else 150, "ns")
    rst.value = 0
    await env.src[port].wait()
    await Timer(200, "ns")
    pins = RxPins(env, port)
    await FallingEdge(clk)
    rst.value = 1
    recorder = cocotb.start_soon(pins.record(64))
    first = stream(env, port, dst, 1, model=False, tag=port * 64 + 16)
    loose += first
    await recorder
    stream(env, port, dst, 1, tag=port * 64 + 32)
    await settle(env, 4_000)
    start, delimiter, data_edges = pins.first_frame()
    allowed = rx_reset_outcomes(start, delimiter, data_edges)
    delivered = any(s.data == first[0] for s in env.seen[dst])
    env.log.info("port %d receive reset: first frame starts at edge %d, delimiter at edge %d, "
                 "rule allows %s, %s", port, start, delimiter, sorted(allowed),
                 "delivered" if delivered else "not delivered")
    env.check(start == 2, f"port {port}: the first frame starts at edge {start}, not in the "
                          f"first cycle after the release")
    if not delivered:
        env.check("dropped" in allowed or "lost" in allowed,
                  f"port {port}: frame with its delimiter at edge {delimiter} after a receive "
                  f"reset was not delivered, rule allows {sorted(allowed)}")
    else:
        env.check("received" in allowed,
                  f"port {port}: frame with its delimiter at edge {delimiter} after a receive "
                  f"reset was delivered, rule allows {sorted(allowed)}")
    for s in env.seen[dst]:
        env.check(s.fcs_ok and not s.error, f"port {dst}: frame with bad FCS or error {s}")
    env.seen[dst] = [s for s in env.seen[dst] if s.data not in loose]
    env.scoreboard(ports=[dst])
    # the loose frames before the release end inside the reset, so the
    # first frame is the only one the MAC can drop whole
    low = 1 if allowed == {"dropped"} else 0
    high = 1 if "dropped" in allowed else 0
    return low, high


async def transmit_reset_case(env, port):
    """Reset the transmit side of `port` while frames pass through it, then
    queue a frame as the reset ends. A frame cut by the reset must never
    come out with a good FCS and altered bytes, and the frames queued after
    the reset must leave in order."""
    src = 8 if port != 8 else 0
    name = f"{env.port_prefix(port)}_tx_rst_n"
    clk = env.sig(f"{env.port_prefix(port)}_tx_clk")
    env.model.out[port].clear()
    env.seen[port].clear()
    loose = stream(env, src, port, 2, model=False, tag=port * 64)
    # into the second frame on the wire
    await Timer(1_200 if src < 8 else 150, "ns")
    env.sig(name).value = 0
    await Timer(200, "ns")
    await RisingEdge(clk)
    env.sig(name).value = 1
    await RisingEdge(clk)
    # Queued frames are held while the FIFO comes back, so the frame sent
    # now, which reaches egress after the reset, goes to the model too.
    first = stream(env, src, port, 1, tag=port * 64 + 16)
    stream(env, src, port, 1, tag=port * 64 + 32)
    await settle(env, 4_000)
    env.log.info("port %d transmit reset: the frame queued as it ended was %s", port,
                 "delivered" if any(s.data == first[0] for s in env.seen[port]) else "not seen")
    # a frame cut on the wire ends with the interface's error code
    for s in env.seen[port]:
        env.check(s.fcs_ok or s.error,
                  f"port {port}: frame cut by its transmit reset ends without an error code {s}")
    env.wire_cuts[port] = env.wire_cuts.get(port, 0) + sum(
        1 for s in env.seen[port] if s.error or not s.fcs_ok)
    kept = []
    for s in env.seen[port]:
        if s.data in loose or not (s.fcs_ok and not s.error):
            env.check(not (s.fcs_ok and not s.error) or s.data in loose,
                      f"port {port}: corrupted frame with a good FCS {s}")
        else:
            kept.append(s)
    env.seen[port] = kept
    env.scoreboard(ports=[port])


async def setup(dut, seed, budget=36_000):
    env = await bring_up(dut, seed=seed, budget=budget)
    for p in NET_PORTS:
        await add_unicast(env, station(0x200 + p), 1 << p)
    env.wire_cuts = {}
    return env


@cocotb.test()
async def receive_resets_one_at_a_time(dut):
    env = await setup(dut, 51)
    drops = {}
    for port in NET_PORTS:
        drops[port] = await receive_reset_case(env, port)
    slack = env.loose_slack()
    for port, expected in drops.items():
        slack[("CEV_RX_DROP", port)] = expected
    await env.check_all_counters(slack)
    env.finish()


@cocotb.test()
async def transmit_resets_one_at_a_time(dut):
    env = await setup(dut, 54)
    for port in NET_PORTS:
        await transmit_reset_case(env, port)
    slack = env.loose_slack(cut=NET_PORTS)
    for port, n in env.wire_cuts.items():
        # every frame cut on the wire is counted; one more may have been picked
        slack[("CEV_TX_ABORT", port)] = (n, slack[("CEV_TX_ABORT", port)][1])
    await env.check_all_counters(slack)
    env.finish()


@cocotb.test()
async def receive_reset_inside_a_frame(dut):
    """A receive reset shorter than the frame on the wire: the MAC sees the
    rest of the frame after the release and drops it, counted RX_DROP once
    on a 1G and a 10G port. A frame after it passes."""
    env = await setup(dut, 57, budget=20_000)
    for port in (2, 9):
        dst = 8 if port != 8 else 0
        prefix = env.port_prefix(port)
        clk = env.sig(f"{prefix}_rx_clk")
        rst = env.sig(f"{prefix}_rx_rst_n")
        env.model.out[dst].clear()
        env.seen[dst].clear()
        long = stream(env, port, dst, 1, model=False, length=1500, tag=port * 64)
        # the frame lasts 12 us at 1G and 1.2 us at 10G
        await Timer(3_000 if is_gmii(port) else 300, "ns")
        await FallingEdge(clk)
        rst.value = 0
        await Timer(300, "ns")
        await FallingEdge(clk)
        rst.value = 1
        env.check(not env.src[port].idle(), f"port {port}: the frame ended inside the reset")
        await env.src[port].wait()
        await Timer(500, "ns")
        stream(env, port, dst, 1, tag=port * 64 + 32)
        await settle(env, 4_000)
        env.check(not any(s.data == long[0] for s in env.seen[dst]),
                  f"port {port}: frame cut by a receive reset was delivered")
        env.seen[dst] = [s for s in env.seen[dst] if s.fcs_ok and not s.error]
        env.scoreboard(ports=[dst])
    slack = env.loose_slack()
    for port in (2, 9):
        # the rest of the frame after the release is one frame dropped whole
        slack[("CEV_RX_DROP", port)] = (1, 1)
    await env.check_all_counters(slack)
    env.finish()


# Transmit reset with frames in the transmit FIFO

async def tx_frame_starts(env, port, count):
    """Wait for the start of the count-th frame on the transmit pins."""
    prefix = env.port_prefix(port)
    clk = env.sig(f"{prefix}_tx_clk")
    seen, active = 0, False
    while True:
        await RisingEdge(clk)
        await ReadOnly()
        if is_gmii(port):
            start = int(env.sig(f"gmii{port}_tx_en").value) and not active
            active = bool(int(env.sig(f"gmii{port}_tx_en").value))
        else:
            data, ctrl = int(env.sig(f"{prefix}_txd").value), int(env.sig(f"{prefix}_txc").value)
            start = any((ctrl >> k) & 1 and (data >> (8 * k)) & 0xFF == XGMII_START
                        for k in (0, 4))
        if start:
            seen += 1
            if seen == count:
                return


async def wire_quiet(env, port, quiet_ns):
    """Wait until no frame has ended on port for quiet_ns."""
    while True:
        before = len(env.seen[port])
        await Timer(quiet_ns, "ns")
        if len(env.seen[port]) == before and env.src[HOST].idle():
            return


async def transmit_reset_round(env, port, rng, delay, hold, tag):
    """Six host frames of 300 to 1,000 bytes to port, the third of 300
    bytes. The transmit reset comes delay core cycles after the third
    frame starts on the wire and is held for hold port cycles. Returns the
    number of frames sent and of frames that left whole, in order."""
    lengths = [rng.randint(300, 1000) for _ in range(6)]
    lengths[2] = 300
    env.seen[port].clear()
    sent = [env.send(HOST, frames.build(station(0x200 + port), station(0x30A),
                                        payload=frames.filler(tag + i, 40), length=length),
                     model=False)["data"] for i, length in enumerate(lengths)]
    clk = env.sig(f"{env.port_prefix(port)}_tx_clk")
    rst = env.sig(f"{env.port_prefix(port)}_tx_rst_n")
    await tx_frame_starts(env, port, 3)
    await ClockCycles(env.dut.clk, delay)
    rst.value = 0
    await ClockCycles(clk, hold)
    await FallingEdge(clk)
    rst.value = 1
    await wire_quiet(env, port, 10_000 if is_gmii(port) else 2_000)
    whole = [s.data for s in env.seen[port] if s.fcs_ok and not s.error]
    cut = [s for s in env.seen[port] if s.error or not s.fcs_ok]
    order = [sent.index(d) for d in whole if d in sent]
    env.log.info("port %d, reset %d core cycles into frame 2 for %d port cycles: lengths %s, "
                 "frames %s left whole, %d cut on the wire", port, delay, hold, lengths, order,
                 len(cut))
    env.check(len(order) == len(whole) and order == sorted(set(order)),
              f"port {port}: frames left whole {order}, not each once and in order")
    for s in cut:
        env.check(s.error, f"port {port}: a frame cut by the transmit reset ends without the "
                           f"error code: {s}")
        env.check(any(d.startswith(s.data[:60]) for d in sent),
                  f"port {port}: a cut frame is not the start of a frame sent: {s}")
    return len(sent), len(order)


async def transmit_reset_counts_every_lost_frame(dut, seed, port, rounds):
    """Every frame that egress picked and that never leaves whole counts
    TX_ABORT once; a frame that counted TX_OK before it was lost keeps
    it."""
    env = await setup(dut, seed, budget=60_000)
    rng = random.Random(seed)
    sent_total = whole_total = 0
    for i, (delay, hold) in enumerate(rounds):
        sent, whole = await transmit_reset_round(env, port, rng, delay, hold, tag=16 * i)
        sent_total += sent
        whole_total += whole
    lost = sent_total - whole_total
    env.log.info("port %d: %d frames sent, %d left whole, %d lost", port, sent_total,
                 whole_total, lost)
    slack = env.loose_slack()
    slack[("CEV_TX_ABORT", port)] = (lost, lost)
    slack[("CEV_TX_OK", port)] = (whole_total, sent_total)
    slack[("CEV_RX_OK", HOST)] = (sent_total, sent_total)
    await env.check_all_counters(slack)
    env.finish()


@cocotb.test()
async def transmit_reset_with_frames_in_fifo_ten_g(dut):
    """Port 8: the reset 60 to 100 core cycles into a 300-byte frame, with
    the next frame in the transmit FIFO."""
    await transmit_reset_counts_every_lost_frame(dut, 58, 8, [(60, 5), (80, 40), (100, 100)])


@cocotb.test()
async def transmit_reset_with_frames_in_fifo_one_g(dut):
    """Port 3: the 1G FIFO holds 128 bytes, so the next frame is in it only
    near the end of the 300-byte frame (about 880 core cycles long). The
    first round resets 60 core cycles in, the others in the last 40 bytes."""
    await transmit_reset_counts_every_lost_frame(dut, 59, 3, [(60, 5), (780, 40), (840, 100)])
