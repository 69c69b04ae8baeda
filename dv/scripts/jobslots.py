import contextlib
import os
import re
import select
import threading

OWN = object()


class JobSlots:
    """Slots for runs side by side, taken from make's jobserver when make passes one, so that
    steps started together by make -jN share N slots. Without a jobserver the limit alone holds."""

    def __init__(self, limit):
        self.count = threading.Semaphore(max(1, limit))
        self.lock = threading.Lock()
        self.taking = threading.Lock()
        self.own_free = True
        self.reader = None
        self.writer = None
        auth = re.findall(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not auth:
            return
        try:
            if auth[-1].startswith("fifo:"):
                # Our own open of the fifo, so it can be made nonblocking without touching make's
                self.reader = self.writer = os.open(auth[-1][len("fifo:"):], os.O_RDWR)
                os.set_blocking(self.reader, False)
            else:
                reader, writer = (int(fd) for fd in auth[-1].split(","))
                os.fstat(reader)
                os.fstat(writer)
                self.reader, self.writer = reader, writer
        except (ValueError, OSError):
            self.reader = self.writer = None
            return
        self.wake_reader, self.wake_writer = os.pipe()

    # One thread takes at a time, so a run that waits gets the next free slot, the slot make gave
    # this process included, before a run that asks later.
    def take(self):
        if self.reader is None:
            return None
        with self.taking:
            while True:
                with self.lock:
                    if self.own_free:
                        self.own_free = False
                        return OWN
                ready, _, _ = select.select([self.reader, self.wake_reader], [], [])
                if self.wake_reader in ready:
                    os.read(self.wake_reader, 64)
                    continue
                try:
                    token = os.read(self.reader, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def give(self, token):
        if token is OWN:
            with self.lock:
                self.own_free = True
            os.write(self.wake_writer, b".")
        elif token is not None:
            os.write(self.writer, token)

    @contextlib.contextmanager
    def slot(self):
        self.count.acquire()
        token = None
        try:
            token = self.take()
            yield
        finally:
            self.give(token)
            self.count.release()
