"""Egress cases through als_timing: a transmit side held in reset, timely block
against the PCF dispatch window, the guard on a 10G port, its 10G charge and
with short frames, a launch request that reaches an idle port, a waiting
request as the only protection, and delivery to the host port. Expected values
come from the timing model and, for the 10G charge, the timing unit page."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import timing_model as tm
from test_egress import BE, CEV_W, CLK_PS, PCF, RACE, RC, EgressTb, charge_ns, qe_word


class CaseTb(EgressTb):
    """The egress testbench with the pop log carrying cluster time and a monitor
    of the counter streams."""

    def __init__(self, dut, icycle_len):
        super().__init__(dut, icycle_len)
        tb = self

        class PopLog(list):
            def append(self, item):
                super().append(item + (tb.now,))

        self.popped = PopLog()
        self.counters = []

    async def start(self, k=0):
        await super().start(k)
        cocotb.start_soon(self.watch_counters())

    async def watch_counters(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.counter_event_valid.value)
            if valid:
                data = int(dut.counter_event_data.value)
                for port in range(11):
                    if valid >> port & 1:
                        ev = tm.counter_event_fields(data >> (CEV_W * port))
                        self.counters.append((self.cycle, port, ev))

    def counted(self, port, code):
        return [ev for _, p, ev in self.counters if p == port and ev["code"] == code]

    def popped_on(self, port):
        return [(cycle, entry, now) for cycle, p, entry, now in self.popped if p == port]

    def inject_tt(self, port, launch, qe):
        self.tt_waiting.append((self.cycle, {"port": port, "launch": launch & tm.MASK40}, qe))

    async def until(self, t):
        while self.now < t:
            await FallingEdge(self.dut.clk)


def fill(length, start):
    return bytes((start + i) & 0xFF for i in range(length))


def next_launch(tb, offset, margin):
    target = (tb.now // tb.len + 1) * tb.len + offset
    if target - tb.now < margin:
        target += tb.len
    return target


@cocotb.test()
async def test_transmit_reset_holds_frames(dut):
    """While tx_queue_flush of port 3 is high its queued frames stay queued, launch
    requests for it are taken, counted as aborts and their references returned,
    a picked frame that has pushed no beat is dropped the same way, and the held
    frames leave intact once the flush ends; port 4 runs on meanwhile."""
    tb = CaseTb(dut, 100000)
    await tb.start()
    dut.tx_queue_flush.value = 1 << 3
    held = [tb.queue(3, BE, 200, 1), tb.queue(3, RC, 300, 2)]
    other = tb.queue(4, BE, 120, 3)
    await ClockCycles(dut.clk, 300)
    assert not tb.popped_on(3), "a queue of the port in reset was popped"
    assert len(tb.sent[4]) == 1 and tb.sent[4][0]["payload"] == fill(120, 3)

    # launch requests while the port is down
    dropped = []
    for n in range(2):
        head, _ = tb.add_frame(90, 40 + n)
        dropped.append(head)
        tb.inject_tt(3, tb.now + 5000 + 1000 * n, qe_word(head, 90, tag_set=1))
    await ClockCycles(dut.clk, 100)
    assert not tb.tt_waiting, "launch request for the port in reset not taken"
    assert len(tb.counted(3, tm.CEV_TX_ABORT)) == 2
    released = [r & 0x7FF for r in tb.releases]
    assert all(h in released for h in dropped), "reference of a dropped request not returned"
    assert not tb.sent[3]

    # end of the reset: the held frames leave in order
    dut.tx_queue_flush.value = 0
    await ClockCycles(dut.clk, 1500)
    # class order: RC ahead of BE
    assert [f["payload"] for f in tb.sent[3]] == [fill(300, 2), fill(200, 1)]
    assert not any(f["launch_en"] for f in tb.sent[3]), "a dropped TT frame was sent"
    assert [ev["value"] for ev in tb.counted(3, tm.CEV_TX_OK)] == [tm.tx_ok_value(300, 3),
                                                                   tm.tx_ok_value(200, 3)]

    # a frame picked while the FIFO is full is dropped by the next reset
    tb.ready = lambda port: port != 3
    picked = tb.queue(3, BE, 100, 5)
    await ClockCycles(dut.clk, 60)
    assert any(e[0] & 0x7FF == picked for _, e, _ in tb.popped_on(3)), "frame not picked"
    dut.tx_queue_flush.value = 1 << 3
    later = tb.queue(3, BE, 150, 6)
    await ClockCycles(dut.clk, 80)
    assert not any(e[0] & 0x7FF == later for _, e, _ in tb.popped_on(3))
    dut.tx_queue_flush.value = 0
    tb.ready = lambda port: True
    await ClockCycles(dut.clk, 600)
    assert [f["payload"] for f in tb.sent[3][2:]] == [fill(150, 6)], "picked frame not dropped"
    assert len(tb.counted(3, tm.CEV_TX_ABORT)) == 3
    released = sorted(r & 0x7FF for r in tb.releases)
    assert released == sorted(held + [other] + dropped + [picked, later]), released


@cocotb.test()
async def test_transmit_reset_lost_frames(dut):
    """Frames that the port block reports lost at the end of a transmit reset
    are counted as aborts one by one, each after 16 cycles without an event
    on the port's counter stream, together with a launch request dropped in
    the reset; a second report during traffic is counted between the TX_OK
    events, which keep their values. Port 8 is a 10G port."""
    tb = CaseTb(dut, 100000)
    await tb.start()
    port = 8
    dut.tx_queue_flush.value = 1 << port
    head, _ = tb.add_frame(90, 7)
    tb.inject_tt(port, tb.now + 5000, qe_word(head, 90))
    await ClockCycles(dut.clk, 20)

    # end of the reset: five frames lost in the FIFO
    await FallingEdge(dut.clk)
    dut.tx_queue_flush.value = 0
    dut.tx_queue_lost_valid.value = 1 << port
    dut.tx_queue_lost_count.value = 5 << (6 * port)
    await FallingEdge(dut.clk)
    dut.tx_queue_lost_valid.value = 0
    dut.tx_queue_lost_count.value = 0
    await ClockCycles(dut.clk, 200)
    assert len(tb.counted(port, tm.CEV_TX_ABORT)) == 6

    # a report while frames leave
    lengths = [64, 200, 60, 1000, 64, 300]
    for n, length in enumerate(lengths):
        tb.queue(port, BE, length, 20 + n)
    await ClockCycles(dut.clk, 30)
    await FallingEdge(dut.clk)
    dut.tx_queue_lost_valid.value = 1 << port
    dut.tx_queue_lost_count.value = 3 << (6 * port)
    await FallingEdge(dut.clk)
    dut.tx_queue_lost_valid.value = 0
    dut.tx_queue_lost_count.value = 0
    await ClockCycles(dut.clk, 2000)
    assert len(tb.counted(port, tm.CEV_TX_ABORT)) == 9
    assert [ev["value"] for ev in tb.counted(port, tm.CEV_TX_OK)] == \
        [tm.tx_ok_value(length, port) for length in lengths]
    cycles = [cycle for cycle, p, _ in tb.counters if p == port]
    codes = [ev["code"] for _, p, ev in tb.counters if p == port]
    for n in range(1, len(cycles)):
        if codes[n] == tm.CEV_TX_ABORT:
            assert cycles[n] - cycles[n - 1] >= 16, f"abort {cycles[n] - cycles[n - 1]} cycles after an event"
    assert codes.index(tm.CEV_TX_OK) < len(codes) - 1 - codes[::-1].index(tm.CEV_TX_ABORT), \
        "no abort of the second report came between the TX_OK events"
    assert not any(tb.counted(p, tm.CEV_TX_ABORT) for p in range(11) if p != port)


@cocotb.test()
async def test_timely_block_window(dut):
    """Port 5 in timely-block mode and listed in pcf_win_ports keeps best-effort,
    race and RC frames out of the PCF dispatch window while a PCF inside the
    window leaves at once; in shuffling mode, or in timely-block mode without its
    bit in pcf_win_ports, the window holds nothing back."""
    tb = CaseTb(dut, 100000)
    await tb.start()
    port = 5
    results = {}
    for mode, shuffle, listed in (("block", 0, 1), ("shuffle", 1, 1), ("unlisted", 0, 0)):
        dut.cfg_port_shuffle.value = shuffle << port
        # the other ports are listed, so only port 5's own bit decides
        dut.pcf_win_ports.value = 0x3FF & ~((1 - listed) << port)
        win_start = tb.now + 10000
        win_end = win_start + 3000
        dut.pcf_win_start.value = win_start << 16
        dut.pcf_win_end.value = win_end << 16
        dut.pcf_win_valid.value = 1
        mark = len(tb.popped_on(port))
        sent_mark = len(tb.sent[port])
        for n in range(6):
            tb.queue(port, BE, 500, 16 * n)
        # a race copy and an RC frame that would end inside the window; in
        # timely block both must be projected to start after it
        await tb.until(win_start - 2500)
        tb.queue(port, RACE, 500, 97)
        tb.queue(port, RC, 500, 98)
        await tb.until(win_start + 500)
        pcf_at = tb.now
        tb.queue(port, PCF, 60, 99)
        await tb.until(win_start + 20000)
        dut.pcf_win_valid.value = 0

        free = 0
        overlap = []
        held = []
        for cycle, entry, now in tb.popped_on(port)[mark:]:
            length = entry[0] >> 11 & 0x7FF
            start, end = tm.guard_window(free, now, length, False)
            free = end
            if entry[2] == PCF:
                continue
            if entry[2] in (RACE, RC):
                held.append(start >= win_end - 30)
            # the pipeline samples cluster time a few cycles before the pop
            if not tm.outside_window(start, end - 30, win_start, win_end):
                overlap.append((start, end))
        pcf = [f for f in tb.sent[port] if f["payload"] == fill(60, 99)][-1]
        for seed in (97, 98):
            assert [f for f in tb.sent[port][sent_mark:] if f["payload"] == fill(500, seed)], \
                f"{mode}: frame {seed} was not sent"
        assert len(held) == 2, f"{mode}: {len(held)} race and RC pops"
        results[mode] = (overlap, pcf["start"] - pcf_at, held)
        await ClockCycles(dut.clk, 3000)
    assert not results["block"][0], f"frames in the window in timely block: {results['block'][0]}"
    assert results["block"][1] <= 1500, f"PCF waited {results['block'][1]} ns in timely block"
    assert all(results["block"][2]), f"race or RC frame not held past the window: {results['block'][2]}"
    assert results["shuffle"][0], "shuffling mode kept the window free"
    assert results["unlisted"][0], "a port outside pcf_win_ports kept the window free"
    dut._log.info("PCF inside the window left after %d ns", results["block"][1])


@cocotb.test()
async def test_guard_10g(dut):
    """Maximum-size best-effort frames keep port 8 busy while a TT launch comes in
    every integration cycle: each TT frame starts at its launch time, and the idle
    time before a launch stays under one maximum 10G frame plus the allowance."""
    tb = CaseTb(dut, 20000)
    await tb.start()
    sched = tm.Schedule()
    sched.add(0, 8, 0, 10000, 9)
    sched.sorted()
    head, _ = tb.add_frame(60, 9)
    tb.rfilt_frames[(8, 9)] = qe_word(head, 60, tag_set=1)
    await tb.load_schedule(sched)
    for n in range(60):
        tb.queue(8, BE, 1532, n)
    await ClockCycles(dut.clk, (3 * tb.len * 1000) // CLK_PS)
    frames = tb.sent[8]
    tt = [f for f in frames if f["launch_en"]]
    assert len(tt) >= 2, len(tt)
    for frame in tt:
        assert frame["start"] == frame["launch"], \
            f"TT frame starts at {frame['start']}, launch {frame['launch']}"
        before = [f for f in frames if not f["launch_en"] and f["start"] < frame["launch"]]
        if not before:
            continue
        last_end = max(f["start"] + charge_ns(1532, True) for f in before)
        gap = frame["launch"] - last_end
        assert 0 <= gap <= charge_ns(1532, True) + 1000, f"idle gap {gap} ns before launch"
        dut._log.info("launch %d, idle gap before it %d ns", frame["launch"], gap)


@cocotb.test()
async def test_guard_charge_10g(dut):
    """The guard's charge of a 10G frame, length by length. A TT frame of 1,500
    bytes sets the projected wire-free time F to its launch plus its charge, and
    a PCF queued at that launch is checked from F. The next TT launch follows
    exactly the charges of both frames later, so the PCF passes and leaves
    before it, or 1 ns earlier, so the PCF fails and leaves after it. Expected
    charges come from the timing unit page's formula."""
    tb = CaseTb(dut, 200000)
    await tb.start()
    port, first_length = 8, 1500
    lengths = [14, 60, 61, 62, 63, 64, 65, 66, 67, 1529, 1530, 1531, 1532]
    sched = tm.Schedule()
    plan = []
    for number, (length, delta) in enumerate((n, d) for n in lengths for d in (0, -1)):
        # a PCF that failed leaves after the second TT frame, well before the
        # next pair
        offset = 2000 + 6000 * number
        second = offset + charge_ns(first_length, True) + charge_ns(length, True) + delta
        flow = 40 + 2 * number
        sched.add(0, port, 0, offset, flow)
        sched.add(0, port, 0, second, flow + 1)
        for f, n in ((flow, first_length), (flow + 1, 60)):
            head, _ = tb.add_frame(n, f)
            tb.rfilt_frames[(port, f)] = qe_word(head, n, tag_set=1)
        plan.append((offset, second, length, delta, 100 + number))
    sched.sorted()
    await tb.load_schedule(sched)
    base = (tb.now // tb.len + 1) * tb.len
    for offset, _, length, _, fill_start in plan:
        await tb.until(base + offset)
        tb.queue(port, PCF, length, fill_start)
    await tb.until(base + tb.len + 1000)
    wrong = []
    for offset, second, length, delta, fill_start in plan:
        frames = tb.sent[port]
        pcf = next(i for i, f in enumerate(frames) if f["payload"] == fill(length, fill_start))
        tt = next(i for i, f in enumerate(frames) if f["launch_en"] and f["launch"] == base + second)
        if (pcf < tt) != (delta == 0):
            wrong.append(f"length {length}, next launch {delta:+d} ns from the charges: PCF "
                         f"{'before' if pcf < tt else 'after'} the TT frame")
    assert not wrong, wrong
    dut._log.info("10G guard charge matched the page for %d lengths", len(lengths))


@cocotb.test()
async def test_guard_short_frames(dut):
    """Best-effort frames of 14 bytes keep port 5 busy while a TT launch comes in
    every integration cycle. The MAC pads each one to 60 bytes, so the guard must
    charge the padded length, and every TT frame starts at its launch time."""
    tb = CaseTb(dut, 20000)
    await tb.start()
    sched = tm.Schedule()
    sched.add(0, 5, 0, 10000, 13)
    sched.sorted()
    head, _ = tb.add_frame(140, 13)
    tb.rfilt_frames[(5, 13)] = qe_word(head, 140, tag_set=1)
    await tb.load_schedule(sched)
    for n in range(150):
        tb.queue(5, BE, 14, n)
    await ClockCycles(dut.clk, (3 * tb.len * 1000) // CLK_PS)
    frames = tb.sent[5]
    tt = [f for f in frames if f["launch_en"]]
    assert len(tt) >= 2, len(tt)
    short = [f for f in frames if not f["launch_en"]]
    assert len(short) >= 40, f"{len(short)} short frames sent"
    late = [(f["launch"], f["start"] - f["launch"]) for f in tt if f["start"] != f["launch"]]
    assert not late, f"TT frames late (launch, ns late): {late}"


@cocotb.test()
async def test_tt_at_idle_port(dut):
    """Port 6 waits with best-effort frames held by the guard when a long TT frame's
    launch request arrives and is taken at once; the frames picked after it must
    still leave room for the next TT launch 10 us later."""
    tb = CaseTb(dut, 25000)
    await tb.start()
    sched = tm.Schedule()
    long_wire = tm.wire_ns(1000, False)
    sched.add(0, 6, 0, 10000, 21)
    sched.add(0, 6, 0, 10000 + long_wire + 2000, 22)
    sched.sorted()
    for flow, length in ((21, 1000), (22, 60)):
        head, _ = tb.add_frame(length, flow)
        tb.rfilt_frames[(6, flow)] = qe_word(head, length, tag_set=1)
    await tb.load_schedule(sched)
    for n in range(40):
        tb.queue(6, BE, 100, n)
    await ClockCycles(dut.clk, (2 * tb.len * 1000) // CLK_PS)
    tt = [f for f in tb.sent[6] if f["launch_en"]]
    assert len(tt) >= 3, len(tt)
    late = [(f["launch"], f["start"] - f["launch"]) for f in tt if f["start"] != f["launch"]]
    assert not late, f"TT frames late (launch, ns late): {late}"


@cocotb.test()
async def test_waiting_request_only_protection(dut):
    """A PCF and a TT launch request wait on port 2 while the reference stream is
    stalled. The schedule engine's pending launch has cleared and its lookahead
    shows the next cycle, so only the waiting request protects the launch; the
    TT frame must still leave first and on time."""
    tb = CaseTb(dut, 20000)
    await tb.start()
    sched = tm.Schedule()
    sched.add(0, 2, 0, 10000, 11)
    sched.sorted()
    head, _ = tb.add_frame(60, 11)
    tb.rfilt_frames[(2, 11)] = qe_word(head, 60, tag_set=1)
    await tb.load_schedule(sched)
    launch = next_launch(tb, 10000, 6000)
    await tb.until(launch - 5000)
    mark = len(tb.sent[2])
    dut.egress_release_ready.value = 0
    tb.queue(2, BE, 60, 1)
    tb.queue(2, BE, 60, 2)
    await tb.until(launch - 1000)
    tb.queue(2, PCF, 60, 33)
    while not any(ev["port"] == 2 and ev["launch"] == launch for _, ev in tb.events):
        await FallingEdge(dut.clk)
    while tb.tt_waiting:
        await FallingEdge(dut.clk)
    await ClockCycles(dut.clk, 20)
    port_protected_valid = int(dut.u_sched.protected_valid.value) >> 2 & 1
    port_protected_time = int(dut.u_sched.protected_time.value) >> (2 * 40) & tm.MASK40
    assert port_protected_valid and port_protected_time == launch + tb.len, f"engine protects {port_protected_time}, launch {launch}"
    assert tb.now < launch - 150
    dut.egress_release_ready.value = 1
    await ClockCycles(dut.clk, 1500)
    frames = tb.sent[2][mark:]
    order = [("tt" if f["launch_en"] else f["payload"][0]) for f in frames]
    assert order == [1, 2, "tt", 33], order
    assert frames[2]["start"] == launch, f"TT frame {frames[2]['start'] - launch} ns late"


@cocotb.test()
async def test_host_delivery(dut):
    """Port 10 takes PCF, TT, race, RC and BE in that order with header words from
    the model (no launch fields), counts stored lengths, and has no guard."""
    tb = CaseTb(dut, 20000)
    await tb.start()
    port = tm.HOST_PORT
    sched = tm.Schedule()
    sched.add(0, port, 0, 10000, 12)
    sched.sorted()
    head_s, data_s = tb.add_frame(70, 12)
    qe_s = qe_word(head_s, 70, tag_set=1, src=7, reason=2)
    tb.rfilt_frames[(port, 12)] = qe_s
    await tb.load_schedule(sched)
    while not any(ev["port"] == port for _, ev in tb.events):
        await FallingEdge(dut.clk)
    launch = [ev["launch"] for _, ev in tb.events if ev["port"] == port][-1] + tb.len
    await ClockCycles(dut.clk, 300)
    mark = len(tb.sent[port])
    counted = len(tb.counted(port, tm.CEV_TX_OK))

    # everything waiting at once
    expect = []
    head_t, data_t = tb.add_frame(90, 7)
    qe_t = qe_word(head_t, 90, tag_set=1, kind=0, src=4, reason=1)
    for qtype, length, start, flags in [
            (BE, 300, 1, {"src": 5, "reason": 3}),
            (RC, 200, 2, {"vlan": 1, "src": 4, "reason": 2}),
            (RACE, 100, 3, {"tag_set": 1, "kind": 1, "src": 3}),
            (PCF, 60, 4, {"tc_add": 1, "src": 2, "reason": 1})]:
        tb.queue(port, qtype, length, start, **flags)
        expect.append((fill(length, start), qe_word(0, length, **flags)))
    tb.inject_tt(port, tb.now + 20000, qe_t)
    await ClockCycles(dut.clk, 1500)
    want = [expect[3], (data_t, qe_t), expect[2], expect[1], expect[0]]
    got = tb.sent[port][mark:]
    assert [len(f["payload"]) for f in got] == [len(d) for d, _ in want]
    for frame, (data, qe) in zip(got, want):
        assert frame["payload"] == data
        assert frame["header"] == tm.header_word(qe, port, tt=qe == qe_t, launch=tb.now), \
            f"header {frame['header']:#x} != {tm.header_word(qe, port, tt=qe == qe_t):#x}"
    values = [ev["value"] for ev in tb.counted(port, tm.CEV_TX_OK)][counted:]
    assert values == [tm.tx_ok_value(len(d), port) for d, _ in want], values

    # no guard: a maximum frame goes at once, 3 us before a host launch
    await tb.until(launch - 3000)
    big = tb.queue(port, BE, 1532, 8)
    queued_at = tb.cycle
    await ClockCycles(dut.clk, 100)
    pops = [c for c, e, _ in tb.popped_on(port) if e[0] & 0x7FF == big]
    assert pops and pops[0] - queued_at < 50, "host frame held back"
    await tb.until(launch + 3000)
    tt = [f for f in tb.sent[port][mark:] if f["payload"] == data_s]
    assert len(tt) == 1 and tt[0]["header"] == tm.header_word(qe_s, port, tt=True, launch=launch)
