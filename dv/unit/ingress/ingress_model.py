"""What the ingress must make of a received frame, from the specification."""

MIN_STORED, MAX_STORED = 60, 1532
ETYPE_VLAN = 0x8100
CLASS_BE, CLASS_RC, CLASS_TT, CLASS_PCF = 0, 1, 2, 3

# Counter codes
RX_OK, RX_FCS, RX_SYMBOL, RX_RUNT, RX_GIANT, RX_ABORT, RX_NOCELL, RX_DISABLED = range(8)
RX_DROP = 22
FLOW_MAXLEN = 8
FLOW_WINDOW, FLOW_POLICED = 12, 13
RXERR_CODES = {1: RX_FCS, 2: RX_SYMBOL, 3: RX_RUNT, 4: RX_GIANT, 5: RX_ABORT}


def fields(layout):
    """Field offsets of a packed bus from (name, width) pairs in order."""
    offsets, lsb = {}, 0
    for name, width in layout:
        offsets[name] = (lsb, width)
        lsb += width
    return offsets, lsb


LKQ, LKQ_W = fields([("port", 4), ("dmac", 48), ("vid", 12), ("vlan", 1), ("etype", 16),
                     ("rtag", 1), ("kind", 1), ("ts", 64), ("ended", 1)])
LKR, LKR_W = fields([("port", 4), ("cls", 2), ("hit", 1), ("drop", 1), ("why", 2),
                     ("mask", 11), ("race", 11), ("flow_valid", 1),
                     ("flow", 10), ("max_len", 11), ("bank", 1), ("lag", 1), ("plog", 3),
                     ("cycle", 16), ("reason", 2)])
CMQ, CMQ_W = fields([("lkr", LKR_W), ("head", 11), ("tail", 11), ("ncells", 5), ("len", 11),
                     ("vlan", 1), ("rtag", 1), ("kind", 1), ("seq", 16), ("period", 8),
                     ("ts", 64), ("pcf_type", 4), ("sender", 8), ("icycle", 32),
                     ("membership", 32), ("priority", 8), ("domain", 8), ("tc", 64)])
CEV, CEV_W = fields([("code", 5), ("index", 10), ("value", 16)])


def unpack(word, layout):
    return {k: (word >> lsb) & ((1 << w) - 1) for k, (lsb, w) in layout.items()}


def pack(values, layout):
    word = 0
    for k, v in values.items():
        lsb, w = layout[k]
        word |= (v & ((1 << w) - 1)) << lsb
    return word


def be(data, start, count):
    return int.from_bytes(bytes(data[start:start + count]), "big")


def header(frame, rtag_etype, pcf_etype):
    """Lookup key and tag fields of a frame."""
    etype0 = be(frame, 12, 2)
    vlan = etype0 == ETYPE_VLAN
    vid = be(frame, 14, 2) & 0xFFF if vlan else 0
    tag = 16 if vlan else 12
    rtag = be(frame, tag, 2) == rtag_etype
    ctrl = be(frame, tag + 2, 2) if rtag else 0
    return {
        "dmac": be(frame, 0, 6), "vlan": int(vlan), "vid": vid, "rtag": int(rtag),
        "etype": be(frame, tag + 6, 2) if rtag else be(frame, tag, 2),
        "kind": (ctrl >> 15) & 1 if rtag else 0,
        "seq": be(frame, tag + 4, 2) if rtag else 0, "period": ctrl & 0xFF,
        "pcf": etype0 == pcf_etype,
    }


def stored(frame, ts, pcf_etype):
    """Bytes as written into the buffer: the transparent clock of a PCF has
    the receive time taken off."""
    data = bytearray(frame)
    if be(frame, 12, 2) == pcf_etype and len(frame) >= 36:
        tc = (be(frame, 28, 8) - ts) & ((1 << 64) - 1)
        data[28:36] = tc.to_bytes(8, "big")
    return bytes(data)


def pcf_fields(frame):
    t = frame[24] if len(frame) > 24 else 0
    return {
        "pcf_type": t if t < 16 else 0, "sender": frame[25] if len(frame) > 25 else 0,
        "icycle": be(frame, 14, 4), "membership": be(frame, 18, 4),
        "priority": frame[22] if len(frame) > 22 else 0,
        "domain": frame[23] if len(frame) > 23 else 0, "tc": be(frame, 28, 8),
    }


def verdict(length, err, lkr, truncated_class=None):
    """Counter event (code, index) of a frame, or RX_OK."""
    if err:
        return RXERR_CODES.get(err, RX_ABORT), None
    if length > MAX_STORED:
        return RX_GIANT, None
    if length < MIN_STORED:
        return RX_RUNT, None
    if lkr["drop"]:
        # window and policer drops are counted by the lookup engine
        # and a drop without a reason is counted as a dropped frame
        code = {0: RX_DROP, 1: None, 2: None, 3: RX_DISABLED}[lkr["why"]]
        return code, None if code == RX_DROP else lkr["flow"]
    if lkr["flow_valid"] and length > lkr["max_len"]:
        return FLOW_MAXLEN, lkr["flow"]
    if truncated_class is not None:
        return RX_NOCELL, truncated_class
    return RX_OK, None


def cells_of(length):
    return (length + 63) // 64


# Latency tier of a buffer write
TIER_NONE, TIER_LAST, TIER_URGENT = 0, 1, 2


def write_tiers(length, cls):
    """Tier of each word write of a stored frame whose class is known
    before its last write: only the last write is raised, TT and PCF to the
    top tier."""
    words = (length + 31) // 32
    last = TIER_URGENT if cls in (CLASS_TT, CLASS_PCF) else TIER_LAST
    return [TIER_NONE] * (words - 1) + [last]
