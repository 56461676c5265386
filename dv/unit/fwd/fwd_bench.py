"""Testbench for the commit stage and queues: the ingress ports, buffer
manager, schedule engine, egress and register block as models, and every
result checked against FwdModel."""

from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from fwd_fields import P, get, put
from fwd_model import PORTS, Commit, Config, Event, FwdModel

CMQ_W = P["CMQ_W"]
QE_W = P["QE_W"]
LKR = P["CMQ_LKR_LSB"]


def encode_commit(r):
    w = 0
    w = put(w, LKR + P["LKR_PORT_LSB"], P["PORT_W"], r.port)
    w = put(w, LKR + P["LKR_CLASS_LSB"], P["CLASS_W"], r.cls)
    w = put(w, LKR + P["LKR_DROP_BIT"], 1, int(r.drop))
    w = put(w, LKR + P["LKR_MASK_LSB"], PORTS, r.mask)
    w = put(w, LKR + P["LKR_RACE_MASK_LSB"], PORTS, r.race)
    w = put(w, LKR + P["LKR_FLOW_VALID_BIT"], 1, int(r.flow_valid))
    w = put(w, LKR + P["LKR_FLOW_LSB"], P["FLOW_W"], r.flow)
    w = put(w, LKR + P["LKR_MAX_LEN_LSB"], P["LEN_W"], r.max_len)
    w = put(w, LKR + P["LKR_LAG_BIT"], 1, r.lag)
    w = put(w, LKR + P["LKR_PERIOD_LOG2_LSB"], 3, r.plog2)
    w = put(w, LKR + P["LKR_HOST_REASON_LSB"], 2, r.reason)
    w = put(w, P["CMQ_HEAD_LSB"], P["CELL_W"], r.head)
    w = put(w, P["CMQ_TAIL_LSB"], P["CELL_W"], r.tail)
    w = put(w, P["CMQ_NCELLS_LSB"], P["FRAME_CELLS_W"], r.ncells)
    w = put(w, P["CMQ_LEN_LSB"], P["LEN_W"], r.length)
    w = put(w, P["CMQ_VLAN_BIT"], 1, int(r.vlan))
    w = put(w, P["CMQ_RTAG_BIT"], 1, int(r.rtag))
    w = put(w, P["CMQ_KIND_BIT"], 1, r.kind)
    w = put(w, P["CMQ_SEQ_LSB"], 16, r.seq)
    w = put(w, P["CMQ_TAG_PERIOD_LSB"], 8, r.tag_period)
    w = put(w, P["CMQ_TS_LSB"], 64, r.ts)
    w = put(w, P["CMQ_PCF_TYPE_LSB"], P["PCF_TYPE_W"], r.pcf_type)
    w = put(w, P["CMQ_PCF_SENDER_LSB"], 8, r.pcf_sender)
    w = put(w, P["CMQ_PCF_ICYCLE_LSB"], 32, r.pcf_icycle)
    w = put(w, P["CMQ_PCF_MEMBERSHIP_LSB"], 32, r.pcf_membership)
    w = put(w, P["CMQ_PCF_PRIORITY_LSB"], 8, r.pcf_priority)
    w = put(w, P["CMQ_PCF_DOMAIN_LSB"], 8, r.pcf_domain)
    w = put(w, P["CMQ_PCF_TC_LSB"], 64, r.pcf_tc)
    return w


def encode_event(e):
    w = 0
    w = put(w, P["SEV_PORT_LSB"], P["PORT_W"], e.port)
    w = put(w, P["SEV_FLOW_LSB"], P["FLOW_W"], e.flow)
    w = put(w, P["SEV_KIND_BIT"], 1, int(e.release))
    w = put(w, P["SEV_CYCLE_LSB"], 16, e.cycle)
    w = put(w, P["SEV_LAUNCH_LSB"], P["LAUNCH_W"], e.launch)
    return w


def field_of(value, lsb, width):
    """Bits of a wide value that may hold unknown bits elsewhere."""
    text = str(value)
    n = len(text)
    return int(text[n - lsb - width:n - lsb], 2)


def decode_entry(v):
    return dict(head=get(v, P["QE_HEAD_LSB"], P["CELL_W"]), len=get(v, P["QE_LEN_LSB"], P["LEN_W"]),
                tag_set=get(v, P["QE_TAG_SET_BIT"], 1), kind=get(v, P["QE_TAG_KIND_BIT"], 1),
                tc_add=get(v, P["QE_TC_ADD_BIT"], 1), vlan=get(v, P["QE_VLAN_BIT"], 1),
                src=get(v, P["QE_SRC_PORT_LSB"], P["PORT_W"]), reason=get(v, P["QE_REASON_LSB"], 2))


def decode_cev(v):
    return (get(v, P["CEV_CODE_LSB"], P["CEV_CODE_W"]), get(v, P["CEV_INDEX_LSB"], P["CEV_INDEX_W"]))


def decode_eev(v):
    return (get(v, P["EEV_CODE_LSB"], P["EEV_CODE_W"]), get(v, P["EEV_PORT_LSB"], P["PORT_W"]),
            get(v, P["EEV_FLOW_LSB"], P["FLOW_W"]))


class Bench:
    """One instance per test. Inputs are driven at the falling edge and
    handshakes sampled in the read-only phase of the same cycle."""

    def __init__(self, dut, cfg=None):
        self.dut = dut
        self.cfg = cfg or Config()
        self.model = FwdModel(self.cfg)
        self.cmq = [deque() for _ in range(PORTS)]
        self.sev = deque()
        self.reference_ready = 1
        self.rel_ready = 1
        self.launch_request_ready = 1
        self.stalled = set()        # ports whose queues egress does not pop
        self.cycle_num = 0
        self.pulse = False
        self.now = 0
        self.scheduled = deque()    # (cycle, kind, object)
        self.refs = []
        self.expected_refs = []
        self.rels = []
        self.ttqs = []
        self.ev_done = []
        self.cev = []
        self.queue_full_events = 0
        self.eev = []
        self.caps = []
        self.pushes = []
        self.out = {}               # head -> references still out
        self.errors = []
        self.table_req = None
        self.table_resp = None
        self.last_pop = 0
        self.pops = []              # (cycle, queue, head)
        self.launch_request_times = []         # cycle of each launch request taken
        self.watch = set()          # queues whose head register is recorded
        self.head_seen = {}         # (queue, head) -> first cycle at the head

    # setup
    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 2, unit="ns").start())
        d.rst_n.value = 0
        self._drive_idle()
        self._drive_cfg()
        for _ in range(3):
            await RisingEdge(d.clk)
        d.rst_n.value = 1
        cocotb.start_soon(self._loop())
        for _ in range(2000):
            await RisingEdge(d.clk)
            if d.init_done.value == 1:
                break
        assert d.init_done.value == 1, "init_done never rose"

    def _drive_idle(self):
        d = self.dut
        d.commit_request_valid.value = 0
        d.commit_request_data.value = 0
        d.schedule_event_valid.value = 0
        d.schedule_event_data.value = 0
        d.reference_ready.value = 1
        d.rel_ready.value = 1
        d.launch_request_ready.value = 1
        d.queue_pop_valid.value = 0
        d.queue_pop_index.value = 0
        d.tb_cycle_num.value = 0
        d.tb_cycle_pulse.value = 0
        d.table_req_valid.value = 0
        d.table_req_target.value = 0
        d.table_req_op.value = 0
        d.table_req_addr.value = 0
        d.table_req_wdata.value = 0

    def _drive_cfg(self):
        d, c = self.dut, self.cfg
        d.cfg_port_es.value = c.es
        d.cfg_port_hold.value = c.hold
        d.cfg_seq_window.value = c.window
        d.cfg_seq_resync.value = c.resync
        d.cfg_pool_rsv_pcf.value = c.rsv_pcf
        d.cfg_pool_rsv_race.value = c.rsv_race
        d.cfg_sync_en.value = int(c.sync_en)
        d.host_pcf_room.value = int(c.host_pcf_room)
        lim = 0
        for q, v in enumerate(c.qlim):
            lim |= v << (12 * q)
        d.cfg_qlim_cells.value = lim

    def set_qlim(self, queue, cells):
        self.cfg.qlim[queue] = cells
        self._drive_cfg()

    # stimulus
    def commit_batch(self, reqs):
        for r in reqs:
            self.cmq[r.port].append(r)

    def event(self, e):
        self.sev.append(e)

    def set_cycle(self, n, pulse=False):
        self.cycle_num = n
        self.pulse = pulse

    async def idle(self, cycles=12):
        """Wait until every request has been taken and the pipeline is
        quiet for the given number of cycles."""
        quiet = 0
        for _ in range(200000):
            await RisingEdge(self.dut.clk)
            busy = (any(self.cmq) or self.sev or self.scheduled or self.table_req
                    or self.now - self.last_pop < 3)
            quiet = 0 if busy else quiet + 1
            if quiet >= cycles:
                return
        raise AssertionError("testbench never went quiet")

    async def sweep(self, cycle):
        """Start a sweep pass at integration cycle `cycle` and let it end."""
        await self.idle()
        self.set_cycle(cycle, pulse=True)
        await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        self.model.sweep(cycle)
        for _ in range(1100):
            await RisingEdge(self.dut.clk)
        await self.idle()

    async def table(self, op, addr, wdata=0):
        self.table_req = (op, addr, wdata)
        self.table_resp = None
        while self.table_resp is None:
            await RisingEdge(self.dut.clk)
        return self.table_resp

    # per-cycle loop
    async def _loop(self):
        d = self.dut
        table_sent = False
        while True:
            await FallingEdge(d.clk)
            self.now += 1
            self.model.tick()
            # model operations reach their admission stage two cycles
            # after they start, and pops of that cycle count after them; a
            # commit starts one cycle after its handshake, an event in it
            while self.scheduled and self.scheduled[0][0] <= self.now:
                _, kind, obj = self.scheduled.popleft()
                if kind == "commit":
                    count = self.model.commit(obj, self.cycle_num, self.now)
                    self.expected_refs.append((obj.head, count))
                else:
                    self.model.event(obj, self.now)
            valid = 0
            data = 0
            for p in range(PORTS):
                if self.cmq[p]:
                    valid |= 1 << p
                    data |= encode_commit(self.cmq[p][0]) << (p * CMQ_W)
            d.commit_request_valid.value = valid
            d.commit_request_data.value = data
            d.schedule_event_valid.value = int(bool(self.sev))
            d.schedule_event_data.value = encode_event(self.sev[0]) if self.sev else 0
            d.reference_ready.value = self.reference_ready
            d.rel_ready.value = self.rel_ready
            d.launch_request_ready.value = self.launch_request_ready
            d.tb_cycle_num.value = self.cycle_num
            d.tb_cycle_pulse.value = int(self.pulse)
            self.pulse = False
            if self.table_req and not table_sent:
                d.table_req_valid.value = 1
                d.table_req_target.value = P["TBL_SEQ"]
                d.table_req_op.value = self.table_req[0]
                d.table_req_addr.value = self.table_req[1]
                d.table_req_wdata.value = self.table_req[2]
                table_sent = True
            else:
                d.table_req_valid.value = 0
            # egress pops the lowest non-empty queue of a port that runs
            nonempty = int(d.queue_nonempty.value)
            pop = None
            for q in range(PORTS * 4):
                if nonempty >> q & 1 and q // 4 not in self.stalled:
                    pop = q
                    break
            d.queue_pop_valid.value = int(pop is not None)
            d.queue_pop_index.value = pop or 0

            await ReadOnly()
            ready = int(d.commit_request_ready.value)
            if ready:
                heads = [self.cmq[p][0] for p in range(PORTS) if self.cmq[p]]
                want = self.model.grant(heads)
                p = ready.bit_length() - 1
                if ready != 1 << want:
                    self.errors.append(f"commit granted to ports {ready:#x}, expected {want}")
                r = self.cmq[p].popleft()
                self.scheduled.append((self.now + 3, "commit", r))
            if self.sev and d.schedule_event_ready.value == 1:
                self.scheduled.append((self.now + 2, "event", self.sev.popleft()))
            self.scheduled = deque(sorted(self.scheduled, key=lambda s: s[0]))
            if pop is not None:
                got = decode_entry(field_of(d.queue_head.value, pop * QE_W, QE_W))
                want = self.model.pop(pop) if self.model.queues[pop] else None
                if got != want:
                    self.errors.append(f"queue {pop}: popped {got}, expected {want}")
                self._take(got["head"], 1)
                self.last_pop = self.now
                self.pops.append((self.now, pop, got["head"]))
            for q in self.watch:
                if nonempty >> q & 1:
                    head = get(field_of(d.queue_head.value, q * QE_W, QE_W), P["QE_HEAD_LSB"], P["CELL_W"])
                    self.head_seen.setdefault((q, head), self.now)
            if d.reference_valid.value == 1 and self.reference_ready:
                v = int(d.reference_data.value)
                head = get(v, P["REF_HEAD_LSB"], P["CELL_W"])
                count = get(v, P["REF_COUNT_LSB"], P["REF_COUNT_W"])
                self.refs.append((head, count))
                if count:
                    self.out[head] = self.out.get(head, 0) + count
            if d.rel_valid.value == 1 and self.rel_ready:
                v = int(d.rel_data.value)
                head = get(v, P["REL_HEAD_LSB"], P["CELL_W"])
                count = get(v, P["REL_COUNT_LSB"], P["REF_COUNT_W"])
                self.rels.append((head, count))
                self._take(head, count)
            if d.launch_request_valid.value == 1 and self.launch_request_ready:
                v = int(d.launch_request_data.value)
                entry = decode_entry(get(v, P["TTQ_ENTRY_LSB"], QE_W))
                self.ttqs.append((get(v, P["TTQ_PORT_LSB"], P["PORT_W"]), entry,
                                  get(v, P["TTQ_LAUNCH_LSB"], P["LAUNCH_W"]),
                                  get(v, P["TTQ_RELEASE_BIT"], 1)))
                self.launch_request_times.append(self.now)
                self._take(entry["head"], 1)
            if d.event_done_valid.value == 1:
                self.ev_done.append(int(d.event_done_port.value))
            cv = int(d.counter_event_valid.value)
            for s in range(2):
                if cv >> s & 1:
                    word = field_of(d.counter_event_data.value, s * P["CEV_W"], P["CEV_W"])
                    value = get(word, P["CEV_VALUE_LSB"], P["CEV_VALUE_W"])
                    event = decode_cev(word)
                    # A QUEUE_FULL event counts its value in refused copies
                    if event[0] == P["CEV_QUEUE_FULL"]:
                        if value == 0:
                            self.errors.append(f"QUEUE_FULL event of queue {event[1]} with value 0")
                        self.cev.extend([event] * value)
                        self.queue_full_events += 1
                    else:
                        if value != 1:
                            self.errors.append(f"counter event {event} with value {value}")
                        self.cev.append(event)
            if d.error_event_valid.value == 1:
                self.eev.append(decode_eev(int(d.error_event_data.value)))
            if d.pcf_capture_valid.value == 1:
                self.caps.append(int(d.pcf_capture_data.value))
            if d.host_pcf_push_valid.value == 1:
                self.pushes.append(int(d.host_pcf_push_time.value))
            if d.table_done.value == 1:
                self.table_resp = (int(d.table_status.value), int(d.table_rdata.value))
                self.table_req = None
                table_sent = False

    def _take(self, head, count):
        if head not in self.out:
            self.errors.append(f"reference of frame {head} used without a count")
            return
        self.out[head] -= count
        if self.out[head] < 0:
            self.errors.append(f"frame {head}: more references used than counted")
        if self.out[head] == 0:
            del self.out[head]

    # checks
    def check(self, drained=False):
        m = self.model
        errs = list(self.errors)
        if self.refs != self.expected_refs:
            errs.append(f"references {self.refs} != expected {self.expected_refs}")
        if self.rels != m.rel:
            errs.append(f"releases {self.rels} != expected {m.rel}")
        if self.ttqs != m.ttq:
            errs.append(f"launch requests {self.ttqs} != expected {m.ttq}")
        if self.ev_done != m.ev_done:
            errs.append(f"finished events {self.ev_done} != expected {m.ev_done}")
        if Counter(self.cev) != Counter(m.cev):
            errs.append(f"counter events differ: extra {Counter(self.cev) - Counter(m.cev)}, "
                        f"missing {Counter(m.cev) - Counter(self.cev)}")
        if self.eev != m.eev:
            errs.append(f"error log {self.eev} != expected {m.eev}")
        if self.caps != m.cap:
            errs.append(f"PCF captures {[hex(c) for c in self.caps]} != expected "
                        f"{[hex(c) for c in m.cap]}")
        if self.pushes != m.push:
            errs.append(f"host PCF receive times {self.pushes} != expected {m.push}")
        free = int(self.dut.status_pool_free.value)
        if free != m.pool_free():
            errs.append(f"pool free {free} != expected {m.pool_free()}")
        if drained:
            if self.out:
                errs.append(f"references still out: {self.out}")
            if free != P["QPOOL_ENTRIES"]:
                errs.append(f"pool free {free} after draining")
            leaked = int(self.dut.u_fwd.u_fwd_checker.leaked_frames.value)
            if leaked:
                errs.append(f"reference checker holds {leaked} frames after draining")
        assert not errs, "\n".join(errs[:20])


def tt(port, head, flow, seq, tag_period, mask=0, race=0, kind=0, plog2=3, lag=0, rtag=True,
       length=60):
    """A TT commit; mask is the flow's TT mask, host bit included."""
    return Commit(port=port, cls=P["CLASS_TT"], head=head, flow=flow, flow_valid=True, seq=seq,
                  tag_period=tag_period, race=race, kind=kind, plog2=plog2, lag=lag, mask=mask,
                  rtag=rtag, length=length, tail=head, ncells=(length + 63) // 64)


def plain(port, head, cls, mask, length=60, flow=None):
    return Commit(port=port, cls=cls, head=head, mask=mask, length=length, tail=head,
                  ncells=(length + 63) // 64, flow=flow or 0, flow_valid=flow is not None)


def dispatch(port, flow, cycle, launch=0x1000):
    return Event(port=port, flow=flow, release=False, cycle=cycle, launch=launch)


def release(port, flow, cycle, launch=0x800):
    return Event(port=port, flow=flow, release=True, cycle=cycle, launch=launch)
