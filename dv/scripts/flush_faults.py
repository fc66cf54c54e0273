#!/usr/bin/env python3
"""Deliberate checker faults for the flush rule, each run on a copy of the tree."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

# These are deliberate test bugs. Each one changes how the testbench observes the
# receive client stream, on a copy of the tree, and the seed test must then fail.
# The product and the tree itself are never changed.
OBSERVATION = "    if (model) rx.seen(out);\n"
FAULTY_OBSERVATION = "    if (model && !fault_drop) rx.seen(out);\n"
# Cycle in which the model first cut a period, as the observation sees it
CUT = ("    static uint64_t fault_cut = 0;\n"
       "    if (!fault_cut && model && model->counters().cut_periods) fault_cut = t;\n"
       "    bool fault_drop = false;\n")
FAULTS = [
    {
        "name": "bit_outside_rule",
        "what": "bit 0 of every word flagged unprotected is inverted once the model has cut a period",
        "code": "    if (fault_cut && (out.user & dsn::kUserUnprotected)) out.data.flip_bit(0);\n",
        "expect": r"held to the flush rule: \d+, [1-9]\d* of them outside it",
    },
    {
        "name": "unprotected_flag_lost",
        "what": "the unprotected flag is cleared on every word once the model has cut a period",
        "code": "    if (fault_cut) out.user &= ~dsn::kUserUnprotected;\n",
        "expect": r"FAIL \S+: rx client word \d+",
    },
    {
        "name": "word_lost_after_resync",
        "what": "once the words of the released blocks have left, the tenth word after the next frame start "
                "is dropped",
        "code": "    static int fault_words = -1;\n"
                "    if (fault_words < 0 && fault_cut && t > fault_cut + latency + d_rx + 2 * dsn::kFrameWords &&\n"
                "        (out.user & dsn::kUserFrameStart))\n"
                "      fault_words = 0;\n"
                "    if (fault_words >= 0 && fault_words++ == 10) fault_drop = true;\n",
        "expect": r"FAIL \S+: rx client word",
    },
]


def copy_tree(source, target):
    # Sources only, so that the copy builds from scratch in its own folder
    files = subprocess.run(["git", "-C", source, "ls-files"], check=True, capture_output=True,
                           text=True).stdout.split()
    for name in files:
        os.makedirs(os.path.dirname(os.path.join(target, name)) or target, exist_ok=True)
        shutil.copy2(os.path.join(source, name), os.path.join(target, name))


def copy_build(source, target, folder):
    """Takes the source tree's build of the bench, if its verilated model is of the
    tree's RTL, so that a fault rebuilds only what changed. Paths in the generated
    makefiles and dependency files are moved to the copy, and every file keeps its time,
    so make rebuilds whatever is stale as it would in the tree."""
    built = os.path.join(source, folder)
    generated = os.path.join(built, "Vdsn_fec.mk")
    if not os.path.exists(os.path.join(built, "Vdsn_fec")):
        return False
    rtl = [os.path.join(source, "rtl", name) for name in os.listdir(os.path.join(source, "rtl"))]
    if any(os.path.getmtime(path) > os.path.getmtime(generated) for path in rtl):
        return False
    copied = os.path.join(target, folder)
    shutil.copytree(built, copied, symlinks=True)
    for root, _, names in os.walk(copied):
        for name in names:
            path = os.path.join(root, name)
            if not name.endswith((".mk", ".d", ".dat")):
                continue
            stat = os.stat(path)
            text = open(path, errors="surrogateescape").read()
            open(path, "w", errors="surrogateescape").write(text.replace(source, target))
            os.utime(path, (stat.st_atime, stat.st_mtime))
    # Makefile changes since the build do not verilate the same RTL again
    now = time.time()
    os.utime(os.path.join(copied, "Vdsn_fec.mk"), (now, now))
    return True


def apply(target, fault):
    path = os.path.join(target, "dv/tb/tb_bench.cpp")
    text = open(path).read()
    if text.count(OBSERVATION) != 1:
        sys.exit("the observation of the client stream is not where the faults expect it")
    open(path, "w").write(text.replace(OBSERVATION, CUT + fault["code"] + FAULTY_OBSERVATION))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="reset_tx_traffic_seed41")
    parser.add_argument("--build", choices=["full", "lite"], default="full")
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("faults", nargs="*", help="fault names, all when none")
    args = parser.parse_args()
    source = subprocess.run(["git", "rev-parse", "--show-toplevel"], check=True, capture_output=True,
                            text=True).stdout.strip()
    chosen = [f for f in FAULTS if not args.faults or f["name"] in args.faults]
    binary = "build/tb_lite_plain/Vdsn_fec" if args.build == "lite" else "build/tb_plain/Vdsn_fec"

    # One copy, in which only the observation changes from fault to fault, so that each
    # fault rebuilds the testbench alone
    target = tempfile.mkdtemp(prefix="flush_faults_")
    copy_tree(source, target)
    folder = os.path.dirname(binary)
    if copy_build(source, target, folder):
        print(f"copy of the tree in {target}, with the bench build of {folder}", flush=True)
        time.sleep(1)
    bench = os.path.join(target, "dv/tb/tb_bench.cpp")
    original = open(bench).read()
    caught = 0
    for fault in chosen:
        open(bench, "w").write(original)
        apply(target, fault)
        print(f"{fault['name']}: {fault['what']}", flush=True)
        build = subprocess.run(["make", "-C", target, "TB_COVERAGE=0", f"JOBS={args.jobs}", binary],
                               capture_output=True, text=True)
        if build.returncode:
            # A fault that does not build is no kill
            print(build.stdout[-2000:] + build.stderr[-2000:])
            print(f"{fault['name']}: the copy does not build")
            continue
        run = subprocess.run([os.path.join(target, binary), "--seed", "1", "+verilator+rand+reset+2",
                              "+verilator+seed+1", args.test], capture_output=True, text=True)
        failures = [line for line in run.stdout.splitlines() if line.startswith("  FAIL")]
        notes = [line for line in run.stdout.splitlines() if "flush rule" in line]
        print("\n".join(failures[:3] + notes))
        failed = run.returncode != 0 and re.search(r"^FAIL " + re.escape(args.test), run.stdout, re.M)
        if failed and re.search(fault["expect"], run.stdout):
            caught += 1
            print(f"{fault['name']}: caught by {args.test}", flush=True)
        else:
            print(f"{fault['name']}: NOT caught by {args.test} (exit {run.returncode})", flush=True)
    if args.keep:
        print(f"copy kept in {target}")
    else:
        shutil.rmtree(target)
    print(f"{caught} of {len(chosen)} deliberate checker faults caught")
    return 0 if caught == len(chosen) else 1


if __name__ == "__main__":
    sys.exit(main())
