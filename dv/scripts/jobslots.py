"""Job slots shared with make's jobserver, so that the runners' jobs count against make -j."""

import concurrent.futures
import os
import re
import select
import threading


class JobSlots:
    """The recipe's own slot plus tokens read from make's jobserver, and never more than limit.

    Outside make, or when make offers no named-pipe jobserver, up to limit jobs run at once.
    Only one thread may call acquire().
    """

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.running = 0
        self.own_free = True
        self.lock = threading.Lock()
        self.wake_read, self.wake_write = os.pipe()
        self.fifo = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fifo = None

    def acquire(self):
        """Wait for a slot and return its token (None for an own slot)."""
        while True:
            with self.lock:
                room = self.running < self.limit
                if room and (self.fifo is None or self.own_free):
                    self.own_free = False
                    self.running += 1
                    return None
            waits = [self.wake_read]
            if room:
                waits.append(self.fifo)
            ready, _, _ = select.select(waits, [], [])
            if self.wake_read in ready:
                os.read(self.wake_read, 512)
            if self.fifo is not None and self.fifo in ready:
                # Other jobs of make race for the same token, so an empty read is normal
                try:
                    token = os.read(self.fifo, 1)
                except BlockingIOError:
                    continue
                if token:
                    with self.lock:
                        self.running += 1
                    return token

    def release(self, token):
        with self.lock:
            self.running -= 1
            if token is None:
                self.own_free = True
            else:
                os.write(self.fifo, token)
        os.write(self.wake_write, b"x")


def start_all(slots, function, items):
    """Call function(item) for every item, in order, each as a slot frees, and return the futures."""
    futures = [concurrent.futures.Future() for _ in items]

    def work(item, future, token):
        try:
            future.set_result(function(item))
        except BaseException as error:
            future.set_exception(error)
        finally:
            slots.release(token)

    def dispatch():
        for item, future in zip(items, futures):
            token = slots.acquire()
            threading.Thread(target=work, args=(item, future, token), daemon=True).start()

    threading.Thread(target=dispatch, daemon=True).start()
    return futures
