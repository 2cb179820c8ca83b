"""Job slots shared with a parallel make, and a pytest plugin that runs each test in one."""

import contextlib
import os
import re
import select
import threading

import pytest

AUTH = re.compile(r"--jobserver-auth=(\S+)")


def _open_auth():
    """File descriptors of the caller's job server, or None when there is none."""
    match = None
    for match in AUTH.finditer(os.environ.get("MAKEFLAGS", "")):
        pass
    if match is None:
        return None
    auth = match.group(1)
    if auth.startswith("fifo:"):
        # Open the fifo without blocking, so that a wait for a token can be given up
        try:
            descriptor = os.open(auth[len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
        except OSError:
            return None
        return descriptor, descriptor
    read_fd, _, write_fd = auth.partition(",")
    try:
        descriptors = int(read_fd), int(write_fd)
        for descriptor in descriptors:
            os.fstat(descriptor)
    except (ValueError, OSError):
        # make passes pipe descriptors only to recipes that it knows to be make runs
        return None
    return descriptors


class Slots:
    """Job slots of a parallel make; without one every request is granted at once.

    A process that make started owns one slot already. With own_slot set, the first request
    takes that one, and the others wait for a token from the job server.
    """

    def __init__(self, own_slot=True):
        self.descriptors = _open_auth()
        self.own_free = own_slot
        self.lock = threading.Lock()

    @property
    def shared(self):
        return self.descriptors is not None

    def acquire(self, cancel=None):
        """Take a slot; returns False when the cancel event is set before a token comes."""
        if self.descriptors is None:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return b""
        descriptor = self.descriptors[0]
        nonblocking = not os.get_blocking(descriptor)
        if cancel is not None and not nonblocking:
            # Inherited pipe descriptors stay blocking, because make shares them
            cancel = None
        while True:
            if cancel is not None and cancel.is_set():
                return False
            if nonblocking:
                ready, _, _ = select.select([descriptor], [], [], 1.0)
                if not ready:
                    continue
            try:
                token = os.read(descriptor, 1)
            except (InterruptedError, BlockingIOError):
                continue
            if token:
                return token

    def release(self, token):
        if token is None or token is False:
            return
        if token == b"":
            with self.lock:
                self.own_free = True
            return
        os.write(self.descriptors[1], token)

    @contextlib.contextmanager
    def slot(self):
        token = self.acquire()
        try:
            yield
        finally:
            self.release(token)


# Pytest: under a job server, every xdist worker but the first waits for a token before each
# test. The first worker runs on the slot that make gave to the pytest run.
_worker_slots = None


def pytest_configure(config):
    global _worker_slots
    worker = getattr(config, "workerinput", {}).get("workerid")
    if worker and worker != "gw0":
        slots = Slots(own_slot=False)
        if slots.shared:
            _worker_slots = slots


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_protocol(item, nextitem):
    if _worker_slots is None:
        yield
        return
    with _worker_slots.slot():
        yield
