"""Receive reset edges at the pins: an XGMII frame of which the MAC samples
only the terminate word."""

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from top_common import add_unicast, bring_up, cocotb, frames, settle, station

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
