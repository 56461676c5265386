"""Transaction model of the lookup engine, from the unit document."""

import re
from pathlib import Path

INCLUDE = Path(__file__).resolve().parents[3] / "rtl" / "include"


def read_localparams(*names):
    """Evaluate the localparams of the shared include files."""
    values = {}
    for name in names:
        for line in (INCLUDE / name).read_text().splitlines():
            m = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
            if not m:
                continue
            expr = re.sub(r"\d+'[dD](\d+)", r"\1", m.group(2))
            expr = re.sub(r"\d+'[hH]([0-9a-fA-F]+)", r"0x\1", expr)
            expr = re.sub(r"\d+'[bB]([01]+)", r"0b\1", expr)
            values[m.group(1)] = eval(expr, {}, dict(values))
    return values


P = read_localparams("als_params.vh", "als_frame.vh", "als_if.vh", "als_events.vh")

# Hash entry and flow entry fields, from the tables of the document
HE = dict(dmac=(0, 48), vid=(48, 12), valid=(60, 1), cls=(61, 2), mask=(63, 11),
          flow_valid=(74, 1), flow=(75, 10), reason=(85, 2), loc=(96, 12))
HE_W = 87
FE_TT = dict(max_len=(0, 11), win_start=(11, 32), win_end=(43, 32), log2=(75, 3),
             lag=(78, 1), tt_mask=(79, 11), race_mask=(90, 11), reserved=(101, 11))
FE_RC = dict(max_len=(0, 11), gap=(11, 32), burst=(43, 8))
FE_W = 112

OK, NOT_FOUND, FULL, ERROR = 0, 1, 2, 3
READ, WRITE, INSERT, DELETE, SEARCH = 0, 1, 2, 3, 4
TBL_HASH, TBL_FLOW = 0, 1
BE, RC, TT, PCF = 0, 1, 2, 3
HOST = 10
CAM_BASE = 2048
FLOWS = 1024
NS_MOD = 1 << 48
# Arrival cycles told apart: the current one and the three before it
ARRIVAL_CYCLES = 4

# Policer scrub: at least one slot in SCRUB_SHARE, and a due step waits at
# most two slots behind 10G requests
SCRUB_SHARE = 16
SCRUB_SLOTS_MAX = SCRUB_SHARE + 2


def pack(layout, **fields):
    word = 0
    for name, value in fields.items():
        lsb, width = layout[name]
        assert 0 <= value < (1 << width), (name, value)
        word |= value << lsb
    return word


def field(layout, word, name):
    lsb, width = layout[name]
    return (word >> lsb) & ((1 << width) - 1)


def rotl8(b, n):
    return ((b << n) | (b >> (8 - n))) & 0xFF if n else b


def hash_key(dmac, vid):
    return (vid << 48) | dmac


def h0(key):
    out = 0
    for i in range(8):
        out ^= (key >> (8 * i)) & 0xFF
    return out


def h1(key):
    out = 0
    for i in range(8):
        out ^= rotl8((key >> (8 * i)) & 0xFF, i)
    return out


def colliding_deltas():
    """Key changes in DMAC bytes 0 to 2 that leave both bucket numbers alone."""
    deltas = []
    for d0 in range(256):
        for d1 in range(256):
            d2 = d0 ^ d1
            if d0 ^ rotl8(d1, 1) ^ rotl8(d2, 2) == 0 and (d0 or d1):
                deltas.append(d0 | (d1 << 8) | (d2 << 16))
    return deltas


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def before(a, b):
    """a is before b, in ns modulo 2^48"""
    return (a - b) % NS_MOD >= NS_MOD >> 1


def later(a, b):
    return b % NS_MOD if before(a, b) else a % NS_MOD


class ClsModel:
    def __init__(self):
        self.banks = [[[0] * 4 for _ in range(256)] for _ in range(2)]
        self.cam = [0] * 8
        self.flows = {}
        self.police = {}

    # Hash table -----------------------------------------------------
    def places(self, key):
        b0, b1 = h0(key), h1(key)
        out = []
        for way in range(4):
            out.append((b0 << 2 | way, ("bank", 0, b0, way)))
        for way in range(4):
            out.append((1 << 10 | b1 << 2 | way, ("bank", 1, b1, way)))
        for j in range(8):
            out.append((CAM_BASE + j, ("cam", j)))
        return out

    def get(self, where):
        if where[0] == "bank":
            return self.banks[where[1]][where[2]][where[3]]
        return self.cam[where[1]]

    def put(self, where, entry):
        if where[0] == "bank":
            self.banks[where[1]][where[2]][where[3]] = entry
        else:
            self.cam[where[1]] = entry

    @staticmethod
    def index_place(index):
        if index < CAM_BASE:
            return ("bank", index >> 10 & 1, index >> 2 & 0xFF, index & 3)
        return ("cam", index - CAM_BASE)

    def find(self, key):
        for index, where in self.places(key):
            entry = self.get(where)
            if field(HE, entry, "valid") and entry & ((1 << 60) - 1) == key:
                return index, where, entry
        return None

    def command(self, target, op, addr, wdata):
        """Returns (status, rdata, hash_full_event)."""
        if target == TBL_FLOW:
            if addr >= 2048 or op not in (READ, WRITE):
                return ERROR, 0, False
            if op == WRITE:
                self.flows[addr] = wdata & ((1 << FE_W) - 1)
                return OK, 0, False
            return OK, self.flows.get(addr, 0), False
        loc = lambda i: i << HE["loc"][0]
        key = wdata & ((1 << 60) - 1)
        if op in (READ, WRITE):
            if addr > CAM_BASE + 7:
                return ERROR, 0, False
            where = self.index_place(addr)
            if op == READ:
                return OK, self.get(where) | loc(addr), False
            self.put(where, wdata & ((1 << HE_W) - 1))
            return OK, loc(addr), False
        found = self.find(key)
        if op == SEARCH:
            return (OK, found[2] | loc(found[0]), False) if found else (NOT_FOUND, 0, False)
        if op == DELETE:
            if not found:
                return NOT_FOUND, 0, False
            self.put(found[1], found[2] & ~(1 << HE["valid"][0]))
            return OK, found[2] | loc(found[0]), False
        if op == INSERT:
            entry = (wdata & ((1 << HE_W) - 1)) | (1 << HE["valid"][0])
            if found:
                self.put(found[1], entry)
                return OK, loc(found[0]), False
            b0, b1 = h0(key), h1(key)
            used0 = sum(field(HE, e, "valid") for e in self.banks[0][b0])
            used1 = sum(field(HE, e, "valid") for e in self.banks[1][b1])
            if used0 < 4 and used0 <= used1:
                way = [field(HE, e, "valid") for e in self.banks[0][b0]].index(0)
                self.banks[0][b0][way] = entry
                return OK, loc(b0 << 2 | way), False
            if used1 < 4:
                way = [field(HE, e, "valid") for e in self.banks[1][b1]].index(0)
                self.banks[1][b1][way] = entry
                return OK, loc(1 << 10 | b1 << 2 | way), False
            for j in range(8):
                if not field(HE, self.cam[j], "valid"):
                    self.cam[j] = entry
                    return OK, loc(CAM_BASE + j), False
            return FULL, 0, True
        return ERROR, 0, False

    # Lookup -----------------------------------------------------------
    @staticmethod
    def arrival(ts, tb):
        """Arrival cycle, offset in ns within it, far flag, bank and old flag.
        The cycle is the latest of N to N - 3 whose start is not after the
        frame's; an older frame keeps N - 3 and is old."""
        a = (ts + tb["offset"]) % (1 << 64)
        diff = sext(a - tb["cycle_start"], 64)
        for back in range(ARRIVAL_CYCLES):
            d = diff + back * (tb["icycle_len"] << 16)
            if d >= 0:
                break
        old = d < 0
        c = (tb["cycle_num"] - back) % (1 << 32)
        far = d >= (1 << 48)
        dist = (tb["switch_cycle"] - c) % (1 << 32)
        bank = tb["bank_active"] ^ (1 if 1 <= dist <= 256 else 0)
        return c, d >> 16, far, bank, old

    def police_conforms(self, flow, t, gap, tau):
        """Policing rule of the interface specification. The state keeps the
        flow's two latest passed frames in start order, starts S0 < S1 and
        the TAT that each one leaves, T0 and T1; S0 is None until a second
        frame has passed. Times are ns modulo 2^48."""
        state = self.police.get(flow)
        if state is None:
            self.police[flow] = dict(s0=None, t0=None, s1=t, t1=(t + gap) % NS_MOD)
            return True
        s0, t0, s1, t1 = state["s0"], state["t0"], state["s1"], state["t1"]
        if not before(t, s1):
            passed = not before(t + tau, t1)
            if passed or gap == 0:
                self.police[flow] = dict(s0=s1, t0=t1, s1=t, t1=(later(t, t1) + gap) % NS_MOD)
        elif s0 is None or not before(t, s0):
            base = t if s0 is None else later(t, t0)
            passed = (s0 is None or not before(t + tau, t0)) and \
                not before(s1 + tau, base + gap)
            if passed or gap == 0:
                t0 = (base + gap) % NS_MOD
                self.police[flow] = dict(s0=t, t0=t0, s1=s1, t1=(later(s1, t0) + gap) % NS_MOD)
        else:
            passed = False
        # with a gap of zero every frame passes; one before S0 leaves the state
        return passed or gap == 0

    def police_scrub(self, flow, now_ns):
        """The scrub clears a state whose T1 lies 2^46 ns or more from the
        local start of the current cycle. The model clears it at the next
        lookup of the flow, and the tests give the scrub time to get there."""
        state = self.police.get(flow)
        if state is not None and abs(sext(now_ns - state["t1"], 48)) >= (1 << 46):
            del self.police[flow]

    def lookup(self, req, cfg, tb):
        """Returns (lkr fields, cev (code, index) or None, eev (code, port, flow) or None)."""
        port = req["port"]
        vid = req["vid"] if req["vlan"] else 0
        key = hash_key(req["dmac"], vid)
        found = self.find(key)
        hit = found is not None
        entry = found[2] if hit else 0
        c, d_ns, far, bank, old = self.arrival(req["ts"], tb)
        enabled = cfg["port_en"] >> port & 1
        pcf = req["etype"] == cfg["pcf_etype"]
        local = req["dmac"] == cfg["switch_mac"]
        ecls = field(HE, entry, "cls")
        flow_ok = (hit and field(HE, entry, "flow_valid") and not pcf and not local
                   and ecls in (TT, RC))
        flow = field(HE, entry, "flow") if flow_ok else 0
        out = dict(port=port, cls=BE, hit=int(hit), drop=0, why=0, mask=0, race=0,
                   flow_valid=0, flow=0, max_len=1532, bank=bank, lag=0, log2=0,
                   cycle=c & 0xFFFF, reason=0)
        cev = eev = None
        fe = self.flows.get(bank << 10 | flow, 0)
        if pcf:
            out["cls"] = PCF
            if hit:
                out["mask"] = field(HE, entry, "mask")
                out["reason"] = field(HE, entry, "reason")
            if cfg["pcf_to_host"]:
                out["mask"] |= 1 << HOST
                out["reason"] = 2
        elif local:
            out["mask"] = 1 << HOST
            out["reason"] = 1
        elif hit:
            out["mask"] = field(HE, entry, "mask")
            out["reason"] = field(HE, entry, "reason")
            if ecls == RC or (ecls == TT and field(HE, entry, "flow_valid")):
                out["cls"] = ecls
            if flow_ok and ecls == TT:
                out["mask"] = field(FE_TT, fe, "tt_mask")
                out["race"] = field(FE_TT, fe, "race_mask") & ~cfg["port_es"]
                out["lag"] = field(FE_TT, fe, "lag")
                out["log2"] = field(FE_TT, fe, "log2")
            if flow_ok:
                out["flow_valid"] = 1
                out["flow"] = flow
                out["max_len"] = field(FE_TT, fe, "max_len")
        else:
            out["mask"] = cfg["flood"][port] & ~(1 << port)
            if enabled and not old:
                cev = (P["CEV_LOOKUP_MISS"], port)
        for name in ("mask", "race"):
            out[name] &= cfg["port_en"]

        if not enabled:
            out["drop"], out["why"] = 1, P["LKR_DROP_DISABLED"]
        elif old:
            out["drop"], out["why"] = 1, P["LKR_DROP_NONE"]
        elif flow_ok and ecls == TT and not req["kind"]:
            k = field(FE_TT, fe, "log2")
            offset = d_ns + (c % (1 << k)) * tb["icycle_len"]
            start, end = field(FE_TT, fe, "win_start"), field(FE_TT, fe, "win_end")
            if start <= end:
                inside = start <= offset <= end
            else:
                inside = offset >= start or offset <= end
            inside = inside and not far and offset < (1 << 32)
            if not inside:
                out["drop"], out["why"] = 1, P["LKR_DROP_WINDOW"]
                cev = (P["CEV_FLOW_WINDOW"], flow)
                eev = (P["EEV_WINDOW"], port, flow)
        elif flow_ok and ecls == RC:
            t = req["ts"] >> 16
            gap = field(FE_RC, fe, "gap")
            tau = (max(field(FE_RC, fe, "burst"), 1) - 1) * gap
            self.police_scrub(flow, ((tb["cycle_start"] - tb["offset"]) >> 16) % NS_MOD)
            if not self.police_conforms(flow, t, gap, tau):
                out["drop"], out["why"] = 1, P["LKR_DROP_POLICED"]
                cev = (P["CEV_FLOW_POLICED"], flow)
                eev = (P["EEV_POLICED"], port, flow)
        return out, cev, eev


def lookup_request_pack(req):
    word = req["port"] << P["LKQ_PORT_LSB"]
    word |= req["dmac"] << P["LKQ_DMAC_LSB"]
    word |= req["vid"] << P["LKQ_VID_LSB"]
    word |= req["vlan"] << P["LKQ_VLAN_BIT"]
    word |= req["etype"] << P["LKQ_ETYPE_LSB"]
    word |= req.get("rtag", 1) << P["LKQ_RTAG_BIT"]
    word |= req["kind"] << P["LKQ_KIND_BIT"]
    word |= req["ts"] << P["LKQ_TS_LSB"]
    word |= req.get("ended", 0) << P["LKQ_ENDED_BIT"]
    return word


def lookup_result_unpack(word):
    def get(lsb, width):
        return (word >> P[lsb]) & ((1 << width) - 1)
    return dict(
        port=get("LKR_PORT_LSB", P["PORT_W"]), cls=get("LKR_CLASS_LSB", P["CLASS_W"]),
        hit=get("LKR_HIT_BIT", 1), drop=get("LKR_DROP_BIT", 1),
        why=get("LKR_DROP_WHY_LSB", 2), mask=get("LKR_MASK_LSB", 11),
        race=get("LKR_RACE_MASK_LSB", 11),
        flow_valid=get("LKR_FLOW_VALID_BIT", 1), flow=get("LKR_FLOW_LSB", P["FLOW_W"]),
        max_len=get("LKR_MAX_LEN_LSB", P["LEN_W"]), bank=get("LKR_BANK_BIT", 1),
        lag=get("LKR_LAG_BIT", 1), log2=get("LKR_PERIOD_LOG2_LSB", 3),
        cycle=get("LKR_CYCLE_LSB", 16), reason=get("LKR_HOST_REASON_LSB", 2))


def counter_event_unpack(word):
    return ((word >> P["CEV_CODE_LSB"]) & 0x1F, (word >> P["CEV_INDEX_LSB"]) & 0x3FF,
            (word >> P["CEV_VALUE_LSB"]) & 0xFFFF)


def error_event_unpack(word):
    return ((word >> P["EEV_CODE_LSB"]) & 0xF, (word >> P["EEV_PORT_LSB"]) & 0xF,
            (word >> P["EEV_FLOW_LSB"]) & 0x3FF)
