"""Transaction model of the lookup engine, from the unit document."""

import re
import heapq
from bisect import bisect_right
from collections import Counter, deque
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

# Policer window and summary
WINDOW = 32
RELEASE_KEPT = 31
LATE_NS = 4096
# lateness and the summary's starts are taken modulo 2^43
MOD_BITS = 43
SUMMARY_AGE_NS = 1 << 41
KEPT_SPAN_NS = 1 << 15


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


def unwrap(t, now):
    """A 48-bit time in ns as the unwrapped time nearest to now."""
    return now - sext(now - t, 48)


class Unmodelled(AssertionError):
    """The stimulus left what the model can follow."""


class FlowFrames:
    """Passed frames of one flow in start order and its summary. Frames up
    to the latest released one are folded into the TAT that they leave."""

    def __init__(self):
        self.valid = False
        self.latest = None
        self.tat = None
        self.starts = []
        # scrub step in which the summary was first found old
        self.old_since = None


class Policer:
    """Policing in start order among all passed frames of a flow, with the
    window of passed frames in lookup order and the per-flow summary of
    the frames released from it. Times are unwrapped ns.

    The order in which the scrub reads the summaries is not known here,
    only that any FLOWS steps in a row read each one once. So the model
    knows whether a scrub step clears a summary when none is old, or when
    every one was old at a step fewer than FLOWS steps back and no release
    has come since. A release that is due in any other scrub step while a
    summary waits to be cleared is left undecided."""

    def __init__(self):
        self.window = deque()
        self.flows = {}
        self.reasons = Counter()
        self.steps = 0
        # (latest, flow) of every valid summary, for finding the old ones
        self.latest_heap = []
        # (step, flow) of summaries found old, oldest first
        self.old = deque()
        self.pending = 0
        self.all_old_since = None

    def frames(self, flow):
        return self.flows.setdefault(flow, FlowFrames())

    @staticmethod
    def fresh(frames, now):
        # Starts are kept modulo 2^43, so a summary 2^42 ns old would read as
        # one ahead of local time. The scrub clears it long before that.
        if frames.valid and now - frames.latest >= 1 << (MOD_BITS - 1):
            raise Unmodelled(f"summary {now - frames.latest} ns old and not cleared")
        return frames.valid and now - frames.latest < SUMMARY_AGE_NS

    @staticmethod
    def forget(frames):
        """An old summary no longer counts, nor do the frames it holds."""
        frames.starts = [s for s in frames.starts if s > frames.latest]
        frames.tat = None

    def clear(self, flow):
        frames = self.flows[flow]
        self.forget(frames)
        frames.valid = False
        frames.latest = None

    def scrub_step(self, now):
        """Returns whether the step clears a summary, or None when that
        cannot be told."""
        self.steps += 1

        # settle those that every scrub pass since has read
        while self.old and self.old[0][0] + FLOWS <= self.steps:
            since, flow = self.old.popleft()
            frames = self.flows[flow]
            if frames.old_since == since:
                frames.old_since = None
                self.pending -= 1
                self.clear(flow)

        # find the newly old
        while self.latest_heap and now - self.latest_heap[0][0] >= SUMMARY_AGE_NS:
            latest, flow = heapq.heappop(self.latest_heap)
            frames = self.flows[flow]
            if frames.valid and frames.latest == latest and frames.old_since is None:
                frames.old_since = self.steps
                self.old.append((self.steps, flow))
                self.pending += 1
        if self.pending == FLOWS and self.all_old_since is None:
            self.all_old_since = self.steps

        if not self.pending:
            self.all_old_since = None
            return False
        if self.all_old_since is not None and self.steps < self.all_old_since + FLOWS:
            return True
        return None

    def release(self, now):
        flow, start = self.window.popleft()
        frames = self.frames(flow)
        if not self.fresh(frames, now):
            if frames.valid:
                self.forget(frames)
            frames.latest = start
        elif start > frames.latest:
            frames.latest = start
        frames.valid = True
        if frames.old_since is not None:
            frames.old_since = None
            self.pending -= 1
        # The step that reads this summary may now leave it, so the rest
        # of the pass is no longer one of clears only.
        self.all_old_since = None
        heapq.heappush(self.latest_heap, (frames.latest, flow))

    def slot(self, now3, now4, flow=None, t=None, scrub=False):
        """Release step of a slot, with the flow and start of the slot's
        policed lookup. now3 and now4 are the local time of the slot's
        third and fourth cycle. Returns the number of entries kept before
        it and whether the oldest one was released."""
        clears = self.scrub_step(now4) if scrub else False
        kept = len(self.window)
        for entry_flow, start in self.window:
            if abs(now4 - start) >= KEPT_SPAN_NS:
                raise Unmodelled(f"kept start {start} of flow {entry_flow} is {now4 - start} ns "
                                 f"from local time {now4}, beyond its 16 bits")
        if not kept:
            return kept, False
        head_flow, head_start = self.window[0]
        due = kept >= RELEASE_KEPT or now4 - head_start >= LATE_NS
        if not due:
            return kept, False
        if flow is not None and head_flow == flow and head_start > t:
            self.reasons["held"] += 1
            return kept, False
        if clears is None:
            raise Unmodelled(f"release due at local time {now4} in a scrub step that may "
                             "clear a summary")
        if clears:
            self.reasons["held by a clear"] += 1
            return kept, False
        self.release(now4)
        return kept, True

    def judge(self, flow, t, now, gap, tau, kept, released):
        """Verdict of a frame at t, with now the local time of the slot's
        third cycle; a passed frame goes into the window."""
        frames = self.frames(flow)
        fresh = self.fresh(frames, now)
        if frames.valid and not fresh:
            self.forget(frames)
        if sext(now - t, MOD_BITS) >= LATE_NS:
            stale = "late"
        elif fresh and t < frames.latest:
            stale = "before released"
        elif kept >= WINDOW and not released:
            stale = "window full"
        else:
            stale = None
        if stale:
            # with a gap of zero it passes, and is not kept
            self.reasons[stale] += 1
            return gap == 0

        # fold the released part
        while fresh and frames.starts and frames.starts[0] <= frames.latest:
            start = frames.starts.pop(0)
            frames.tat = start + gap if frames.tat is None else max(start, frames.tat) + gap

        # the whole rule with the frame in its place
        place = bisect_right(frames.starts, t)
        tat = frames.tat
        for start in frames.starts[:place] + [t] + frames.starts[place:]:
            if tat is not None and start + tau < tat:
                self.reasons["rule"] += 1
                return False
            tat = start + gap if tat is None else max(start, tat) + gap
        self.reasons["passed"] += 1
        frames.starts.insert(place, t)
        self.window.append((flow, t))
        assert len(self.window) <= WINDOW
        return True


class ClsModel:
    def __init__(self):
        self.banks = [[[0] * 4 for _ in range(256)] for _ in range(2)]
        self.cam = [0] * 8
        self.flows = {}
        self.policer = Policer()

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

    def other_slot(self, now3, now4, scrub=False):
        """A command slot or a scrub step, which release like a lookup of
        no flow unless the step clears a summary."""
        self.policer.slot(now3, now4, scrub=scrub)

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

    def lookup(self, req, cfg, tb):
        """Returns (lkr fields, cev (code, index) or None, eev (code, port, flow) or None).
        tb["local3"] and tb["local"] are the local time in ns of the slot's third
        and fourth cycle, unwrapped."""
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
        policed = enabled and not old and flow_ok and ecls == RC
        now = tb["local3"]
        t = unwrap(req["ts"] >> 16, now)
        kept, released = self.policer.slot(now, tb["local"], flow if policed else None, t)
        if policed:
            gap = field(FE_RC, fe, "gap")
            tau = (max(field(FE_RC, fe, "burst"), 1) - 1) * gap
            if not self.policer.judge(flow, t, now, gap, tau, kept, released):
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
