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

# Results that count as caught. A waiver gives its reason after a colon (waived: ...).
CAUGHT = {"killed", "equivalent", "waived"}

# A survivor that has neither a killing test nor a proof yet stays listed as a known
# issue with its reason (known survivor: ...). It does not fail the run, and a run that
# kills it records the kill.
KNOWN = {"known"}


# A top-level row names the build and its tests (test-top-lite:NAME,NAME). Its copy gets
# that one testbench build, and only those tests run.
TOP_CONFIGS = {"test-top-lite": "lite", "test-top-full": "full"}
CACHE = WORK / "ccache"

# Benches whose builds take longest, so their baselines start first and their rows last
SLOW_TARGETS = {"test-core"}

# Unit benches in the copies are built without coverage counters, which the table does
# not read and which take most of the decode core's compile time. Baselines build the
# same way, so a row and its baseline run the same binary but for the mutated line.
UNIT_MAKE_VARIABLES = ["COVER_FLAGS=", "CORE_COVER_SV="]


def unit_make(copy, build_jobs, targets):
    """Make command of a unit bench in a copy.

    Where ccache is installed, objects whose source is unchanged come from the cache that
    every copy shares: the testbench, the model and, for a mutant that keeps the design's
    signals, all but a few of Verilator's files. The precompiled header is not forced in,
    because the cache cannot compare it between copies; every file includes it anyway.
    """
    command = ["make", f"JOBS={build_jobs}"] + targets + UNIT_MAKE_VARIABLES
    if not shutil.which("ccache"):
        return command
    return ["env", f"CCACHE_DIR={CACHE}", f"CCACHE_BASEDIR={copy}", "CCACHE_NOHASHDIR=1",
            "CCACHE_SLOPPINESS=time_macros,include_file_mtime,include_file_ctime"] \
        + command + ["OBJCACHE=ccache", "VK_PCH_I_FAST=", "VK_PCH_I_SLOW="]

# Equivalence proofs run in the mutant's copy, whose rtl/ holds the mutant, and read the
# design from the snapshot beside it (../snapshot/rtl/)
PROOFS = ROOT / "dv" / "mutants" / "eqy"

# Simulator of the top-level builds, set from the command line
SIMULATOR = ["sim"]

# Top-level folders that a copy leaves out
SKIPPED = {"build", ".git"}


def kind(result):
    return re.split(r"[\s:]", result)[0]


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
    database = subprocess.run(["make", "-pq", test], cwd=tree, capture_output=True, text=True,
                              env=clean_environment()).stdout
    match = re.search(r"^" + re.escape(test) + r":(?!=)(.*)$", database, re.MULTILINE)
    if not match:
        sys.exit(f"no make rule for {test}")
    return match.group(1).split()


def split_test(row):
    """Make target of a row's test and the top-level test names it gives."""
    target, _, names = row["test"].partition(":")
    return target, [name for name in re.split(r"[,\s]+", names) if name]


def start_order(target):
    """Longest builds start first: the decode core's bench, then the top level."""
    return 0 if target in SLOW_TARGETS else 1 if target in TOP_CONFIGS else 2


def row_order(row):
    """Top-level rows first, then the unit rows, the decode core's last. A unit row waits
    for its baseline, whose objects the cache then holds, so it starts once that is likely
    done."""
    target = split_test(row)[0]
    return 0 if target in TOP_CONFIGS else 2 if target in SLOW_TARGETS else 1


def is_top(row):
    return split_test(row)[0] in TOP_CONFIGS


def top_verdict(log, names):
    """Outcome of a top-level run from its log: every named test passed, or which failed."""
    text = Path(log).read_text()
    passed = {name for name in names if re.search(r"^PASS " + re.escape(name) + r" ", text, re.M)}
    failed = [name for name in names
              if re.search(r"^FAIL " + re.escape(name) + r":", text, re.M)
              and not re.search(r"^KNOWN " + re.escape(name) + r":", text, re.M)]
    return passed, failed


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


def top_steps(config, names, build_jobs):
    build = ["make", "mutant-tb", f"MUTANT_TB_CONFIG={config}", f"JOBS={build_jobs}",
             f"MUTANT_CACHE_DIR={CACHE}", f"MUTANT_SIM={SIMULATOR[0]}"]
    run_top = ["make", "mutant-top", f"MUTANT_TB_CONFIG={config}", f"MUTANT_TESTS={' '.join(names)}"]
    return build, run_top


def baseline(target, names, timeout, build_jobs):
    """Runs a test on an unmodified copy; returns whether it passes, and a note."""
    label = target
    copy = WORK / "baseline" / label
    log = WORK / f"baseline-{label}.log"
    log.unlink(missing_ok=True)
    copy_tree(copy)
    started = time.time()
    if target in TOP_CONFIGS:
        build, run_top = top_steps(TOP_CONFIGS[target], names, build_jobs)
        code = run(build, copy, log, timeout)
        if code == 0:
            code = run(run_top, copy, log, timeout)
            passed, _ = top_verdict(log, names)
            missing = [name for name in names if name not in passed]
            if missing:
                code = code or 1
                label += f" ({' '.join(missing)} did not pass)"
    else:
        code = run(unit_make(copy, build_jobs, [target]), copy, log, timeout)
    shutil.rmtree(copy, ignore_errors=True)
    return code == 0, f"{label}, {time.time() - started:.0f} s"


def has_proof(row):
    return row["result"].startswith("equivalent")


def prove(row, timeout):
    """Runs the row's equivalence proof in a copy of its own; returns whether it passed, and a note.

    Proofs start with the run, beside the rows, because they take longer than any build. A
    missing tool or proof file, a time-out, a non-zero exit or a log without eqy's closing
    PASS line all leave the claim unbacked.
    """
    copy = WORK / f"{row['id']}-proof"
    log = WORK / f"{row['id']}-proof.log"
    log.unlink(missing_ok=True)
    # The proof file is taken from the snapshot too, like the design it reads
    proof = SNAPSHOT / PROOFS.relative_to(ROOT) / f"{row['id']}.eqy"
    started = time.time()
    if not shutil.which("eqy") or not proof.exists():
        return False, f"no eqy or no {proof.relative_to(SNAPSHOT)}"
    copy_tree(copy)
    state, _ = apply(copy, row)
    if state != "applied":
        shutil.rmtree(copy, ignore_errors=True)
        return False, f"line {state}"
    code = run(["eqy", "-f", "-j", "2", str(proof), "-d", "build/eqy"], copy, log, timeout)
    passed = code == 0 and "DONE (PASS" in log.read_text()
    shutil.rmtree(copy, ignore_errors=True)
    return passed, f"equivalence {'proved' if passed else 'not proved'} in {time.time() - started:.0f} s"


def run_row(row, timeout, keep, build_jobs, proofs, baselines):
    """Applies one row to its own copy and runs its test; returns the result and a note."""
    target, names = split_test(row)
    if target not in TOP_CONFIGS:
        concurrent.futures.wait([future for future, key in baselines.items() if key == target])
    copy = WORK / row["id"]
    log = WORK / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    copy_tree(copy)
    state, line = apply(copy, row)
    if state != "applied":
        shutil.rmtree(copy, ignore_errors=True)
        return state, "", None
    notes = [] if line == int(row["line"]) else [f"applied at line {line}"]
    started = time.time()

    if target in TOP_CONFIGS:
        build, run_test = top_steps(TOP_CONFIGS[target], names, build_jobs)
    else:
        build = unit_make(copy, build_jobs, build_step(target, copy))
        run_test = unit_make(copy, build_jobs, [target])
    code = run(build, copy, log, timeout)
    built = time.time()
    if code is None:
        result = "timeout"
    elif code != 0:
        result = "not built"
    else:
        code = run(run_test, copy, log, timeout)
        if code is None:
            result = "timeout"
        elif code == 0:
            result = "survived"
        elif target not in TOP_CONFIGS:
            result = "killed"
        else:
            # A kill is a failed check, assertion or cycle watchdog of a named test. A run
            # that ends any other way (a crash, an unknown test) decides nothing.
            _, failed = top_verdict(log, names)
            result = "killed" if failed else "error"
            if failed:
                notes.append(f"failed {' '.join(failed)}")
    notes.append(f"build {built - started:.0f} s, run {time.time() - built:.0f} s")

    # A survivor recorded as equivalent keeps that result only while its proof passes
    if result == "survived" and has_proof(row):
        passed, note = proofs[row["id"]].result()
        result = "proved" if passed else "unproved"
        notes.append(note)
    if not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return result, ", ".join(notes), line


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
    parser.add_argument("--jobs", type=int, default=3, help="mutants run at once, at most 4")
    parser.add_argument("--build-jobs", type=int, default=2, help="make jobs of each build")
    parser.add_argument("--simulator", default="sim", choices=["sim", "verilator"],
                        help="simulator of the top-level builds (MUTANT_SIM)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build or run")
    parser.add_argument("--keep", action="store_true", help="keep the copies of the tree")
    parser.add_argument("--prune", action="store_true",
                        help="only remove the rows whose line is gone, and run nothing")
    args = parser.parse_args()

    SIMULATOR[0] = args.simulator
    header, rows = read_table()
    if args.prune:
        return prune(header, rows)
    units = set(re.split(r"[,\s]+", args.units.strip())) - {""}
    ids = set(re.split(r"[,\s]+", args.ids.strip())) - {""}
    chosen = [row for row in rows
              if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not chosen:
        sys.exit("no rows selected")
    failed = False
    # A top-level row names its tests, and a unit row only its make target
    for row in chosen:
        if is_top(row) != bool(split_test(row)[1]):
            print(f"{row['id']}: not run, its test {row['test']!r} should be "
                  f"test-top-lite:NAME,... or test-top-full:NAME,... or a unit target", flush=True)
            failed = True
    chosen = [row for row in chosen if is_top(row) == bool(split_test(row)[1])]

    jobs = max(1, min(args.jobs, 4))
    WORK.mkdir(parents=True, exist_ok=True)
    copy_tree(SNAPSHOT, ROOT)
    started = time.time()

    # Each test runs on an unmodified copy as well, since a row means nothing when its test
    # fails there. The baselines run beside the rows, slowest first, and a row counts only
    # once its baseline has passed.
    names_of = {}
    for row in chosen:
        names_of.setdefault(split_test(row)[0], set()).update(split_test(row)[1])
    order = sorted(names_of, key=start_order)
    removed = []
    proved = [row for row in chosen if has_proof(row)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(proved))) as proof_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        proofs = {row["id"]: proof_pool.submit(prove, row, args.timeout) for row in proved}
        baselines = {pool.submit(baseline, key, sorted(names_of[key]), args.timeout,
                                 args.build_jobs): key for key in order}
        ordered = sorted(chosen, key=row_order)
        futures = {pool.submit(run_row, row, args.timeout, args.keep, args.build_jobs, proofs,
                               baselines): row
                   for row in ordered}
        passing = set()
        for future in concurrent.futures.as_completed(baselines):
            key = baselines[future]
            good, note = future.result()
            if good:
                print(f"baseline {note}: passes", flush=True)
                passing.add(key)
            else:
                print(f"baseline {note}: FAILS on the unmodified tree, its rows do not count "
                      f"(see build/mutants/baseline-*.log)", flush=True)
                failed = True
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result, note, line = future.result()
            label = f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}"
            if split_test(row)[0] not in passing:
                print(f"{label}: {result}, not counted as its baseline fails", flush=True)
                continue
            # The table follows a line that moved, so the next run finds it first time
            if line:
                row["line"] = str(line)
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
            if result == "error":
                print(f"{label}: the run ended without a verdict, see build/mutants/"
                      f"{row['id']}.log ({note})", flush=True)
                failed = True
                continue
            if result == "proved" or (result == "survived" and row["result"].startswith("waived")):
                print(f"{label}: survived, recorded as {row['result']} ({note})", flush=True)
            elif result == "survived" and kind(row["result"]) in KNOWN:
                print(f"{label}: survived, listed as {row['result']} ({note})", flush=True)
            elif result == "unproved":
                print(f"{label}: survived and its equivalence proof fails ({note})", flush=True)
                row["result"] = "survived"
            else:
                row["result"] = result
                print(f"{label}: {result} ({note})", flush=True)
            if kind(row["result"]) not in CAUGHT | KNOWN:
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
            key = kind(row["result"]) or "not run"
            counts[key] = counts.get(key, 0) + 1
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {summary}; {len(removed)} removed; {time.time() - started:.0f} s", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
