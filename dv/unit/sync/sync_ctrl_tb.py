"""Testbench pieces for the synchronization control side: an ideal time
base, masters whose frames become permanent at their permanence points,
and monitors of the control side's outputs."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

CLK_PS = 2778
RATE_NS = 2.778
FRAC = 1 << 16
MASK64 = (1 << 64) - 1

TYPE_CS, TYPE_CA, TYPE_IN = 1, 2, 3
SLOT_CM = 16

STATES = {0: "disabled", 1: "listening", 2: "coldstart sent", 3: "waiting for acknowledge",
          4: "acknowledged", 5: "tentative", 6: "stable"}
CEV_SYNC_STATE, CEV_SYNC_CLIQUE, CEV_SYNC_WINDOW = 24, 25, 26
EEV_SYNC_WINDOW, EEV_SYNC_CLIQUE = 9, 10


def signed64(x):
    x &= MASK64
    return x - (1 << 64) if x >> 63 else x


class Config:
    def __init__(self, **kw):
        self.en = 1
        self.cm = 1
        self.cs_en = 0
        self.corr_en = 1
        self.rate_en = 0
        self.members = 0xF
        self.max_delay = 1000
        self.accept = 400
        self.comp_delay = 100
        self.int_min = 2
        self.sync_min = 2
        self.listen = 2
        self.tentative = 3
        self.stable = 2
        self.rate_shift = 14
        self.own_id = 16
        self.icycle_len = 10000
        self.__dict__.update(kw)


class SyncCtrlTb:
    """Drives als_sync_ctrl with an ideal time base in Python. Local time
    is simulation time in ns; the offset steps at the correction point
    after a request, as the specification's time base does."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.cycle = 0
        self.local = 0
        self.offset = 0
        self.pending = 0
        self.pending_cycle = None
        self.cycle_num = 0
        self.cycle_start = 0
        self.frames = []  # (point_local_ns, slot, type, icycle, membership)
        self.own = []
        self.corrections = []
        self.applied = []
        self.cev = []
        self.eev = []
        self.states = []
        self.windows = []
        self.diag = []
        self.own_ready = True
        self.loads = []
        self.load_at = None
        self.refuse_loads = False
        self.refuse_steps = False
        self.refusal_at = None
        # With hand_back, frames wait while release_hold is high and those on
        # return_slots are released again, as the frame side does
        self.hand_back = False
        self.released = {}

    async def start(self):
        dut = self.dut
        c = self.cfg
        dut.rst_n.value = 0
        for name, value in [("cfg_en", 0), ("cfg_cm", c.cm), ("cfg_cs_en", c.cs_en),
                            ("cfg_corr_en", c.corr_en), ("cfg_rate_en", c.rate_en),
                            ("cfg_restart_pulse", 0), ("cfg_max_delay", c.max_delay),
                            ("cfg_accept", c.accept), ("cfg_comp_delay", c.comp_delay),
                            ("cfg_int_min", c.int_min), ("cfg_sync_min", c.sync_min),
                            ("cfg_listen_cycles", c.listen), ("cfg_tentative_cycles", c.tentative),
                            ("cfg_stable_cycles", c.stable), ("cfg_rate_shift", c.rate_shift),
                            ("cfg_own_id", c.own_id), ("cfg_icycle_len", c.icycle_len),
                            ("cfg_tb_rate", int(RATE_NS * (1 << 32))), ("cfg_members", c.members),
                            ("permanent_valid", 0), ("permanent_slot", 0), ("permanent_type", 0),
                            ("permanent_icycle", 0), ("permanent_membership", 0), ("permanent_point", 0),
                            ("own_ready", 1), ("tb_corr_refused_valid", 0),
                            ("tb_corr_refused_source", 0)]:
            getattr(dut, name).value = value
        self.drive_time()
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await ClockCycles(dut.clk, 4)
        dut.cfg_en.value = self.cfg.en

    def cluster(self):
        return (self.local + self.offset) & MASK64

    def drive_time(self):
        dut = self.dut
        dut.tb_local.value = self.local & MASK64
        dut.tb_offset.value = self.offset & MASK64
        dut.tb_grid_offset.value = self.offset & MASK64
        dut.tb_cluster.value = self.cluster()
        dut.tb_cycle_start.value = (self.cycle_start * FRAC) & MASK64
        dut.tb_cycle_num.value = self.cycle_num & 0xFFFFFFFF

    def add_frame(self, point_ns, slot, ftype, icycle, membership):
        self.frames.append((point_ns, slot, ftype, icycle & 0xFFFFFFFF, membership))
        self.frames.sort(key=lambda f: f[0])

    async def run(self):
        dut = self.dut
        L = self.cfg.icycle_len
        while True:
            await RisingEdge(dut.clk)
            self.sample()
            await FallingEdge(dut.clk)
            self.cycle += 1
            # time base
            self.local += int(RATE_NS * FRAC)
            cl_ns = signed64(self.cluster()) // FRAC
            pulse = 0
            new_num = cl_ns // L
            if new_num != self.cycle_num:
                self.cycle_num = new_num
                self.cycle_start = new_num * L
                pulse = 1
            # a load is applied two cycles after its pulse, a refusal comes then
            refused = 0
            if self.load_at is not None and self.cycle >= self.load_at[0]:
                _, offset, cycle, start = self.load_at
                self.load_at = None
                if self.refuse_loads:
                    refused = 1
                else:
                    self.offset = offset
                    cl_ns = signed64(self.cluster()) // FRAC
                    assert cl_ns // L == cycle, f"load to cycle {cycle} leaves cluster time {cl_ns}"
                    assert start == cycle * L * FRAC, f"load start {start} for cycle {cycle}"
                    self.cycle_num = cycle
                    self.cycle_start = cycle * L
            if self.refusal_at is not None and self.cycle >= self.refusal_at:
                self.refusal_at = None
                refused = 1
            dut.tb_corr_refused_valid.value = refused
            dut.tb_corr_refused_source.value = refused
            if self.pending_cycle is not None and cl_ns >= self.pending_cycle * L + L // 2:
                self.offset += self.pending
                self.applied.append((self.cycle, self.pending))
                self.pending = 0
                self.pending_cycle = None
            dut.tb_cycle_pulse.value = pulse
            self.drive_time()
            # permanent frames, one a cycle, in point order
            held = self.hand_back and int(dut.release_hold.value)
            if self.frames and self.frames[0][0] * FRAC <= self.local and not held:
                point, slot, ftype, icycle, memb = self.frames.pop(0)
                self.released[slot] = (point, slot, ftype, icycle, memb)
                dut.permanent_valid.value = 1
                dut.permanent_slot.value = slot
                dut.permanent_type.value = ftype
                dut.permanent_icycle.value = icycle
                dut.permanent_membership.value = memb
                dut.permanent_point.value = int(point * FRAC) & MASK64
            else:
                dut.permanent_valid.value = 0
            dut.own_ready.value = 1 if self.own_ready else 0

    def sample(self):
        dut = self.dut
        L = self.cfg.icycle_len
        if self.hand_back:
            returned = int(dut.return_slots.value)
            for slot in range(SLOT_CM + 1):
                if returned >> slot & 1:
                    self.add_frame(*self.released[slot])
        if int(dut.sync_corr_valid.value):
            step = signed64(int(dut.sync_corr_offset.value))
            cl_ns = signed64(self.cluster()) // FRAC
            pos = cl_ns - self.cycle_num * L
            self.corrections.append((self.cycle, step / FRAC, pos, self.cycle_num))
            if self.refuse_steps:
                self.refusal_at = self.cycle + 2
            else:
                self.pending += step
                if self.pending_cycle is None:
                    self.pending_cycle = self.cycle_num if pos < L // 2 else self.cycle_num + 1
        if int(dut.sync_load_valid.value):
            offset = signed64(int(dut.sync_load_offset.value))
            cycle = int(dut.sync_load_cycle.value)
            start = int(dut.sync_load_start.value)
            self.loads.append((self.cycle, (offset - self.offset) / FRAC, cycle))
            self.load_at = (self.cycle + 2, offset, cycle, start)
        if int(dut.own_valid.value) and int(dut.own_ready.value):
            ref_local = int(dut.own_reference_local.value)
            self.own.append(dict(cycle=self.cycle, type=int(dut.own_type.value),
                                 seen_in=int(dut.seen_in.value), seen_out=int(dut.seen_out.value),
                                 ref_raw=ref_local,
                                 icycle=int(dut.own_icycle.value),
                                 membership=int(dut.own_membership.value),
                                 ref_local=ref_local / FRAC,
                                 ref_cluster=signed64(ref_local + self.offset) / FRAC,
                                 now_cluster=signed64(self.cluster()) / FRAC))
        if int(dut.counter_event_valid.value):
            data = int(dut.counter_event_data.value)
            self.cev.append((self.cycle, data & 31, (data >> 5) & 1023, data >> 15))
        if int(dut.error_event_valid.value):
            data = int(dut.error_event_data.value)
            self.eev.append((self.cycle, data & 15, (data >> 4) & 15, data >> 8))
        if int(dut.state_pulse.value):
            self.states.append((self.cycle, int(dut.state.value)))
        if int(dut.diagnostic_valid.value):
            dev = int(dut.diagnostic_deviation.value)
            dev = dev - (1 << 32) if dev >> 31 else dev
            self.diag.append((self.cycle, int(dut.diagnostic_slot.value), dev / 256))
        if int(dut.pcf_win_valid.value):
            w = (signed64(int(dut.pcf_win_start.value)) // FRAC,
                 signed64(int(dut.pcf_win_end.value)) // FRAC)
            if not self.windows or self.windows[-1] != w:
                self.windows.append(w)

    def report(self):
        log = self.dut._log
        log.info("states %s", [(c, STATES[s]) for c, s in self.states])
        log.info("corrections %s", self.corrections[:8])
        log.info("loads %s", self.loads[:8])
        log.info("applied %s", self.applied[:8])
        log.info("own %s", self.own[:6])
        log.info("counters %s", self.cev[:12])
        log.info("log %s", self.eev[:12])
        log.info("windows %s", self.windows[:4])
        log.info("diag %s", self.diag[:12])

    def state(self):
        return int(self.dut.state.value)


class Masters:
    """Synchronization masters on one time line: master m starts cycle n at
    real time n*L - origin + error[m], and its frame becomes permanent in
    the switch D later."""

    def __init__(self, tb, origin, errors):
        self.tb = tb
        self.origin = origin
        self.errors = errors

    def cycle_at(self, real_ns):
        return int((real_ns + self.origin) // self.tb.cfg.icycle_len)

    def send(self, n, ftype=TYPE_IN, masters=None, extra=None):
        c = self.tb.cfg
        for m, err in enumerate(self.errors):
            if masters is not None and m not in masters:
                continue
            shift = extra.get(m, 0) if extra else 0
            point = n * c.icycle_len - self.origin + err + shift + c.max_delay
            self.tb.add_frame(point, m, ftype, n, 1 << m)

    def compressed(self, n, membership, median=0.0, shift=0.0):
        """The compression master's frame of cycle n, as a client sees it."""
        c = self.tb.cfg
        point = (n * c.icycle_len - self.origin + 2 * c.max_delay + c.accept / 2 + c.comp_delay +
                 median + shift)
        self.tb.add_frame(point, SLOT_CM, TYPE_IN, n, membership)
