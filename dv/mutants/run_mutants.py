#!/usr/bin/env python3
"""Apply the rows of dv/mutants/mutants.tsv to copies of the tree and run each row's test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"

# The baseline and every mutant copy the same snapshot, so edits to the tree during a run
# cannot pass for kills
SNAPSHOT = WORK / "snapshot"

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "result"]

# Results that count as caught, and results kept over a later survival
CAUGHT = {"killed", "equivalent", "waived"}
STICKY = {"equivalent", "waived"}

# The top-level test builds its models inside its own recipe, so its build step is named here
BUILD_STEPS = {"test-top": ["tb-build"]}

# Top-level folders that a copy leaves out
SKIPPED = {"build", ".git"}


def read_table():
    header, rows = [], []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            header.append(text)
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(header, rows):
    out = [line for line in header if line.startswith("#")]
    out.append("\t".join(COLUMNS))
    out += ["\t".join(row[name] for name in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(out) + "\n")


def clean_environment():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def copy_tree(target, source=None):
    source = source or SNAPSHOT
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in source.iterdir():
        if entry.name in SKIPPED:
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name, symlinks=True)
        else:
            shutil.copy2(entry, target / entry.name)


def run(command, cwd, log, timeout):
    """Run a command into the log; return its exit code, or None on a wall-clock time-out."""
    with open(log, "a") as out:
        out.write(f"$ {' '.join(command)}\n")
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=clean_environment(), start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"wall-clock time-out after {timeout} s\n")
            return None


def build_step(test, tree):
    """Make targets that build a test without running it."""
    if test in BUILD_STEPS:
        return BUILD_STEPS[test]
    database = subprocess.run(["make", "-pq", test], cwd=tree, capture_output=True, text=True,
                              env=clean_environment()).stdout
    match = re.search(r"^" + re.escape(test) + r":(?!=)(.*)$", database, re.MULTILINE)
    if not match:
        sys.exit(f"no make rule for {test}")
    return match.group(1).split()


def squeeze(text):
    return re.sub(r"\s+", "", text)


def nearest(places, number):
    """The place nearest to the recorded line, 'gone', or 'ambiguous' on a tie."""
    found = sorted((abs(i + 1 - number), i) for i in places)
    if not found:
        return "gone"
    if len(found) > 1 and found[0][0] == found[1][0]:
        return "ambiguous"
    return found[0][1]


def locate(lines, row):
    """Index of the row's line in the copy, 'gone', or 'ambiguous'.

    A line that moved is taken at the nearest place holding its text, first as written and
    then with whitespace ignored, since formatting realigns lines.
    """
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    exact = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if exact:
        return nearest(exact, number)
    old = squeeze(row["old"])
    return nearest([i for i, text in enumerate(lines) if squeeze(text) == old], number)


def apply(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return "gone", None
    lines = path.read_text().split("\n")
    where = locate(lines, row)
    if isinstance(where, str):
        return where, None
    indent = lines[where][:len(lines[where]) - len(lines[where].lstrip())]
    lines[where] = indent + row["new"]
    path.write_text("\n".join(lines))
    return "applied", where + 1


def baseline(test, timeout):
    copy = WORK / "baseline" / test
    log = WORK / f"baseline-{test}.log"
    log.unlink(missing_ok=True)
    copy_tree(copy)
    code = run(["make", test], copy, log, timeout)
    shutil.rmtree(copy, ignore_errors=True)
    return code == 0


def run_row(row, timeout, keep):
    copy = WORK / row["id"]
    log = WORK / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    copy_tree(copy)
    state, line = apply(copy, row)
    if state != "applied":
        shutil.rmtree(copy, ignore_errors=True)
        return state, ""
    note = "" if line == int(row["line"]) else f"applied at line {line}"

    steps = build_step(row["test"], copy)
    code = run(["make"] + steps, copy, log, timeout)
    if code is None:
        result = "timeout"
    elif code != 0:
        result = "not built"
    else:
        code = run(["make", row["test"]], copy, log, timeout)
        result = "timeout" if code is None else ("survived" if code == 0 else "killed")
    if not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return result, note


def prune(header, rows):
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().split("\n") if path.exists() else []
        if locate(lines, row) == "gone":
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']}: removed from the "
                  f"table, its line is gone")
        else:
            kept.append(row)
    write_table(header, kept)
    print(f"{len(rows) - len(kept)} removed, {len(kept)} rows left")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="",
                        help="units whose rows run, by commas or spaces; empty runs every row")
    parser.add_argument("--ids", default="", help="row ids to run, separated by commas or spaces")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once, at most 2")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build or run")
    parser.add_argument("--keep", action="store_true", help="keep the copies of the tree")
    parser.add_argument("--prune", action="store_true",
                        help="only remove the rows whose line is gone, and run nothing")
    args = parser.parse_args()

    header, rows = read_table()
    if args.prune:
        return prune(header, rows)
    units = set(re.split(r"[,\s]+", args.units.strip())) - {""}
    ids = set(re.split(r"[,\s]+", args.ids.strip())) - {""}
    chosen = [row for row in rows
              if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not chosen:
        sys.exit("no rows selected")
    jobs = max(1, min(args.jobs, 2))
    WORK.mkdir(parents=True, exist_ok=True)
    copy_tree(SNAPSHOT, ROOT)
    failed = False

    # The unmodified tree must pass each test first, or its rows mean nothing
    runnable = []
    for test in sorted({row["test"] for row in chosen}):
        started = time.time()
        if baseline(test, args.timeout):
            print(f"baseline {test}: passes ({time.time() - started:.0f} s)", flush=True)
            runnable.append(test)
        else:
            print(f"baseline {test}: FAILS on the unmodified tree, its rows were not run "
                  f"(see build/mutants/baseline-{test}.log)", flush=True)
            failed = True
    chosen = [row for row in chosen if row["test"] in runnable]

    removed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row, args.timeout, args.keep): row for row in chosen}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result, note = future.result()
            label = f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}"
            if result in ("not built", "gone"):
                reason = "does not build" if result == "not built" else "its line is gone"
                print(f"{label}: removed from the table, {reason}", flush=True)
                removed.append(row["id"])
                continue
            if result == "ambiguous":
                print(f"{label}: not run, its line moved and two places hold its text",
                      flush=True)
                failed = True
                continue
            if result == "survived" and row["result"].split(" ")[0] in STICKY:
                print(f"{label}: survived, recorded as {row['result']}", flush=True)
            else:
                row["result"] = result
                print(f"{label}: {result}{' (' + note + ')' if note else ''}", flush=True)
            if row["result"].split(" ")[0] not in CAUGHT:
                failed = True

    rows = [row for row in rows if row["id"] not in removed]
    write_table(header, rows)

    # Waivers and equivalence claims need their backing
    waived = [row["id"] for row in rows if row["result"].startswith("waived")]
    if len(waived) > 2:
        print(f"more than two rows waived: {' '.join(waived)}", flush=True)
        failed = True
    for row in rows:
        proof = ROOT / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy"
        if row["result"].startswith("equivalent") and not proof.exists():
            print(f"{row['id']}: recorded as equivalent but {proof.relative_to(ROOT)} is missing",
                  flush=True)
            failed = True

    counts = {}
    for row in rows:
        if row in chosen:
            key = row["result"].split(" ")[0] or "not run"
            counts[key] = counts.get(key, 0) + 1
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {summary}; {len(removed)} removed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
