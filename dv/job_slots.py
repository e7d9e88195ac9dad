import os
import re
import threading
import time


# At most `jobs` jobs at once, each holding a slot of the jobserver of the make that started the script, so that
# the CI stages share the machine under make -jN. The recipe already owns one slot, which one job at a time
# takes. Every further job reads a token from the jobserver's FIFO and writes it back when it ends. Without a
# jobserver, `jobs` alone is the limit.
class JobSlots:

    def __init__(self, jobs):
        self.limit = threading.Semaphore(max(1, jobs))
        self.lock = threading.Lock()
        self.own_free = True
        self.fifo = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)):
            self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)

    # The own slot may come free while a job waits for a token, so both are polled.
    def acquire(self):
        self.limit.acquire()
        if self.fifo is None:
            return None
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            try:
                token = os.read(self.fifo, 1)
            except (BlockingIOError, InterruptedError):
                token = b""
            if token:
                return token
            time.sleep(0.2)

    def release(self, token):
        if token:
            os.write(self.fifo, token)
        elif token is not None:
            with self.lock:
                self.own_free = True
        self.limit.release()

    def run(self, function, *args):
        token = self.acquire()
        try:
            return function(*args)
        finally:
            self.release(token)
