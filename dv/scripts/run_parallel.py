#!/usr/bin/env python3
"""Run the CI set of a top-level testbench binary as one process per test, several at once."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
from pathlib import Path

CLOSING = re.compile(r"^(\d+) passed, (\d+) failed$", re.M)
KNOWN = re.compile(r"^(\d+) known issues failed as listed$", re.M)
SKIPPED = re.compile(r"^(\d+) skipped$", re.M)


def ci_tests(binary):
    listing = subprocess.run([binary, "--list"], capture_output=True, text=True, check=True).stdout
    return [fields[0] for fields in (line.split() for line in listing.splitlines())
            if len(fields) == 2 and fields[1] == "ci"]


def run_one(binary, arguments, name, folder):
    log = folder / f"{name}.log"
    with open(log, "w") as out:
        code = subprocess.run([binary] + arguments + [name], stdout=out, stderr=subprocess.STDOUT).returncode
    return name, code, log.read_text()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2, help="tests run at once")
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
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, args.binary, args.arguments, name, folder) for name in names]
        for future in concurrent.futures.as_completed(futures):
            name, code, text = future.result()
            closing = CLOSING.findall(text)
            body = KNOWN.sub("", SKIPPED.sub("", CLOSING.sub("", text))).rstrip("\n")
            print(body, flush=True)
            status |= code != 0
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
