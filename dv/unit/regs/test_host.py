"""Unit tests of the host port bridge."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from regmap import C

RXB_NB_LSB, RXB_HDR, RXB_EOF, RXB_ERR_LSB = 64, 67, 68, 69
TXB_NB_LSB, TXB_HDR, TXB_EOF = 64, 67, 68
TXH_SRC_PORT_LSB, TXH_REASON_LSB = 48, 52
RXERR_NONE, RXERR_SYMBOL, RXERR_RUNT, RXERR_GIANT = 0, 2, 3, 4
MIN_STORED, MAX_STORED = 60, 1532


def expected_rx(payload, tuser):
    """Header fields, stored bytes and error code of a host frame, from the document."""
    mask, directed = tuser & 0x7FF, (tuser >> 11) & 1
    if len(payload) > MAX_STORED:
        cut = min(len(payload), (MAX_STORED // 8 + 1) * 8)
        return mask, directed, payload[:cut], RXERR_GIANT
    if len(payload) < MIN_STORED:
        return mask, directed, payload, RXERR_RUNT
    return mask, directed, payload, RXERR_NONE


class HostTb:
    def __init__(self, dut):
        self.dut = dut
        self.rx_frames = []
        self.rx_ready_prob = 1.0
        self.txq_ready_low_cycles = 0

    async def start(self, with_source=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2778, unit="ps").start())
        dut.rst_n.value = 0
        dut.sys_ready.value = 0
        dut.cfg_pcf_to_host.value = 1
        dut.rxq_ready.value = 0
        dut.txq_valid.value = 0
        dut.txq_data.value = 0
        if with_source:
            self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                          dut.rst_n, reset_active_level=False)
            self.source.log.setLevel(logging.WARNING)
        else:
            dut.s_axis_tvalid.value = 0
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.sink.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._rx_monitor())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1

    async def _rx_monitor(self):
        dut = self.dut
        frame = None
        while True:
            dut.rxq_ready.value = int(random.random() < self.rx_ready_prob)
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                frame = None
                continue
            if not (int(dut.rxq_valid.value) and int(dut.rxq_ready.value)):
                continue
            beat = int(dut.rxq_data.value)
            data = (beat & ((1 << 64) - 1)).to_bytes(8, "little")
            if beat >> RXB_HDR & 1:
                assert frame is None, "header beat inside a frame"
                frame = [beat & 0x7FF, beat >> 11 & 1, bytearray(), None]
            else:
                assert frame is not None, "data beat without a header"
                if beat >> RXB_EOF & 1:
                    nb = (beat >> RXB_NB_LSB) & 7
                    frame[2] += data[:nb or 8]
                    frame[3] = (beat >> RXB_ERR_LSB) & 7
                    self.rx_frames.append(tuple(frame))
                    frame = None
                else:
                    frame[2] += data

    async def send_tx(self, frames, gap_prob=0.3):
        """Drive egress port 10 beats: a header word and the frame's data beats."""
        dut = self.dut
        for port, reason, payload in frames:
            beats = [(1 << TXB_HDR) | (port << TXH_SRC_PORT_LSB) | (reason << TXH_REASON_LSB)]
            for k in range(0, len(payload), 8):
                chunk = payload[k:k + 8]
                beat = int.from_bytes(chunk.ljust(8, b"\0"), "little")
                if k + 8 >= len(payload):
                    beat |= (1 << TXB_EOF) | ((len(chunk) % 8) << TXB_NB_LSB)
                beats.append(beat)
            for beat in beats:
                while random.random() < gap_prob:
                    dut.txq_valid.value = 0
                    await RisingEdge(dut.clk)
                dut.txq_valid.value = 1
                dut.txq_data.value = beat
                while True:
                    await RisingEdge(dut.clk)
                    if not int(dut.txq_ready.value):
                        self.txq_ready_low_cycles += 1
                    else:
                        break
        dut.txq_valid.value = 0


def random_payload(length):
    return bytes(random.getrandbits(8) for _ in range(length))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_host_to_switch(dut):
    """Frames from the host get a header beat from tuser and the documented error codes;
    nothing is taken before sys_ready."""
    tb = HostTb(dut)
    await tb.start()
    sent = []
    lengths = [60, 61, 64, 65, 100, 1532, 59, 1, 8, 1533, 1536, 1600, 2000] + \
        [random.randrange(60, 1533) for _ in range(30)]
    for length in lengths:
        payload = random_payload(length)
        tuser = random.getrandbits(12)
        sent.append((payload, tuser))
        await tb.source.send(AxiStreamFrame(payload, tuser=tuser))

    # Nothing moves before sys_ready
    for _ in range(50):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.s_axis_tready.value)
    await RisingEdge(dut.clk)
    dut.sys_ready.value = 1
    tb.rx_ready_prob = 0.6
    while len(tb.rx_frames) < len(sent):
        await ClockCycles(dut.clk, 100)
    for (payload, tuser), got in zip(sent, tb.rx_frames):
        mask, directed, data, err = expected_rx(payload, tuser)
        assert got[0] == mask and got[1] == directed, f"header of a {len(payload)}-byte frame"
        assert bytes(got[2]) == data, f"data of a {len(payload)}-byte frame"
        assert got[3] == err, f"error code {got[3]} of a {len(payload)}-byte frame"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_sparse_keep(dut):
    """A keep pattern with a hole ends the frame with a symbol error."""
    tb = HostTb(dut)
    await tb.start(with_source=False)
    dut.sys_ready.value = 1
    dut.s_axis_tuser.value = 0x805
    beats = [(0xFF, 0), (0x0F, 0), (0xFF, 0), (0xFF, 0), (0xFF, 0), (0xFF, 0), (0xFF, 0),
             (0xFF, 0), (0x3F, 1)]
    for keep, last in beats:
        dut.s_axis_tdata.value = random.getrandbits(64)
        dut.s_axis_tkeep.value = keep
        dut.s_axis_tlast.value = last
        dut.s_axis_tvalid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_tready.value):
                break
    dut.s_axis_tvalid.value = 0
    await ClockCycles(dut.clk, 10)
    assert len(tb.rx_frames) == 1
    assert tb.rx_frames[0][0] == 5 and tb.rx_frames[0][1] == 1
    assert tb.rx_frames[0][3] == RXERR_SYMBOL


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_switch_to_host_stalled(dut):
    """Egress frames reach the host with port and reason in tuser; a stalled host only
    holds back port 10, and no beat is lost."""
    tb = HostTb(dut)
    await tb.start()
    dut.sys_ready.value = 1
    await RisingEdge(dut.clk)

    frames = []
    for _ in range(25):
        port = random.randrange(11)
        reason = random.choice([C["HOST_REASON_TABLE"], C["HOST_REASON_LOCAL"],
                                C["HOST_REASON_DIAG"]])
        frames.append((port, reason, random_payload(random.randrange(60, 400))))

    # Host stalls for long stretches
    def stall():
        while True:
            if random.random() < 0.02:
                for _ in range(random.randrange(50, 300)):
                    yield 1
            yield int(random.random() < 0.3)

    tb.sink.set_pause_generator(stall())
    await tb.send_tx(frames)
    for port, reason, payload in frames:
        got = await tb.sink.recv()
        assert bytes(got.tdata) == payload
        users = got.tuser if isinstance(got.tuser, list) else [got.tuser]
        assert all(u == port | reason << C["HOST_TUSER_REASON_LSB"] for u in users), users
    assert tb.txq_ready_low_cycles > 100, "the host never held back egress"

    # PCF copies are dropped while PCF_TO_HOST is clear
    tb.sink.clear_pause_generator()
    tb.sink.pause = False
    dut.cfg_pcf_to_host.value = 0
    pcf = (3, C["HOST_REASON_PCF"], random_payload(60))
    table = (4, C["HOST_REASON_TABLE"], random_payload(70))
    await tb.send_tx([pcf, table])
    got = await tb.sink.recv()
    assert bytes(got.tdata) == table[2]
    dut.cfg_pcf_to_host.value = 1
    await tb.send_tx([pcf])
    got = await tb.sink.recv()
    assert bytes(got.tdata) == pcf[2]
    assert tb.sink.empty()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_mid_frame(dut):
    """tready is low in reset; after reset the next frame starts with a header."""
    tb = HostTb(dut)
    await tb.start()
    dut.sys_ready.value = 1
    tb.rx_ready_prob = 1.0
    await tb.source.send(AxiStreamFrame(random_payload(800), tuser=0x003))
    await ClockCycles(dut.clk, 30)
    dut.rst_n.value = 0
    dut.sys_ready.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.s_axis_tready.value) and not int(dut.txq_ready.value)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.sys_ready.value = 1
    tb.source.clear()
    await tb.source.wait()
    count = len(tb.rx_frames)
    payload = random_payload(64)
    await tb.source.send(AxiStreamFrame(payload, tuser=0x80A))
    await tb.source.wait()
    await ClockCycles(dut.clk, 20)
    assert tb.rx_frames[-1] == (0x00A, 1, bytearray(payload), RXERR_NONE)
    assert len(tb.rx_frames) >= count + 1
