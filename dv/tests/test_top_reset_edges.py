"""Receive edges at the XGMII pins: a frame of which the MAC samples only the
terminate word after a receive reset, and frames whose terminate word a PHY
replaced by error characters."""

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from top_common import P, add_unicast, bring_up, cocotb, frames, settle, station

XGMII_START = 0xFB
XGMII_TERMINATE = 0xFD
# the MAC samples the pins from edge 3 after the release
RX_FIRST_SAMPLE_EDGE = 3


def terminate_place(stored_len, start_lane):
    """Word (from the start word) and lane of the terminate character."""
    before = start_lane + 8 + stored_len + 4
    return before // 8, before % 8


async def start_word(env, port):
    """Wait for the start character on the pins; returns its lane once the
    word is driven, ahead of the edge that samples it."""
    clk = env.sig(f"xgmii{port}_rx_clk")
    rxd = env.sig(f"xgmii{port}_rxd")
    rxc = env.sig(f"xgmii{port}_rxc")
    while True:
        await RisingEdge(clk)
        await ReadOnly()
        data, ctrl = int(rxd.value), int(rxc.value)
        for lane in (0, 4):
            if (ctrl >> lane) & 1 and (data >> (8 * lane)) & 0xFF == XGMII_START:
                return lane


async def sampled_word(env, port):
    await ReadOnly()
    return int(env.sig(f"xgmii{port}_rxd").value), int(env.sig(f"xgmii{port}_rxc").value)


@cocotb.test()
async def xgmii_terminate_word_after_receive_reset(dut):
    """The receive reset of port 9 is released so that the first word the
    MAC samples (edge 3) is the terminate word of a frame that started in
    reset. The frame is dropped and counted RX_DROP once, with the
    terminate character in lane 0 and in lane 5. A frame after it passes."""
    env = await bring_up(dut, seed=141, budget=20_000)
    port, dst = 9, 0
    await add_unicast(env, station(0x200 + dst), 1 << dst)
    clk = env.sig(f"xgmii{port}_rx_clk")
    rst = env.sig(f"xgmii{port}_rx_rst_n")
    cases = 0
    # stored lengths that put the terminate character in lane 0 and lane 5
    # of a frame that starts in lane 0
    for length, tag in ((100, 1), (105, 2)):
        await Timer(500, "ns")
        await FallingEdge(clk)
        rst.value = 0
        await Timer(200, "ns")
        data = frames.build(station(0x200 + dst), station(0x300 + port), length=length,
                            payload=frames.filler(tag, 40))
        env.send(port, data, model=False)
        lane = await start_word(env, port)
        word, term_lane = terminate_place(length, lane)
        # the start word is sampled at the next edge (word 0); edge 1 of the
        # release must sample word - 2, so the MAC's first sample is the
        # terminate word
        for _ in range(word - RX_FIRST_SAMPLE_EDGE + 1):
            await RisingEdge(clk)
        await FallingEdge(clk)
        rst.value = 1
        seen = {}
        for edge in range(1, RX_FIRST_SAMPLE_EDGE + 1):
            seen[edge] = await sampled_word(env, port)
            await RisingEdge(clk)
        rxd, rxc = seen[RX_FIRST_SAMPLE_EDGE]
        env.check((rxc >> term_lane) & 1 and (rxd >> (8 * term_lane)) & 0xFF == XGMII_TERMINATE,
                  f"length {length}: edge {RX_FIRST_SAMPLE_EDGE} after the release samples "
                  f"{rxd:016x}/{rxc:02x}, not the terminate word with /T/ in lane {term_lane}")
        env.check(all(rxc == 0 for _, rxc in (seen[e] for e in range(1, RX_FIRST_SAMPLE_EDGE))),
                  f"length {length}: edges 1 and 2 did not sample data words: {seen}")
        env.log.info("length %d: start in lane %d, terminate in word %d lane %d at edge %d",
                     length, lane, word, term_lane, RX_FIRST_SAMPLE_EDGE)
        await env.src[port].wait()
        await Timer(300, "ns")
        after = frames.build(station(0x200 + dst), station(0x300 + port), length=80,
                             payload=frames.filler(tag + 10, 40))
        env.send(port, after)
        await env.src[port].wait()
        cases += 1
    await settle(env, 4_000)
    env.scoreboard()
    env.check(len(env.seen[dst]) == cases,
              f"port {dst} sent {len(env.seen[dst])} frames, expected the {cases} frames sent "
              f"after the releases")
    # nothing else may count the frames cut by the releases
    await env.check_all_counters({("CEV_RX_DROP", port): (cases, cases)})
    env.finish()


XGMII_IDLE = 0x07
XGMII_ERROR = 0xFE
PREAMBLE = bytes([0x55] * 7 + [0xD5])


def xgmii_lanes(data):
    """(byte, control) lanes of a frame from its start character to its
    last FCS byte."""
    wire = PREAMBLE + data + frames.fcs(data)
    return [(XGMII_START, 1)] + [(b, 0) for b in wire[1:]]


def words(lanes):
    """Eight lanes a word, as (rxd, rxc)."""
    assert len(lanes) % 8 == 0
    out = []
    for i in range(0, len(lanes), 8):
        rxd = sum(b << (8 * k) for k, (b, _) in enumerate(lanes[i:i + 8]))
        rxc = sum(c << k for k, (_, c) in enumerate(lanes[i:i + 8]))
        out.append((rxd, rxc))
    return out


IDLE = [(XGMII_IDLE, 1)]
ERROR = [(XGMII_ERROR, 1)]
TERMINATE = [(XGMII_TERMINATE, 1)]


@cocotb.test()
async def xgmii_error_word_then_next_frame(dut):
    """Port 9's pins are driven word by word. Each case sends a frame whose
    terminate word a PHY has replaced by error characters, then the next
    frame at once. The cut frame counts RX_SYMBOL. The gap counts from the
    first error character, so every next frame here has a gap of 4 to 12
    bytes after a frame that ended in lane 0 and must pass."""
    env = await bring_up(dut, seed=142, budget=20_000)
    port, dst = 9, 0
    await add_unicast(env, station(0x200 + dst), 1 << dst)
    clk = env.sig(f"xgmii{port}_rx_clk")
    rxd = env.sig(f"xgmii{port}_rxd")
    rxc = env.sig(f"xgmii{port}_rxc")
    source = env.src[port]
    await source.wait()
    await RisingEdge(clk)
    # take the pins from the source, idle from the same edge
    source._handle_reset(True)
    rxd.value = 0x0707070707070707
    rxc.value = 0xFF

    def frame(tag, length):
        return frames.build(station(0x200 + dst), station(0x300 + port), length=length,
                            payload=frames.filler(tag, 40))

    # (label, lanes after the cut frame's FCS up to the next start, whether
    # the next frame must pass); a 100-byte frame ends its FCS at a word's
    # end, so its terminate word is a word of its own
    cases = [
        ("error word, start in lane 4 after idles", ERROR * 8 + IDLE * 4, True),
        ("error and idles, start in lane 4 of the same word", ERROR + IDLE * 3, True),
        ("error word, start in lane 0 of the next word", ERROR * 8, True),
        ("error and idles, start in lane 0 of the next word", ERROR + IDLE * 7, True),
    ]
    loose = []
    for n, (label, cut, must_pass) in enumerate(cases):
        cut_frame = frame(10 + n, 100)
        next_frame = frame(20 + n, 92)
        first = xgmii_lanes(cut_frame)
        second = xgmii_lanes(next_frame) + TERMINATE
        lanes = first + cut + second
        lanes += IDLE * (-len(lanes) % 8) + IDLE * 16
        plan = words(lanes)
        times = []
        drops_before, _ = await env.read_counter(P["CEV_RX_DROP"], port, with_sum=False)
        for rxd_value, rxc_value in plan:
            await RisingEdge(clk)
            times.append(get_sim_time("ps"))
            rxd.value = rxd_value
            rxc.value = rxc_value
        t_first = env.cluster_ns(times[0])
        t_cut = env.cluster_ns(times[len(first) // 8])
        env.model.receive(port, cut_frame, t_first, t_cut, err="symbol")
        t_next = env.cluster_ns(times[(len(first) + len(cut)) // 8])
        t_end = env.cluster_ns(times[(len(first) + len(cut) + len(second)) // 8])
        if must_pass:
            env.model.receive(port, next_frame, t_next, t_end)
        else:
            loose.append(next_frame)
        await Timer(2_000, "ns")
        drops, _ = await env.read_counter(P["CEV_RX_DROP"], port, with_sum=False)
        delivered = any(s.data == next_frame for s in env.seen[dst])
        env.log.info("%s: next frame %s, RX_DROP[%d] +%d", label,
                     "delivered" if delivered else "not delivered", port, drops - drops_before)
        if must_pass:
            env.check(delivered and drops == drops_before,
                      f"{label}: the next frame was {'' if delivered else 'not '}delivered, "
                      f"RX_DROP +{drops - drops_before}; it must pass")
        else:
            env.check(not delivered and drops - drops_before == 1,
                      f"{label}: the next frame was {'' if delivered else 'not '}delivered and "
                      f"RX_DROP rose by {drops - drops_before}; it must be dropped and counted once")
    await RisingEdge(clk)
    rxd.value = 0x0707070707070707
    rxc.value = 0xFF
    source._handle_reset(False)
    env.send(port, frame(40, 80))
    await settle(env, 4_000)
    env.scoreboard()
    # each lane-0 start is dropped and counted once
    await env.check_all_counters({("CEV_RX_DROP", port): (len(loose), len(loose))})
    env.finish()
