#!/usr/bin/env python3
# Under make -j the job slots of a runner are the tokens of make's jobserver. Outside it a
# runner serves a jobserver of its own, so that the C++ build of a Verilator model and the
# steps of SymbiYosys take their extra processes from the same count.

import argparse
import atexit
import heapq
import os
import shlex
import shutil
import subprocess
import sys
import tempfile
import threading


def inherited_fifo():
    # the fifo of make's jobserver, "" for a jobserver this runner cannot reach, or None
    for word in shlex.split(os.environ.get("MAKEFLAGS", "")):
        if word.startswith("--jobserver-auth="):
            auth = word.partition("=")[2]
            return auth[len("fifo:"):] if auth.startswith("fifo:") else ""
    return None


class Slots:
    def __init__(self, limit):
        self.limit = max(1, limit)
        self.used = 0
        self.own_free = True
        self.fd = None
        fifo = inherited_fifo()
        if fifo is None:
            self.serve()
        elif fifo:
            self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
        else:
            # make 4.3 and older pass pipes only to recursive make, so run one job at a time
            self.limit = 1

    def serve(self):
        folder = tempfile.mkdtemp(prefix="lub-jobs.")
        atexit.register(shutil.rmtree, folder, True)
        fifo = os.path.join(folder, "fifo")
        os.mkfifo(fifo)
        self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
        os.write(self.fd, b"+" * (self.limit - 1))
        # the flags go ahead of the variables that a make command line left after " -- "
        flags, separator, variables = os.environ.get("MAKEFLAGS", "").partition(" -- ")
        os.environ["MAKEFLAGS"] = f"{flags} -j{self.limit} --jobserver-auth=fifo:{fifo}{separator}{variables}"

    def take(self):
        # b"" for the own slot, a jobserver token, or None when no slot is free
        if self.used >= self.limit:
            return None
        if self.own_free:
            self.own_free = False
        elif self.fd is not None:
            try:
                token = os.read(self.fd, 1)
            except BlockingIOError:
                return None
            if not token:
                return None
            self.used += 1
            return token
        self.used += 1
        return b""

    def give(self, token):
        self.used -= 1
        if token:
            os.write(self.fd, token)
        else:
            self.own_free = True


class Scheduler:
    # runs jobs as slots free up, the lowest rank first; a job may add further jobs
    def __init__(self, limit):
        self.slots = Slots(limit)
        self.queue, self.order, self.running, self.errors = [], 0, 0, []
        self.lock = threading.Condition()

    def add(self, rank, job):
        with self.lock:
            self.order += 1
            heapq.heappush(self.queue, (rank, self.order, job))
            self.lock.notify_all()

    def run(self):
        with self.lock:
            while self.queue or self.running:
                token = self.slots.take() if self.queue else None
                if token is None:
                    # poll the jobserver again while jobs wait for a slot
                    self.lock.wait(0.2 if self.queue else None)
                    continue
                job = heapq.heappop(self.queue)[2]
                self.running += 1
                threading.Thread(target=self.work, args=(job, token)).start()
        if self.errors:
            raise self.errors[0]

    def work(self, job, token):
        try:
            job()
        except BaseException as error:
            with self.lock:
                self.errors.append(error)
        finally:
            with self.lock:
                self.slots.give(token)
                self.running -= 1
                self.lock.notify_all()


def main():
    parser = argparse.ArgumentParser(description="Run a command once for each input line, within the job slots.")
    parser.add_argument("-j", type=int, default=len(os.sched_getaffinity(0)), help="commands run at once")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    options = parser.parse_args()
    if not options.command:
        parser.error("no command")
    failed = []
    scheduler = Scheduler(options.j)

    def one(line):
        command = [word.replace("{}", line) for word in options.command]
        if subprocess.run(command).returncode != 0:
            failed.append(line)

    for rank, line in enumerate(sys.stdin.read().splitlines()):
        if line:
            scheduler.add(rank, lambda line=line: one(line))
    scheduler.run()
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
