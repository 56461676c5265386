"""Frame layouts of the switch: building, parsing and the transmit rewrites."""

import struct
import zlib

from vh import P

BROADCAST = bytes([0xFF] * 6)


def mac(text_or_int):
    if isinstance(text_or_int, (bytes, bytearray)):
        return bytes(text_or_int)
    if isinstance(text_or_int, int):
        return text_or_int.to_bytes(6, "big")
    return bytes(int(x, 16) for x in text_or_int.split(":"))


def fcs(data):
    return struct.pack("<L", zlib.crc32(bytes(data)))


def build(dst, src, etype=0x0800, payload=b"", vid=None, pcp=0, tag=None,
          rtag_etype=P["ETYPE_RTAG_DEFAULT"], length=None):
    """Stored frame bytes (no FCS). tag = (kind, period, seq) adds a
    redundancy tag after the source MAC or the VLAN tag. length pads or
    trims the stored length."""
    out = bytearray(mac(dst) + mac(src))
    if vid is not None:
        out += struct.pack(">HH", P["ETYPE_VLAN"], (pcp << 13) | (vid & 0xFFF))
    if tag is not None:
        kind, period, seq = tag
        ctrl = (kind << P["RTAG_CTRL_KIND_BIT"]) | (period & 0xFF)
        out += struct.pack(">HHH", rtag_etype, ctrl, seq & 0xFFFF)
    out += struct.pack(">H", etype)
    out += bytes(payload)
    want = P["MIN_FRAME_STORED"] if length is None else length
    if len(out) < want:
        out += bytes(want - len(out))
    elif length is not None:
        out = out[:length]
    return bytes(out)


def filler(seed, n):
    """Deterministic payload bytes for frame number seed."""
    return bytes((seed * 131 + i * 7 + (seed >> 8)) & 0xFF for i in range(n))


def pcf(src, icycle=0, membership=0, priority=0, domain=0, ptype=3, sender=0,
        tc=0, dst="ff:ff:ff:ff:ff:ff", etype=P["ETYPE_PCF_DEFAULT"]):
    out = bytearray(P["PCF_LEN"])
    out[0:6] = mac(dst)
    out[6:12] = mac(src)
    struct.pack_into(">H", out, P["OFS_ETYPE"], etype)
    struct.pack_into(">I", out, P["PCF_OFS_ICYCLE"], icycle & 0xFFFFFFFF)
    struct.pack_into(">I", out, P["PCF_OFS_MEMBERSHIP"], membership & 0xFFFFFFFF)
    out[P["PCF_OFS_PRIORITY"]] = priority & 0xFF
    out[P["PCF_OFS_DOMAIN"]] = domain & 0xFF
    out[P["PCF_OFS_TYPE"]] = ptype & 0xFF
    out[P["PCF_OFS_SENDER"]] = sender & 0xFF
    struct.pack_into(">Q", out, P["PCF_OFS_TC"], tc & (2**64 - 1))
    return bytes(out)


class Parsed:
    __slots__ = ("dmac", "smac", "vlan", "vid", "etype", "rtag", "kind", "period",
                 "seq", "tag_ofs", "inner_etype")

    def __repr__(self):
        return (f"Parsed(dmac={self.dmac:012x} vid={self.vid} etype={self.etype:04x} "
                f"rtag={self.rtag} kind={self.kind} period={self.period} seq={self.seq})")


def parse(data, rtag_etype=P["ETYPE_RTAG_DEFAULT"]):
    p = Parsed()
    p.dmac = int.from_bytes(data[0:6], "big")
    p.smac = int.from_bytes(data[6:12], "big")
    ofs = P["OFS_ETYPE"]
    etype = int.from_bytes(data[ofs:ofs + 2], "big")
    p.vlan = etype == P["ETYPE_VLAN"]
    p.vid = 0
    if p.vlan:
        p.vid = int.from_bytes(data[ofs + 2:ofs + 4], "big") & 0xFFF
        ofs += P["VLAN_BYTES"]
        etype = int.from_bytes(data[ofs:ofs + 2], "big")
    p.rtag = etype == rtag_etype
    p.kind = 0
    p.period = 0
    p.seq = 0
    p.tag_ofs = ofs if p.rtag else None
    p.inner_etype = etype
    if p.rtag:
        ctrl = int.from_bytes(data[ofs + 2:ofs + 4], "big")
        p.kind = (ctrl >> P["RTAG_CTRL_KIND_BIT"]) & 1
        p.period = ctrl & 0xFF
        p.seq = int.from_bytes(data[ofs + 4:ofs + 6], "big")
        p.inner_etype = int.from_bytes(data[ofs + 6:ofs + 8], "big")
    p.etype = etype
    return p


def set_kind(data, kind, rtag_etype=P["ETYPE_RTAG_DEFAULT"]):
    p = parse(data, rtag_etype)
    if not p.rtag:
        return bytes(data)
    out = bytearray(data)
    pos = p.tag_ofs + P["RTAG_OFS_CTRL"]
    out[pos] = (out[pos] & 0x7F) | (kind << 7)
    return bytes(out)


def tc_field(data):
    return struct.unpack_from(">Q", data, P["PCF_OFS_TC"])[0]


def tc_add(data, delta):
    """Add a 48.16 value to the transparent-clock field, modulo 2^64."""
    out = bytearray(data)
    struct.pack_into(">Q", out, P["PCF_OFS_TC"], (tc_field(data) + delta) % 2**64)
    return bytes(out)


def cells(length):
    return -(-length // P["CELL_BYTES"])
