#!/usr/bin/env python3
"""Sum the closing lines of the test logs into one."""
import re
import sys
from pathlib import Path

CLOSING = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed(?:, (\d+) skipped)?\s*$")


def main() -> int:
    log_dir = Path(sys.argv[1])
    passed = failed = skipped = 0
    status = 0
    for name in sys.argv[2:]:
        log = log_dir / f"{name}.log"
        found = None
        if log.exists():
            for line in log.read_text(errors="replace").splitlines():
                match = CLOSING.match(line.strip())
                if match:
                    found = match
        if found is None:
            print(f"{name}: no closing result line, counted as a failure")
            failed += 1
            status = 1
            continue
        passed += int(found.group(1))
        failed += int(found.group(2))
        skipped += int(found.group(3) or 0)
        print(f"{name}: {found.group(0).strip()}")
    if failed:
        status = 1
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    return status


if __name__ == "__main__":
    sys.exit(main())
