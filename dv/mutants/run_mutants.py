#!/usr/bin/env python3
"""Apply the rows of dv/mutants/mutants.tsv to copies of the tree and run each row's test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
SNAPSHOT = WORK / "snapshot"
CACHE = WORK / "ccache"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "result"]
# Longest baselines first
BENCHES = ["test-core", "test-top-full", "test-top-lite", "test-bch", "test-rs"]
CAUGHT = {"killed", "equivalent", "waived"}
# Processor seconds of each copy's steps
CPU, CPU_LOCK = {}, threading.Lock()

sys.path.insert(0, str(ROOT / "dv" / "scripts"))
from run_parallel import Slots  # noqa: E402


def kind(result):
    return re.split(r"[\s:]", result)[0]


def read_table():
    header, rows = [], []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#"):
            header.append(text)
        elif text.strip() and not text.startswith("id\t"):
            fields = text.split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return header, rows


def write_table(header, rows):
    lines = header + ["\t".join(COLUMNS)] + ["\t".join(row[name] for name in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def split_test(row):
    bench, _, names = row["test"].partition(":")
    return bench, [name for name in re.split(r"[,\s]+", names) if name]


def locate(lines, row):
    """Index of the row's line, 'gone', or 'ambiguous' when two places are equally near.

    A line that moved is taken at the nearest place holding its text, first as written
    and then with whitespace ignored, since formatting realigns lines.
    """
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    for same in (str.strip, lambda text: re.sub(r"\s+", "", text)):
        places = sorted((abs(i + 1 - number), i) for i, text in enumerate(lines)
                        if same(text) == same(row["old"]))
        if len(places) > 1 and places[0][0] == places[1][0]:
            return "ambiguous"
        if places:
            return places[0][1]
    return "gone"


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().split("\n") if path.exists() else []
    where = locate(lines, row)
    if isinstance(where, str):
        return where
    text = lines[where]
    lines[where] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return where + 1


def copy_tree(target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(SNAPSHOT, target, symlinks=True)


def run(command, cwd, log, timeout, env=None):
    """Exit code of a command written to the log, or None after a wall-clock time-out.

    The processor time of the command and everything it waited for is added to CPU.
    """
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    # One thread a step, so that the steps keep to their share of the processors
    environment.update({name: "1" for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS",
                                                "MKL_NUM_THREADS", "NUMBA_NUM_THREADS")})
    environment.update(env or {})
    with open(log, "a") as out:
        out.write(f"$ {' '.join(command)}\n")
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        # The whole group goes at the time-out, so that no simulation of the step runs on
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)
        timer = threading.Timer(timeout, expire)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        seconds = usage.ru_utime + usage.ru_stime
        with CPU_LOCK:
            CPU[cwd.name] = CPU.get(cwd.name, 0) + seconds
        out.write(f"{seconds:.0f} s of processor time\n")
        if expired.is_set():
            out.write(f"wall-clock time-out after {timeout} s\n")
            return None
        return process.returncode


def spent(started, copy):
    return f"{time.time() - started:.0f} s wall, {CPU.get(copy.name, 0):.0f} s processor"


def bench(copy, log, test, timeout):
    """Builds and runs a bench in a copy: 'not built', 'timeout', 'passed' or 'failed'.

    The copies share one compiler cache, keyed on paths inside the copy, so a copy
    compiles only the files that its mutant changes.
    """
    target, names = test
    make = ["make", "--no-print-directory", f"MUTANT_BENCH={target}", f"MUTANT_TESTS={' '.join(names)}"]
    cache = {"CCACHE_DIR": str(CACHE), "CCACHE_BASEDIR": str(copy), "CCACHE_NOHASHDIR": "1",
             "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}
    code = run(make + ["mutant-build"], copy, log, timeout, cache)
    if code is None or code != 0:
        return "timeout" if code is None else "not built"
    code = run(make + ["mutant-run"], copy, log, timeout)
    return "timeout" if code is None else "passed" if code == 0 else "failed"


def top_verdict(log, names):
    """Named tests that passed and that failed, from a top-level log. A test on the
    known-issue list is neither."""
    text = Path(log).read_text()
    found = lambda word, name: re.search(rf"^{word} {re.escape(name)}[ :]", text, re.M)
    return ([name for name in names if found("PASS", name)],
            [name for name in names if found("FAIL", name) and not found("KNOWN", name)])


def baseline(test, timeout):
    """Whether every named test passes on an unmodified copy, and a note."""
    started, copy = time.time(), WORK / "baseline" / test[0]
    log = WORK / f"baseline-{test[0]}.log"
    log.unlink(missing_ok=True)
    copy_tree(copy)
    state = bench(copy, log, test, timeout)
    if test[0].startswith("test-top") and state == "passed":
        missing = set(test[1]) - set(top_verdict(log, test[1])[0])
        state = f"{' '.join(sorted(missing))} did not pass" if missing else state
    return state == "passed", f"{' '.join([test[0]] + test[1])}: {state}, {spent(started, copy)}"


def prove(row, timeout):
    """Whether the row's equivalence proof passes in a copy that holds the mutant.

    A missing tool or proof, a time-out, an error or an undecided proof is no pass.
    """
    started, copy = time.time(), WORK / f"{row['id']}-proof"
    log = WORK / f"{row['id']}-proof.log"
    log.unlink(missing_ok=True)
    proof = Path("dv/mutants/eqy") / f"{row['id']}.eqy"
    copy_tree(copy)
    if not shutil.which("eqy") or not (copy / proof).exists() or isinstance(apply(copy, row), str):
        return False, "proof not run: no eqy, no proof file or no line"
    # ABC's PDR stops now and then on an internal assertion, on a different partition each
    # time. A proof whose engine ended in an error, with no partition disproved, is run
    # again, up to four times in all; four errors fail it.
    for _ in range(4):
        code = run(["eqy", "-f", "-j", "1", str(proof), "-d", "build/eqy"], copy, log, timeout)
        text = log.read_text().split("$ eqy")[-1]
        passed = code == 0 and "DONE (PASS, rc=0)" in text
        if passed or code is None or "encountered an error" not in text or "not equivalent" in text:
            break
    shutil.rmtree(copy, ignore_errors=True)
    return passed, f"proof {'passed' if passed else 'failed'} in {spent(started, copy)}"


def run_row(row, timeout, keep):
    """Result of one row on its own copy, a note, and the line it was applied at."""
    started, copy = time.time(), WORK / row["id"]
    log = WORK / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    copy_tree(copy)
    line = apply(copy, row)
    if isinstance(line, str):
        return line, "", None
    test = split_test(row)

    # The RS vectors come from the reference codec alone, so the baseline's are reused
    for vectors in (WORK / "baseline" / test[0]).glob("build/rs/vectors-*.txt"):
        (copy / "build" / "rs").mkdir(parents=True, exist_ok=True)
        shutil.copy2(vectors, copy / "build" / "rs")
    state = bench(copy, log, test, timeout)
    note = spent(started, copy)
    if state == "failed" and test[0].startswith("test-top"):
        # Only a named test that reports its failure kills, never a crash
        failed = top_verdict(log, test[1])[1]
        state, note = ("killed", f"{' '.join(failed)} failed, {note}") if failed else ("error", note)
    if not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return {"failed": "killed", "passed": "survived"}.get(state, state), note, line


def in_slot(slots, step, *args):
    """A step run once make's job pool has a slot free for it, so that the rows share the
    pool of a parallel make with the other CI steps."""
    while True:
        with CPU_LOCK:
            slot = slots.take(0)
        if slot is not None:
            break
        time.sleep(1)
    try:
        return step(*args)
    finally:
        with CPU_LOCK:
            slots.give(slot)


def test_seconds(bench_name, names):
    """Seconds that the named tests took in their bench's baseline, so that the rows of
    the longest tests start first."""
    text = (WORK / f"baseline-{bench_name}.log").read_text(errors="replace")
    return sum(float(found.group(1)) for name in names
               for found in [re.search(rf"^PASS {re.escape(name)} \(([0-9.]+) s\)", text, re.M)] if found)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="units whose rows run; empty runs all")
    parser.add_argument("--ids", default="", help="row ids to run")
    parser.add_argument("--jobs", type=int, default=2, help="builds, runs and proofs at once")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per step")
    parser.add_argument("--keep", action="store_true", help="keep the copies of the tree")
    args = parser.parse_args()

    header, rows = read_table()
    units, ids = (set(re.split(r"[,\s]+", text.strip())) - {""} for text in (args.units, args.ids))
    chosen = [row for row in rows if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    failed = False
    # A top-level row names its tests, and a decode core row may name case numbers
    for row in [row for row in chosen if split_test(row)[0] not in BENCHES or bool(split_test(row)[1])
                not in ({True} if split_test(row)[0].startswith("test-top") else
                        {False, split_test(row)[0] == "test-core"})]:
        print(f"{row['id']}: not run, no bench for test {row['test']!r}", flush=True)
        chosen.remove(row)
        failed = True
    if not chosen:
        sys.exit("no rows selected")

    # Every run copies one snapshot, so edits to the tree during a run cannot pass for kills
    started = time.time()
    shutil.rmtree(SNAPSHOT, ignore_errors=True)
    shutil.copytree(ROOT, SNAPSHOT, symlinks=True, ignore=lambda folder, names:
                    {"build", ".git"} & set(names) if Path(folder) == ROOT else set())

    # One baseline a bench with every test its rows name, which fills the compiler cache
    # before the rows of that bench start. A row counts only once its baseline passes.
    tests = {}
    for row in chosen:
        bench_name, names = split_test(row)
        tests.setdefault(bench_name, set()).update(names)
    removed, results, futures = [], {}, {}
    slots = Slots(args.jobs)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        def start_rows(name, baseline_future):
            if baseline_future.result()[0]:
                rows = sorted((row for row in chosen if split_test(row)[0] == name),
                              key=lambda row: -test_seconds(name, split_test(row)[1]))
                futures.update({row["id"]: pool.submit(in_slot, slots, run_row, row, args.timeout, args.keep)
                                for row in rows})
        baselines = {}
        for name in [name for name in BENCHES if name in tests]:
            baselines[name] = pool.submit(in_slot, slots, baseline, (name, sorted(tests[name])), args.timeout)
            baselines[name].add_done_callback(lambda future, name=name: start_rows(name, future))
        proofs = {row["id"]: pool.submit(in_slot, slots, prove, row, args.timeout)
                  for row in chosen if kind(row["result"]) == "equivalent"}
        for future in baselines.values():
            good, note = future.result()
            print(f"baseline {note}", flush=True)
            failed |= not good

        # A row counts only when its baseline passed
        for row in chosen:
            while not baselines[split_test(row)[0]].done() or (
                    baselines[split_test(row)[0]].result()[0] and row["id"] not in futures):
                time.sleep(1)
            label = f"{row['id']} {row['file']}:{row['line']} {row['test']}"
            if row["id"] not in futures:
                print(f"{label}: not run, its baseline fails", flush=True)
                continue
            result, note, line = futures[row["id"]].result()
            if line:
                row["line"] = str(line)
            if result in ("not built", "gone"):
                reason = "it does not build" if result == "not built" else "its line is gone"
                print(f"{label}: removed from the table, {reason}", flush=True)
                removed.append(row["id"])
                continue

            # A survivor keeps a recorded waiver, and a recorded equivalence while its proof passes
            if result == "survived" and kind(row["result"]) == "equivalent":
                proved, proof_note = proofs[row["id"]].result()
                note += f", {proof_note}"
                result = "equivalent" if proved else "survived"
            elif result == "survived" and kind(row["result"]) in ("waived", "known"):
                result = kind(row["result"])
            if result in ("killed", "survived"):
                row["result"] = result
            print(f"{label}: {result} ({note})", flush=True)
            results[row["id"]] = result
            failed |= result not in CAUGHT | {"known"}

    rows = [row for row in rows if row["id"] not in removed]
    write_table(header, rows)
    waived = [row["id"] for row in rows if kind(row["result"]) == "waived"]
    if len(waived) > 2:
        print(f"more than two rows waived: {' '.join(waived)}", flush=True)
        failed = True
    counts = {}
    for result in results.values():
        counts[result] = counts.get(result, 0) + 1
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {summary}; {len(removed)} removed; "
          f"{time.time() - started:.0f} s wall, {sum(CPU.values()):.0f} s of processor time", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
