"""Cell accounting of the buffer manager, written from the buffer system page."""

CELLS = 2048
PORTS = 11
CLASS_BE, CLASS_RC, CLASS_TT, CLASS_PCF = 0, 1, 2, 3
PRE = 4

OK, DENY, WAIT = "ok", "deny", "wait"


def pre_reserve(port):
    return 2 if port < 8 else 4


class BmModel:
    """Free cells, cells per class and pre-class cells per ingress port.

    Every operation is decided against the state left by the one before."""

    def __init__(self, quota=(CELLS,) * 4, rsv_tt=0, rsv_pcf=0):
        self.quota = list(quota)
        self.rsv = {CLASS_TT: rsv_tt, CLASS_PCF: rsv_pcf}
        self.free = CELLS
        self.used = [0, 0, 0, 0]
        self.pre = [0] * PORTS

    def unused(self, cls):
        return max(0, self.rsv.get(cls, 0) - self.used[cls])

    def pre_unused(self):
        return sum(max(0, pre_reserve(p) - self.pre[p]) for p in range(PORTS))

    def shared(self):
        return (self.free - self.unused(CLASS_TT) - self.unused(CLASS_PCF)
                - self.pre_unused())

    def step(self, port, aclass):
        """A new spare for the port; the old spare moves to aclass."""
        if aclass == PRE:
            if self.pre[port] >= 50:
                return WAIT
            if self.pre[port] < pre_reserve(port):
                room = self.free > 0
            else:
                room = self.shared() > 0
            if not room:
                return WAIT
            self.pre[port] += 1
            self.free -= 1
            return OK
        if self.used[aclass] >= self.quota[aclass]:
            return DENY
        if self.unused(aclass) == 0 and self.shared() <= 0:
            return DENY
        self.used[aclass] += 1
        self.free -= 1
        return OK

    def charge(self, port, cls, n):
        """Move n pre-class cells of the port to cls."""
        rsv = pre_reserve(port)
        back = max(0, rsv - (self.pre[port] - n)) - max(0, rsv - self.pre[port])
        take = min(n, self.unused(cls))
        if self.used[cls] + n > self.quota[cls] or self.shared() + take < back:
            return DENY
        self.pre[port] -= n
        self.used[cls] += n
        return OK

    def free_chain(self, port, aclass, n):
        self.free += n
        if aclass == PRE:
            self.pre[port] -= n
        else:
            self.used[aclass] -= n
        return OK

    def release(self, cls, n):
        self.free += n
        self.used[cls] -= n
