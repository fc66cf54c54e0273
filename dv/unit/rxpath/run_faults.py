#!/usr/bin/env python3
"""Run the receive decode path test on copies of the tree, each with one planted fault.

Arguments: build folder, parallel runs, and optionally the fault ids to run.
"""
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path("dv/unit/rxpath/faults.tsv")


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        ident, path, number, old, new, what = line.split("\t")
        rows.append((ident, path, int(number), old, new, what))
    return rows


def run_fault(row, build):
    ident, path, number, old, new, what = row
    copy = Path(build) / "rxpath-faults" / ident
    subprocess.run(["rm", "-rf", str(copy)], check=True)
    copy.mkdir(parents=True)
    files = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
    subprocess.run(["cp", "--parents", *[f for f in files if Path(f).is_file()], str(copy)], check=True)
    source = copy / path
    lines = source.read_text().split("\n")
    if lines[number - 1].strip() != old.strip():
        return ident, "line gone", what
    lines[number - 1] = lines[number - 1].replace(old.strip(), new.strip())
    source.write_text("\n".join(lines))
    log = copy / "test.log"
    with log.open("w") as out:
        subprocess.run(["make", "--no-print-directory", "BUILD=build", "test-rxpath"], cwd=copy,
                       stdout=out, stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    build_log = copy / "build" / "rxpath" / "build.log"
    if build_log.exists() and "%Error" in build_log.read_text(errors="replace"):
        return ident, "no build", what
    caught = [run for run in ("verilator", "sim") if f"FAIL rxpath-{run}" in text]
    verdict = "killed by " + " and ".join(caught) if caught else "survived"
    return ident, verdict, what


def main() -> int:
    build = sys.argv[1] if len(sys.argv) > 1 else "build"
    jobs = int(sys.argv[2]) if len(sys.argv) > 2 else 2
    picked = sys.argv[3:]
    rows = [row for row in read_table() if not picked or row[0] in picked]
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_fault(row, Path(build).resolve()), rows))
    status = 0
    for ident, verdict, what in results:
        print(f"{ident}  {verdict:28}  {what}")
        if not verdict.startswith("killed"):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
