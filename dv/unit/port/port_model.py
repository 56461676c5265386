"""Reference model of the port MACs, written from the port specification."""

import struct
import zlib

MASK64 = (1 << 64) - 1

# receive error codes
RXERR_NONE, RXERR_FCS, RXERR_SYMBOL, RXERR_RUNT, RXERR_GIANT, RXERR_ABORT = range(6)

MIN_WIRE = 64
MAX_WIRE = 1536
MIN_GAP = 12
# receive stamp step for each XGMII lane before the start character
XGMII_LANE_NS = 0.8

# transmit header word fields
TXH_LAUNCH_EN = 1 << 40
TXH_TAG_SET = 1 << 41
TXH_TAG_KIND = 1 << 42
TXH_TC_ADD = 1 << 43
TXH_VLAN = 1 << 44

# beat fields
B_NB = 64
B_HDR = 1 << 67
B_EOF = 1 << 68
B_ERR = 69

PREAMBLE = b"\x55" * 7 + b"\xd5"
PCF_OFS_TC = 28
RTAG_CTRL_OFS = 14


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFFFFFF)


def rx_expect(wire, symbol=False):
    """Outcome of one received frame (wire bytes from DA to FCS):
    (error code, stored bytes or None)."""
    if len(wire) > MAX_WIRE:
        return RXERR_GIANT, None
    if symbol:
        return RXERR_SYMBOL, None
    if len(wire) < MIN_WIRE:
        return RXERR_RUNT, None
    if fcs(wire[:-4]) != wire[-4:]:
        return RXERR_FCS, None
    return RXERR_NONE, bytes(wire[:-4])


def xgmii_tx_gap(stored_len, dic):
    """Transmit gap in bytes after a frame that the next one follows at once,
    and the deficit idle count after it, from the table of the interface
    page. The padded length modulo 4 decides."""
    k = max(stored_len, MIN_WIRE - 4) % 4
    if k == 0:
        return MIN_GAP, dic
    if dic + k <= 3:
        return MIN_GAP - k, dic + k
    return MIN_GAP + 4 - k, dic + k - 4


def tx_beats(stored, header):
    """Transmit FIFO beats of one frame: header beat, then data beats."""
    beats = [header | B_HDR]
    for pos in range(0, len(stored), 8):
        chunk = stored[pos:pos + 8]
        word = int.from_bytes(chunk.ljust(8, b"\0"), "little")
        if pos + 8 >= len(stored):
            word |= B_EOF | ((len(chunk) % 8) << B_NB)
        beats.append(word)
    return beats


def tx_expect(stored, header, sof_local_q16):
    """Wire bytes (DA to FCS) that the transmit MAC sends for a stored
    frame, with sof_local_q16 the local time of its start in 48.16 ns."""
    data = bytearray(stored)
    vlan = 4 if header & TXH_VLAN else 0
    if header & TXH_TAG_SET:
        pos = RTAG_CTRL_OFS + vlan
        if header & TXH_TAG_KIND:
            data[pos] |= 0x80
        else:
            data[pos] &= 0x7F
    if header & TXH_TC_ADD:
        pos = PCF_OFS_TC + vlan
        value = int.from_bytes(data[pos:pos + 8], "big")
        value = (value + sof_local_q16) & MASK64
        data[pos:pos + 8] = value.to_bytes(8, "big")
    return bytes(data) + fcs(bytes(data))


class TimeBase:
    """The time base's local time and offset, and its sample broadcast.
    Local time advances by the rate (ns per core cycle, 32 fraction bits)
    at every core edge; edges fall at t0 + n * period."""

    def __init__(self, period_ps, t0_ps, local0_ns):
        self.period = period_ps
        self.t0 = t0_ps
        rate = round(period_ps * (1 << 32) / 1000)
        self.segments = [(0, local0_ns << 32, rate)]
        self.offset = 0
        self.offset_next = 0
        self.offset_eff = 0

    def _segment(self, n):
        for seg in reversed(self.segments):
            if n >= seg[0]:
                return seg
        return self.segments[0]

    def rate_at(self, n):
        return self._segment(n)[2]

    def local_q32(self, n):
        start, base, rate = self._segment(n)
        return base + (n - start) * rate

    def set_rate(self, n, rate):
        self.segments.append((n, self.local_q32(n), rate))

    def edge_index(self, t_ps):
        return round((t_ps - self.t0) / self.period)

    def local_ns(self, t_ps):
        """Local time at any instant, between edges by interpolation."""
        rel = t_ps - self.t0
        n = rel // self.period
        frac = (rel - n * self.period) / self.period
        return (self.local_q32(n) + frac * self.rate_at(n)) / 2**32

    def offset_at_local(self, local_q16):
        return self.offset_next if local_q16 >= self.offset_eff else self.offset

    def cluster_ns(self, t_ps):
        local = self.local_ns(t_ps)
        return local + to_signed(self.offset_at_local(int(local * 65536))) / 65536

    def sample(self, n):
        """Sample fields at core edge n: local, offset, next, eff, rate."""
        local = self.local_q32(n) >> 16
        cur = self.offset_at_local(local)
        return local, cur, self.offset_next, self.offset_eff, self.rate_at(n)


def to_signed(value, bits=64):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# XGMII receive: control characters and the outcomes of a frame
XGMII_IDLE = 0x07
XGMII_START = 0xFB
XGMII_TERMINATE = 0xFD
XGMII_ERROR = 0xFE
RECEIVED = "received"
DROPPED = "dropped"


def xgmii_rx_outcomes(lanes):
    """Outcomes of the frames in a stream of XGMII receive lanes, from the
    receive rules of the XGMII ports. lanes holds (byte, control) pairs,
    lane i of word w at index 8w + i. Every frame starts with a start
    character in lane 0 or lane 4 and a good preamble. Returns one entry a
    frame: (start index, wire bytes, error code, stored bytes or None,
    allowed results), the results being RECEIVED and DROPPED (whole,
    counted RX_DROP)."""
    frames = []
    previous = None
    pos = 0
    while pos < len(lanes):
        byte, control = lanes[pos]
        if not (control and byte == XGMII_START):
            pos += 1
            continue
        assert pos % 4 == 0, f"start character at {pos} is not in lane 0 or lane 4"
        assert lanes[pos + 1:pos + 8] == [(0x55, 0)] * 6 + [(0xD5, 0)], f"preamble at {pos}"
        end = pos + 8
        while end < len(lanes) and not lanes[end][1]:
            end += 1
        data = bytes(b for b, _ in lanes[pos + 8:end])
        end_byte = lanes[end][0] if end < len(lanes) else None
        cut = end_byte == XGMII_START and end % 4 == 0
        err, stored = rx_expect(data, symbol=end_byte != XGMII_TERMINATE)
        frames.append((pos, data, err, stored, xgmii_rx_allowed(previous, pos)))
        previous = (end, cut, len(data))
        pos = end if cut else end + 1
    return frames


def xgmii_rx_allowed(previous, start):
    """Allowed results of a frame that starts at index start, after the
    frame before ended at index previous[0] (previous[1]: by a start)
    holding previous[2] bytes after its delimiter."""
    if previous is None:
        return {RECEIVED}
    end, cut, length = previous
    either = {RECEIVED, DROPPED}
    if length <= 4:
        return either
    if cut or start - end >= 5:
        return {RECEIVED}
    word = start // 8
    if start % 8 == 4 and end // 8 == word:
        return {RECEIVED}
    if start % 8 == 0 and end // 8 == word - 1 and end % 8 >= 4:
        return either
    raise ValueError(f"frame at {start}: the receive rules do not cover a gap of {start - end} bytes")


def xgmii_lanes(frames, tail_idle=8):
    """Lanes of frames placed at given start indices: frames holds (start
    index, wire bytes, end character) with the end character None for a
    frame cut by the next start. Idle fills the rest."""
    total = max(start + 8 + len(data) + 1 for start, data, _ in frames) + tail_idle
    total += -total % 8
    lanes = [(XGMII_IDLE, 1)] * total
    for start, data, end in frames:
        lanes[start:start + 8] = [(XGMII_START, 1)] + [(0x55, 0)] * 6 + [(0xD5, 0)]
        lanes[start + 8:start + 8 + len(data)] = [(b, 0) for b in data]
        if end is not None:
            lanes[start + 8 + len(data)] = (end, 1)
    return lanes


def xgmii_words(lanes):
    """(rxd, rxc) words of a lane list whose length is a multiple of 8."""
    words = []
    for w in range(0, len(lanes), 8):
        word = lanes[w:w + 8]
        words.append((sum(b << (8 * k) for k, (b, _) in enumerate(word)),
                      sum(c << k for k, (_, c) in enumerate(word))))
    return words
