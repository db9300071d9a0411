#!/usr/bin/env python3
# Mutant apply and run

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import draw  # noqa: E402

ROOT = draw.ROOT
OUT = os.path.join(ROOT, "build", "mutants")
BUILD_LIMIT = 1200
RUN_LIMIT = 600
MAX_WAIVERS = 2

# Unit tests: file list, top module, extra Verilator options, plusargs
TESTS = {
    "cfg": ("dv/unit/cfg/tb_cfg.f", "tb_cfg", [], []),
    "xni": ("dv/unit/xni/tb_xni.f", "tb_xni", [], []),
    "alloc": ("dv/unit/alloc/tb_alloc.f", "tb_alloc", [], []),
    "router": ("dv/unit/router/tb_router.f", "tb_router", [], []),
    "link": ("dv/unit/link/tb_link.f", "tb_link", [], []),
    "tni": ("dv/unit/tni/ynk_tile_ni_tb.f", "ynk_tile_ni_tb", [], []),
    "tni_axi": (
        "dv/unit/tni_axi/tb_tni_axi.f", "tb_tni_axi",
        ["-Wno-lint", "-Wno-style", "-DTB_ENTRIES=64"], ["+seed=1"],
    ),
}

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def build_and_run(folder, test):
    """Build one unit test in folder and return (verdict, detail)."""
    flist, top, extra, plusargs = TESTS[test]
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", "1"]
    # Compile the C++ at -O0, because the compile takes minutes and every test runs in seconds
    command += ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
    command += extra + ["-f", flist, "--top-module", top, "-Mdir", "obj", "-o", "tb"]
    with open(os.path.join(folder, "build.log"), "w") as log:
        try:
            built = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=BUILD_LIMIT)
        except subprocess.TimeoutExpired:
            return "not built", "build time-out"
    if built.returncode != 0:
        return "not built", "see build.log"

    try:
        ran = subprocess.run([os.path.join("obj", "tb")] + plusargs, cwd=folder,
                             capture_output=True, text=True, timeout=RUN_LIMIT)
    except subprocess.TimeoutExpired:
        return "no verdict", "wall-clock time-out"
    output = ran.stdout + ran.stderr
    with open(os.path.join(folder, "run.log"), "w") as log:
        log.write(output)

    # Decide from the testbench's own report
    counts = SUMMARY.findall(output)
    if "Assertion failed" in output:
        return "fails", "assertion"
    if counts:
        passed, failed = (int(value) for value in counts[-1])
        if failed:
            watchdog = " (watchdog)" if "watchdog" in output else ""
            return "fails", "%d failed%s" % (failed, watchdog)
        if ran.returncode == 0:
            return "passes", "%d passed" % passed
    if ran.returncode != 0 and re.search(r"%Error: dv/", output):
        return "fails", "testbench error"
    return "no verdict", "exit %d without a summary line" % ran.returncode


def copy_tree(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part))


def apply(folder, row):
    """Apply the row's one-line change in the copy. Return False if its line is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        # Follow the line if edits above it moved it, but only to one exact match
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def baseline(test):
    folder = os.path.join(OUT, "base_" + test)
    copy_tree(folder)
    verdict, detail = build_and_run(folder, test)
    say("baseline %-8s %s (%s)" % (test, verdict, detail))
    return verdict == "passes"


def run_mutant(row, clean):
    folder = os.path.join(OUT, row["id"])
    copy_tree(folder)
    where = "%s:%s" % (row["file"], row["line"])
    if not clean.get(row["test"]):
        result, detail = "no verdict", "unmutated %s test does not pass" % row["test"]
    elif not apply(folder, row):
        result, detail = "line gone", "old text not found"
    else:
        verdict, detail = build_and_run(folder, row["test"])
        result = {"fails": "killed", "passes": "survived"}.get(verdict, verdict)
        if result == "survived" and row["waiver"]:
            result = "waived"
    say("%s %-7s %-40s %-9s %s (%s)" % (row["id"], row["unit"], where, result, row["test"], detail))
    return row, result, detail


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its unit test.")
    parser.add_argument("--units", nargs="+", help="units to run (default: rows marked active)")
    parser.add_argument("--ids", nargs="+", help="mutant ids to run")
    parser.add_argument("--jobs", type=int, default=2, help="mutants built at once (at most 2)")
    args = parser.parse_args()

    rows = draw.read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    elif args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    else:
        rows = [row for row in rows if row["status"] == "active"]
    if not rows:
        print("error: no mutant selected")
        return 1
    waivers = sum(1 for row in draw.read_table() if row["waiver"])
    if waivers > MAX_WAIVERS:
        print("error: %d waivers in the table, at most %d allowed" % (waivers, MAX_WAIVERS))
        return 1

    # Check every unmutated test first, so a broken test never counts as a kill
    os.makedirs(OUT, exist_ok=True)
    jobs = max(1, min(args.jobs, 2))
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        clean = dict(zip(tests, pool.map(baseline, tests)))
        results = list(pool.map(lambda row: run_mutant(row, clean), rows))

    # Record and summarize
    label = "_".join(args.ids or args.units or ["active"])
    with open(os.path.join(OUT, "results_%s.tsv" % label), "w") as handle:
        handle.write("id\tunit\ttest\tresult\tdetail\n")
        for row, result, detail in results:
            handle.write("%s\t%s\t%s\t%s\t%s\n" % (row["id"], row["unit"], row["test"], result, detail))
    tally = {}
    for _, result, _ in results:
        tally[result] = tally.get(result, 0) + 1
    print("%d killed, %d survived, %d not built" % (
        tally.get("killed", 0), tally.get("survived", 0), tally.get("not built", 0)))
    others = ["%d %s" % (tally[name], name) for name in ("waived", "line gone", "no verdict") if name in tally]
    if others:
        print(", ".join(others))
    passed = tally.get("killed", 0)
    failed = len(results) - passed - tally.get("waived", 0)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
