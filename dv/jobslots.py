"""Job slots shared with the calling make."""

import os
import threading
import time


class JobSlots:
    """Job slots of the calling make -j, so that a runner shares its pool of
    jobs; one slot is ours already. Without a job server, COUNT slots."""

    def __init__(self, count):
        self.fifo = None
        words = os.environ.get("MAKEFLAGS", "").split()
        for word in words[:words.index("--")] if "--" in words else words:
            if word.startswith("--jobserver-auth=fifo:"):
                self.fifo = os.open(word.split(":", 1)[1], os.O_RDWR | os.O_NONBLOCK)
        self.own = threading.Semaphore(1 if self.fifo is not None else count)

    def take(self):
        while True:
            if self.own.acquire(blocking=False):
                return None
            if self.fifo is not None:
                try:
                    token = os.read(self.fifo, 1)
                    if token:
                        return token
                except BlockingIOError:
                    pass
            time.sleep(0.2)

    def give(self, token):
        if token is None:
            self.own.release()
        else:
            os.write(self.fifo, token)
