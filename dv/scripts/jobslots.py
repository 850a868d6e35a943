import os
import re
import threading


class JobSlots:
    """Job slots shared through make's jobserver, so that one make call bounds every job it starts."""

    def __init__(self):
        self.changed = threading.Condition()
        self.own_free = True
        self.fd = None
        # Only the named pipe of make 4.4 is used, because it can be opened without
        # blocking. Without it the caller's own job count is the only bound.
        names = re.findall(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if names and names[-1].startswith("fifo:") and os.path.exists(names[-1][5:]):
            self.fd = os.open(names[-1][5:], os.O_RDWR | os.O_NONBLOCK)

    def take(self):
        # The process holds one slot of its own, which is used before any token.
        with self.changed:
            while True:
                if self.own_free:
                    self.own_free = False
                    return None
                if self.fd is None:
                    return b""
                try:
                    token = os.read(self.fd, 1)
                except BlockingIOError:
                    token = b""
                if token:
                    return token
                self.changed.wait(0.2)

    def give(self, token):
        with self.changed:
            if token is None:
                self.own_free = True
            elif token:
                os.write(self.fd, token)
            self.changed.notify()
