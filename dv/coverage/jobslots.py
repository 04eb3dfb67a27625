# ============================================================================
# jobslots.py : job slots shared with make's jobserver
# ============================================================================
"""Job slots shared with make's jobserver when make passes one.

Under make -j the process owns one slot and takes the others as tokens from
make, so its children share the cores with every other target of the same
make call. Without a jobserver it owns the given count.
"""

import os
import re
import stat
import threading


class Slots:
    def __init__(self, jobs):
        self.condition = threading.Condition()
        self.order = threading.Lock()
        self.read_fd = self.write_fd = None
        flags = os.environ.get("MAKEFLAGS", "")
        match = re.search(r"--jobserver-auth=(\S+)", flags)
        if match and match.group(1).startswith("fifo:"):
            self.read_fd = self.write_fd = os.open(match.group(1)[len("fifo:"):], os.O_RDWR)
        elif match and re.fullmatch(r"\d+,\d+", match.group(1)):
            read_fd, write_fd = (int(fd) for fd in match.group(1).split(","))
            try:
                if stat.S_ISFIFO(os.fstat(read_fd).st_mode) and \
                        stat.S_ISFIFO(os.fstat(write_fd).st_mode):
                    self.read_fd, self.write_fd = read_fd, write_fd
            except OSError:
                pass
        self.shared = self.read_fd is not None
        self.own = 1 if self.shared else max(1, jobs)
        # Never more than make's -j, or a taker would wait for ever
        limit = re.search(r"(?:^|\s)-j(\d+)", flags)
        self.limit = int(limit.group(1)) if self.shared and limit else self.own

    def take(self, count=1):
        """Blocks until count slots are held, and returns them."""
        count = max(1, min(count, self.limit))
        held = []
        # One taker at a time, so that two takers never each hold part of
        # what they wait for
        with self.order:
            while len(held) < count:
                with self.condition:
                    if self.own > 0:
                        self.own -= 1
                        held.append(None)
                        continue
                    if not self.shared:
                        self.condition.wait()
                        continue
                held.append(os.read(self.read_fd, 1))
        return held

    def give(self, held):
        for token in held:
            if token is None:
                with self.condition:
                    self.own += 1
                    self.condition.notify_all()
            else:
                os.write(self.write_fd, token)
