#!/usr/bin/env python3
# ============================================================================
# jobs.py : job slots shared with make, expected run costs
# ============================================================================
import atexit
import os
import re
import select
import signal
import stat
import threading

AUTH = re.compile(r"(?:^|\s)--jobserver-auth=(\S+)")
MAKE_JOBS = re.compile(r"(?:^|\s)-j(\d+)(?=\s|$)")
COST_COLUMNS = ["bench", "test", "seed", "simulator", "verilator"]
BUILD = "build"

IMPLICIT = "implicit"
LOCAL = "local"


# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------
class Slots:
    """Slots for the jobs of one process, at most limit at once.

    Under make's jobserver the process holds the one slot of its recipe and
    reads one token from make for each further slot. Without a jobserver it
    has limit slots of its own.
    """

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.capacity = self.limit
        self.cond = threading.Condition()
        self.order = threading.Lock()
        self.implicit_free = True
        self.spare = self.limit - 1
        self.in_use = 0
        self.tokens = []
        self.closed = False
        self.fd = None
        self.source = f"{self.limit} slots of its own"

        flags = os.environ.get("MAKEFLAGS", "")
        auth = AUTH.search(flags)
        if auth:
            try:
                self.fd = open_jobserver(auth.group(1))
            except OSError as error:
                print(f"NOTE   make's jobserver {auth.group(1)} could not be opened ({error}); "
                      f"running {self.limit} jobs at most", flush=True)
        if self.fd is not None:
            self.wake_read, self.wake_write = os.pipe()
            os.set_blocking(self.wake_read, False)
            os.set_blocking(self.wake_write, False)
            self.spare = 0
            total = MAKE_JOBS.search(flags)
            if total:
                self.capacity = min(self.limit, int(total.group(1)))
            self.source = f"make's jobserver, {self.capacity} slots at most"
            atexit.register(self.close)

    def acquire(self, count=1):
        count = max(1, min(count, self.capacity))
        held = []

        # A request takes its slots one by one, so requests are served one
        # at a time to avoid two of them each holding part of what they need
        with self.order:
            while len(held) < count:
                held.append(self._one())
        return held

    def take_free(self, count):
        # Up to count further slots that are free now, never waiting, so that
        # a process never holds a slot idle while it waits for more
        held = []
        with self.order, self.cond:
            while len(held) < count and self.in_use < self.limit:
                slot = self._take()
                if slot is None:
                    break
                self.in_use += 1
                held.append(slot)
        return held

    def _one(self):
        while True:
            with self.cond:
                if self.in_use < self.limit:
                    slot = self._take()
                    if slot is not None:
                        self.in_use += 1
                        return slot
                if self.fd is None:
                    self.cond.wait()
                    continue
                watched = [self.wake_read] + ([self.fd] if self.in_use < self.limit else [])

            # Every process that waits for a token wakes when one is written
            # back, its own included, so that none of them keeps the tokens
            # to itself. The wake pipe reports a slot of this process.
            ready, _, _ = select.select(watched, [], [], 1.0)
            if self.wake_read in ready:
                try:
                    os.read(self.wake_read, 64)
                except BlockingIOError:
                    pass

    def _take(self):
        if self.implicit_free:
            self.implicit_free = False
            return IMPLICIT
        if self.fd is None:
            if self.spare > 0:
                self.spare -= 1
                return LOCAL
            return None
        if self.closed:
            return None
        try:
            token = os.read(self.fd, 1)
        except BlockingIOError:
            return None
        if not token:
            return None
        self.tokens.append(token)
        return token

    def release(self, held):
        with self.cond:
            wake = self.in_use >= self.limit
            for slot in held:
                self.in_use -= 1
                if slot == IMPLICIT:
                    self.implicit_free = True
                    wake = True
                elif slot == LOCAL:
                    self.spare += 1
                elif slot in self.tokens:
                    self.tokens.remove(slot)
                    os.write(self.fd, slot)
            self.cond.notify_all()
            if self.fd is not None and wake:
                try:
                    os.write(self.wake_write, b".")
                except BlockingIOError:
                    pass

    def close(self):
        # Every token goes back to make, also on an error or a signal. A job
        # still running then returns nothing more.
        with self.cond:
            if self.fd is not None and not self.closed:
                for token in self.tokens:
                    try:
                        os.write(self.fd, token)
                    except OSError:
                        pass
                self.tokens = []
                self.closed = True
            self.cond.notify_all()


def open_jobserver(auth):
    # make 4.4 names a fifo, older versions a pair of inherited descriptors.
    # Either is opened afresh, so that reading without blocking changes
    # nothing for make.
    if auth.startswith("fifo:"):
        return os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
    read_fd = int(auth.split(",", 1)[0])
    if read_fd < 0 or not stat.S_ISFIFO(os.fstat(read_fd).st_mode):
        raise OSError("no jobserver pipe was passed to this recipe")
    return os.open(f"/proc/self/fd/{read_fd}", os.O_RDWR | os.O_NONBLOCK)


def jobserver_fds():
    """Descriptors that a child needs to reach the jobserver of an older make."""
    auth = AUTH.search(os.environ.get("MAKEFLAGS", ""))
    if not auth or auth.group(1).startswith("fifo:"):
        return ()
    try:
        fds = tuple(int(fd) for fd in auth.group(1).split(",", 1))
        for fd in fds:
            os.fstat(fd)
    except (OSError, ValueError):
        return ()
    return fds


def child_env(keep_jobserver=False, **values):
    """Environment of a child process, without make's jobserver unless asked."""
    env = dict(os.environ)
    if not keep_jobserver:
        for name in ("MAKEFLAGS", "MFLAGS"):
            env.pop(name, None)
    env.update({name: str(value) for name, value in values.items()})
    return env


def exit_on_signals():
    # SIGTERM and SIGHUP end the process as an interrupt does, so that its
    # cleanup and the return of the tokens run
    def stop(number, frame):
        raise SystemExit(128 + number)

    for number in (signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, stop)


# ----------------------------------------------------------------------------
# Expected costs
# ----------------------------------------------------------------------------
class Costs:
    """Seconds of each run and build from the cost table, one column."""

    def __init__(self, path, column):
        self.seconds = {}
        self.note = None
        if not path:
            self.note = "no cost table given, runs in list order"
            return
        if column not in COST_COLUMNS[3:]:
            raise ValueError(f"cost column {column} is not one of {', '.join(COST_COLUMNS[3:])}")
        if not os.path.exists(path):
            self.note = f"{path} missing, runs in list order"
            return
        index = COST_COLUMNS.index(column)
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == COST_COLUMNS[0]:
                    continue
                if len(fields) != len(COST_COLUMNS):
                    raise ValueError(f"{path}:{number}: expected {len(COST_COLUMNS)} columns")
                if fields[index] == "-":
                    continue
                self.seconds[(fields[0], fields[1], int(fields[2]))] = float(fields[index])

        # A run that the table lacks counts as the longest, so that a new
        # test starts early
        self.default = max(self.seconds.values(), default=1.0)

    def run(self, bench, test, seed):
        if not self.seconds:
            return 0.0
        return self.seconds.get((bench, test, seed), self.default)

    def build(self, bench):
        if not self.seconds:
            return 0.0
        return self.seconds.get((bench, BUILD, 0), self.default)

    def test(self, bench, test):
        """Seconds of every seed of a test together."""
        if not self.seconds:
            return 0.0
        seeds = [s for (b, t, _), s in self.seconds.items() if b == bench and t == test]
        return sum(seeds) if seeds else self.default
