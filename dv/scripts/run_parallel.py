#!/usr/bin/env python3
"""Run the CI set of a top-level testbench binary as one process per test, several at once."""

import argparse
import os
import re
import select
import subprocess
import sys
import time
from pathlib import Path

CLOSING = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)
KNOWN = re.compile(r"^(\d+) known issues failed as listed$", re.M)
SKIPPED = re.compile(r"^(\d+) skipped$", re.M)


def ci_tests(binary):
    listing = subprocess.run([binary, "--list"], capture_output=True, text=True, check=True).stdout
    return [fields[0] for fields in (line.split() for line in listing.splitlines())
            if len(fields) == 2 and fields[1] == "ci"]


class Slots:
    """Job slots: the one that make gave this process, and more taken from make's jobserver
    while other jobs leave them free. Without a jobserver, a fixed number."""

    def __init__(self, limit):
        self.limit = max(1, limit)
        self.held = []
        self.own_free = True
        self.reader = self.writer = None
        auth = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not auth:
            return
        try:
            if auth.group(1).startswith("fifo:"):
                path = auth.group(1)[5:]
                self.reader = os.open(path, os.O_RDONLY | os.O_NONBLOCK)
                self.writer = os.open(path, os.O_WRONLY)
            else:
                self.reader, self.writer = (int(fd) for fd in auth.group(1).split(","))
                os.fstat(self.reader)
                os.fstat(self.writer)
        except (OSError, ValueError):
            # make did not pass its jobserver to this recipe, so only its own slot is ours
            self.reader = self.writer = None
            self.limit = 1

    def take(self, running):
        if running >= self.limit:
            return None
        if self.own_free:
            self.own_free = False
            return "own"
        if self.reader is None:
            return "fixed"
        # The pipe of an older make is shared, so it stays blocking and is polled first
        if not select.select([self.reader], [], [], 0)[0]:
            return None
        try:
            token = os.read(self.reader, 1)
        except BlockingIOError:
            return None
        if not token:
            return None
        self.held.append(token)
        return token

    def give(self, slot):
        # Whichever job ends, a token goes back first and the jobs left keep this process's
        # own slot, which no other job of the pool could take while it stood free
        if slot == "fixed":
            return
        if self.held:
            os.write(self.writer, self.held.pop())
        else:
            self.own_free = True

    def close(self):
        for token in list(self.held):
            self.give(token)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2, help="tests run at once, at most")
    parser.add_argument("--logs", required=True, help="folder for the log of each test")
    parser.add_argument("--first", default="", help="tests to start first, the longest ones")
    parser.add_argument("binary")
    parser.add_argument("arguments", nargs=argparse.REMAINDER, help="options given to every run")
    args = parser.parse_args()

    names = ci_tests(args.binary)
    if not names:
        print(f"{args.binary} lists no CI tests")
        return 1
    first = [name for name in args.first.split() if name in names]
    names = first + [name for name in names if name not in first]
    folder = Path(args.logs)
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("*.log"):
        old.unlink()

    passed = failed = known = skipped = 0
    has_known = False
    unclosed = []
    status = 0
    slots = Slots(args.jobs)
    pending = list(names)
    running = {}
    try:
        while pending or running:
            # Collect what ended, then start what the free slots allow
            for process in [process for process in running if process.poll() is not None]:
                name, slot, out = running.pop(process)
                out.close()
                slots.give(slot)
                text = (folder / f"{name}.log").read_text(errors="replace")
                closing = CLOSING.findall(text)
                body = KNOWN.sub("", SKIPPED.sub("", CLOSING.sub("", text))).rstrip("\n")
                print(body, flush=True)
                status |= process.returncode != 0
                # A run that stops before its closing line decides nothing, as in a single run
                if len(closing) != 1:
                    unclosed.append(name)
                    continue
                passed += int(closing[0][0])
                failed += int(closing[0][1])
                for count in KNOWN.findall(text):
                    has_known = True
                    known += int(count)
                skipped += sum(int(count) for count in SKIPPED.findall(text))
            while pending:
                slot = slots.take(len(running))
                if slot is None:
                    break
                name = pending.pop(0)
                out = open(folder / f"{name}.log", "w")
                process = subprocess.Popen([args.binary] + args.arguments + [name], stdout=out,
                                           stderr=subprocess.STDOUT)
                running[process] = (name, slot, out)
            time.sleep(0.5)
    finally:
        for process in running:
            process.kill()
        slots.close()

    for name in unclosed:
        print(f"{name} ended without its closing line, see {folder / name}.log")
    if unclosed:
        return 1
    if skipped:
        print(f"{skipped} skipped")
    if has_known:
        print(f"{known} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if status or failed else 0


if __name__ == "__main__":
    sys.exit(main())
