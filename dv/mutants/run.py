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
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import draw  # noqa: E402

ROOT = draw.ROOT
OUT = os.path.join(ROOT, "build", "mutants")
SELECT = "dv/mutants/ynk_mutant_pkg.sv"
WATCHDOG = "dv/mutants/ynk_mutant_watchdog.sv"
CYCLE_FACTOR = 4
BUILD_LIMIT = 2400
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
    "top": (
        "rtl/ynk_noc_top.f", "ynk_tb_top",
        ["-Wno-WIDTH", "-Wno-TIMESCALEMOD", "-Wno-lint", "-Wno-style", "-fno-inline",
         "-Irtl/include", "-Idv/tb", "-Idv/bind", "-GMESH_X=2", "-GMESH_Y=2"],
        ["+seed=1", "+verilator+seed+1", "+verilator+rand+reset+2"],
    ),
}

# Top-level tests on the 2x2 mesh that the top rows run, one after another, with their cases
TOP_TESTS = [
    ("regs", ""),
    ("fault_log", ""),
    ("quota_two_part", "dv/tests/cases/two_rows_2x2.apb"),
    ("reset_ctrl", ""),
    ("reconf_exclude", ""),
    ("grant_reclaim", ""),
    ("reset_status", ""),
    ("xni_exclude", ""),
]
TOP_SOURCES = ["dv/model/ynk_model_pkg.sv", "dv/tb/ynk_tb_if.sv", "dv/tb/ynk_fault_inject.sv",
               "dv/tb/ynk_tb_pkg.sv"]
TOP_MAIN = "dv/tb/ynk_tb_top.sv"

# Unit tests simulated with Icarus Verilog, whose X values show reads outside an array that
# Verilator folds back into it: sources, top module, parameters. Their mutants are built
# one at a time with the plain new text, because each build takes a second.
ICARUS = {
    "bcast": (["dv/unit/bcast/tb_bcast.v", "rtl/tni/ynk_tni_bcast.v"], "tb_bcast"),
}

# C++ optimization of each build. The cfg, xni and router rows each simulate tens of
# thousands of cycles, which -O1 runs several times faster than -O0 for about twice the
# compile.
OPTIMIZE = {"cfg": "-O1", "xni": "-O1", "router": "-O1"}

# Longest builds first, so that the two build slots end close together
BUILD_ORDER = ["top", "router", "cfg", "tni", "xni", "tni_axi", "alloc", "link", "bcast"]

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
FAIL_LINE = re.compile(r"^FAIL ([A-Za-z0-9_]+)", re.MULTILINE)
FIRST_FAIL = re.compile(r"^FAIL:?\s+([A-Za-z0-9_]+)")
CYCLES = re.compile(r"^mutant watchdog: (\d+) cycles", re.MULTILINE)
ASSIGN = re.compile(r"^(?P<lhs>[^=!<>]*?[^=!<>\s]\s*)(?P<op><=|=)(?!=)\s*(?P<rhs>.+?)\s*;\s*$")
CONDITION = re.compile(r"^(?P<head>(?:end\s+)?(?:else\s+)?if\s*)\(")
print_lock = threading.Lock()
LIMITS = {}


def say(text):
    with print_lock:
        print(text, flush=True)


def build(folder, test):
    """Build one unit test in folder. Return None, or the reason it did not build."""
    if test in ICARUS:
        sources, top = ICARUS[test]
        os.makedirs(os.path.join(folder, "obj"), exist_ok=True)
        command = ["iverilog", "-g2005", "-Irtl/include", "-s", top, "-o", "obj/tb"] + sources
        with open(os.path.join(folder, "build.log"), "w") as log:
            try:
                built = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                       timeout=BUILD_LIMIT)
            except subprocess.TimeoutExpired:
                return "build time-out"
        return None if built.returncode == 0 else "see %s" % os.path.relpath(
            os.path.join(folder, "build.log"), ROOT)
    flist, top, extra, _ = TESTS[test]
    with open(os.path.join(folder, "mutant_bind.sv"), "w") as handle:
        handle.write("bind %s ynk_mutant_watchdog u_mutant_watchdog (.clk(clk));\n" % top)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", "1"]
    level = OPTIMIZE.get(test, "-O0")
    command += ["-MAKEFLAGS", "OPT_FAST=%s OPT_SLOW=-O0 OPT_GLOBAL=%s" % (level, level)]

    # Keep long loops rolled, as the Makefile does, because the testbench tasks inlined
    # into them fill the C++ otherwise
    command += ["--unroll-stmts", "1000"]
    command += extra + [SELECT, WATCHDOG, "mutant_bind.sv", "-f", flist]
    if test == "top":
        binds = sorted(os.path.join("dv", "bind", name)
                       for name in os.listdir(os.path.join(folder, "dv", "bind"))
                       if name.endswith(".sv"))
        command += TOP_SOURCES + binds + [TOP_MAIN]
    command += ["--top-module", top, "-Mdir", "obj", "-o", "tb"]
    with open(os.path.join(folder, "build.log"), "w") as log:
        try:
            built = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   timeout=BUILD_LIMIT)
        except subprocess.TimeoutExpired:
            return "build time-out"
    return None if built.returncode == 0 else "see %s" % os.path.relpath(
        os.path.join(folder, "build.log"), ROOT)


def execute(command, folder, known=()):
    """Run a test binary and return (output, exit code), or None after RUN_LIMIT seconds.

    The run is stopped at its first FAIL line that names no known failure, because the
    verdict is settled there and the rest of the suite would only cost time.
    """
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace")
    timer = threading.Timer(RUN_LIMIT, process.kill)
    timer.start()
    lines = []
    try:
        for line in process.stdout:
            lines.append(line)
            failing = FIRST_FAIL.match(line)
            if failing and failing.group(1) not in known:
                lines.append("mutant run stopped at the first failure\n")
                process.kill()
                break
        process.stdout.close()
        code = process.wait()
    finally:
        expired = not timer.is_alive()
        timer.cancel()
    if expired:
        return None
    return "".join(lines), code


def run(folder, test, mutant, log_name, cycles=0, first=""):
    """Run a built test and return (verdict, detail, cycles) from its own report."""
    if test == "top":
        return run_top(folder, mutant, log_name, cycles or {}, first)
    plusargs = TESTS[test][3] if test in TESTS else []
    plusargs = plusargs + ["+ynk_mutant=%d" % mutant]
    if cycles:
        plusargs.append("+ynk_mutant_cycles=%d" % cycles)
    binary = ["vvp", "-n", os.path.join("obj", "tb")] if test in ICARUS else [
        os.path.join("obj", "tb")]
    ran = execute(binary + plusargs, folder, known_failures(test))
    if ran is None:
        return "no verdict", "wall-clock time-out", 0
    output, returncode = ran
    if "mutant run stopped at the first failure" in output:
        with open(os.path.join(folder, log_name), "w") as log:
            log.write(output)
        watchdog = " (watchdog)" if re.search(r"FAIL.*watchdog", output) else ""
        name = re.findall(r"^FAIL:?\s+(\w+)", output, re.MULTILINE)[-1]
        return "fails", "%s failed%s" % (name, watchdog), 0
    with open(os.path.join(folder, log_name), "w") as log:
        log.write(output)
    used = CYCLES.findall(output)
    used = int(used[-1]) if used else 0

    # A failed check, the cycle watchdog and an assertion all count as a failure, except
    # tests that dv/known_failures.txt lists for this suite
    counts = [(int(passed), int(failed)) for passed, failed in SUMMARY.findall(output)]
    failing = FAIL_LINE.findall(output)
    if counts and counts[-1][1] and failing and set(failing) <= known_failures(test):
        if "Assertion failed" in output:
            return "fails", "assertion", used
        return "passes", "%d passed, %d known failures" % (counts[-1][0], counts[-1][1]), used
    if counts and counts[-1][1]:
        watchdog = " (watchdog)" if re.search(r"FAIL.*watchdog|time-out", output) else ""
        return "fails", "%d failed%s" % (counts[-1][1], watchdog), used
    if "Assertion failed" in output:
        return "fails", "assertion", used
    if counts and returncode == 0:
        return "passes", "%d passed" % counts[-1][0], used
    if returncode != 0 and re.search(r"%Error: dv/", output):
        return "fails", "testbench error", used
    return "no verdict", "exit %d without a summary line" % returncode, used


def known_failures(test):
    """Return the tests that dv/known_failures.txt lists for one suite."""
    names = set()
    path = os.path.join(ROOT, "dv", "known_failures.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith(test + ":"):
                    names.add(line[len(test) + 1:].split()[0])
    return names


def run_top(folder, mutant, log_name, limits, first=""):
    """Run the chosen top-level tests until one fails. Return cycles per test as a dict."""
    used = {}

    # Start with the test that the row names, because it is the one known to fail
    order = sorted(TOP_TESTS, key=lambda test: test[0] != first)
    for name, case in order:
        plusargs = TESTS["top"][3] + ["+test=%s" % name, "+ynk_mutant=%d" % mutant]
        if case:
            plusargs.append("+case=%s" % case)
        if limits.get(name):
            plusargs.append("+ynk_mutant_cycles=%d" % limits[name])
        ran = execute([os.path.join("obj", "tb")] + plusargs, folder)
        if ran is None:
            return "no verdict", "%s: wall-clock time-out" % name, used
        output, returncode = ran
        with open(os.path.join(folder, log_name.replace(".log", "_%s.log" % name)), "w") as log:
            log.write(output)
        found = CYCLES.findall(output)
        used[name] = int(found[-1]) if found else 0

        # The testbench ends with PASS or FAIL and the test name, and the watchdog with FAIL
        if re.search(r"^FAIL", output, re.MULTILINE):
            watchdog = " (watchdog)" if "FAIL mutant watchdog" in output else ""
            return "fails", "%s failed%s" % (name, watchdog), used
        if "Assertion failed" in output:
            return "fails", "%s: assertion" % name, used
        if returncode != 0 and re.search(r"%Error: dv/", output):
            return "fails", "%s: testbench error" % name, used
        if not (returncode == 0 and re.search(r"^PASS: %s$" % name, output, re.MULTILINE)):
            return "no verdict", "%s: exit %d without a verdict" % (name, returncode), used
    return "passes", "%d passed" % len(TOP_TESTS), used


def copy_tree(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for part in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(folder, part))


def number(row):
    return int(row["id"].lstrip("M"))


def locate(lines, row):
    """Return the index of the row's line, following edits above it to one exact match."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def guarded(row):
    """Return the row's line with old and new behaviour chosen by the mutant number, or None."""
    old, new = row["old"], row["new"]
    pick = "(ynk_mutant_pkg::id == %d)" % number(row)
    if row["test"] in ICARUS:
        return None

    # Conditions of if statements
    old_match, new_match = CONDITION.match(old), CONDITION.match(new)
    if old_match and new_match and old_match.group("head") == new_match.group("head"):
        spans = []
        for text, match in ((old, old_match), (new, new_match)):
            depth = 0
            for i in range(match.end() - 1, len(text)):
                depth += {"(": 1, ")": -1}.get(text[i], 0)
                if depth == 0:
                    spans.append((match.end(), i))
                    break
        # A generate condition is fixed at elaboration
        if re.search(r"begin\s*:\s*g_", old):
            return None
        if len(spans) == 2 and old[spans[0][1]:] == new[spans[1][1]:]:
            old_condition = old[spans[0][0]:spans[0][1]]
            new_condition = new[spans[1][0]:spans[1][1]]
            return "%s(%s ? (%s) : (%s)%s" % (old_match.group("head"), pick, new_condition,
                                              old_condition, old[spans[0][1]:])
        return None
    if re.match(r"^(end|else|if|for|case)\b", old):
        return None
    if not (ASSIGN.match(old) and ASSIGN.match(new)):
        return group(old, new, pick)

    # Right-hand sides of assignments and declarations
    old_match, new_match = ASSIGN.match(old), ASSIGN.match(new)
    if not (old_match and new_match):
        return None
    if (old_match.group("lhs"), old_match.group("op")) != (new_match.group("lhs"),
                                                          new_match.group("op")):
        return None
    return "%s%s %s ? (%s) : (%s);" % (old_match.group("lhs"), old_match.group("op"), pick,
                                       new_match.group("rhs"), old_match.group("rhs"))


def group(old, new, pick):
    """Choose between the innermost parenthesized groups that hold the change, or None."""
    first = 0
    while first < min(len(old), len(new)) and old[first] == new[first]:
        first += 1
    last = 0
    while last < min(len(old), len(new)) - first and old[-1 - last] == new[-1 - last]:
        last += 1
    opens = []
    for i, char in enumerate(old[:first]):
        if char == "(":
            opens.append(i)
        elif char == ")" and opens:
            opens.pop()
    for start in reversed(opens):
        ends = []
        for text in (old, new):
            depth = 0
            for i in range(start, len(text)):
                depth += {"(": 1, ")": -1}.get(text[i], 0)
                if depth == 0:
                    ends.append(i)
                    break
        if len(ends) == 2 and ends[0] >= len(old) - last and old[ends[0]:] == new[ends[1]:]:
            return "%s(%s ? %s : %s)%s" % (old[:start], pick, new[start:ends[1] + 1],
                                           old[start:ends[0] + 1], old[ends[0] + 1:])
    return None


def edit(folder, row, text):
    """Replace the row's line in the copy with text. Return False if the line is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return False
    row["at"] = index + 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + text
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def prepare(test, rows):
    """Build one copy of a test with its mutants behind a switch, and check it unmutated.

    Return (clean, detail, guarded rows, rows for separate builds, rows whose line is gone).
    """
    folder = os.path.join(OUT, test)
    copy_tree(folder)
    placed, separate, gone = [], [], []
    for row in rows:
        # A row with an equivalence proof is built on its own, and only when the proof fails
        text = None if row["waiver"].startswith("equivalent:") else guarded(row)
        if text is None:
            separate.append(row)
        elif edit(folder, row, text):
            placed.append(row)
        else:
            gone.append(row)

    # Build the rows that Verilator rejects in the shared copy separately, then any others
    start = time.time()
    failure = build(folder, test)
    while failure and placed:
        with open(os.path.join(folder, "build.log")) as handle:
            named = set(re.findall(r"%Error[^:]*: ([\w/.]+):(\d+)", handle.read()))
        rejected = [row for row in placed if (row["file"], str(row.get("at", 0))) in named]
        if not rejected:
            break
        say("schema   %-8s rejected %s, built separately" % (
            test, " ".join(row["id"] for row in rejected)))
        for row in rejected:
            placed.remove(row)
            separate.append(row)
        copy_tree(folder)
        for row in placed:
            edit(folder, row, guarded(row))
        failure = build(folder, test)
    if failure and placed:
        say("schema   %-8s not built (%s), building each mutant separately" % (test, failure))
        copy_tree(folder)
        failure = build(folder, test)
        separate, placed = separate + placed, []
    if failure:
        say("baseline %-8s not built (%s)" % (test, failure))
        return False, "unmutated %s test does not build" % test, placed, separate, gone
    verdict, detail, cycles = run(folder, test, 0, "run.log")
    total = sum(cycles.values()) if isinstance(cycles, dict) else cycles
    say("baseline %-8s %s (%s), %d cycles, %.0f s" % (test, verdict, detail, total,
                                                     time.time() - start))
    if verdict != "passes":
        return False, "unmutated %s test does not pass" % test, placed, separate, gone
    if isinstance(cycles, dict):
        LIMITS[test] = {name: CYCLE_FACTOR * count for name, count in cycles.items()}
    else:
        LIMITS[test] = CYCLE_FACTOR * cycles
    return True, "", placed, separate, gone


def run_guarded(row):
    start = time.time()
    verdict, detail, _ = run(os.path.join(OUT, row["test"]), row["test"], number(row),
                             "run_%s.log" % row["id"], LIMITS.get(row["test"], 0), row["first"])
    return verdict, detail, time.time() - start


def run_separate(row):
    start = time.time()
    folder = os.path.join(OUT, row["id"])
    copy_tree(folder)
    if not edit(folder, row, row["new"]):
        return "line gone", "old text not found", time.time() - start
    failure = build(folder, row["test"])
    if failure:
        return "not built", failure, time.time() - start
    verdict, detail, _ = run(folder, row["test"], 0, "run.log", LIMITS.get(row["test"], 0),
                             row["first"])
    return verdict, detail, time.time() - start


def prove(row):
    """Prove a mutant equivalent with its eqy script. Return None, or why not."""
    script = os.path.join("dv", "mutants", "%s.eqy" % row["id"])
    if not os.path.exists(os.path.join(ROOT, script)):
        return "no %s" % script
    folder = os.path.join(OUT, row["id"])
    copy_tree(folder)
    if not edit(folder, row, row["new"]):
        return "old text not found"
    command = ["eqy", "-f", "-j", "1", "-d", os.path.join("build", "mutants", "eqy_" + row["id"]), script]
    try:
        proof = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                               timeout=RUN_LIMIT)
    except (OSError, subprocess.TimeoutExpired) as problem:
        return "eqy did not finish (%s)" % problem.__class__.__name__
    with open(os.path.join(folder, "eqy.log"), "w") as log:
        log.write(proof.stdout + proof.stderr)
    if proof.returncode != 0 or "Successfully proved designs equivalent" not in proof.stdout:
        return "eqy found no proof, see %s" % os.path.relpath(os.path.join(folder, "eqy.log"), ROOT)
    return None


def attempt(row, job):
    """Run one mutant and return (result, detail, seconds)."""

    # An equivalence holds only while its proof passes. The proof comes first, because a
    # mutant that is equivalent cannot fail its test, and the test runs only without one.
    failure = None
    if row["waiver"].startswith("equivalent:"):
        start = time.time()
        failure = prove(row)
        if failure is None:
            return "equivalent", "eqy proof", time.time() - start
        say("%s eqy: %s, running its test" % (row["id"], failure))
    verdict, detail, seconds = job(row)
    result = {"fails": "killed", "passes": "survived"}.get(verdict, verdict)
    if result == "survived" and failure:
        detail = failure
    elif result == "survived" and row["waiver"].startswith("waived:"):
        result, detail = "waived", row["waiver"][len("waived:"):].strip()
    return result, detail, seconds


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its unit test.")
    parser.add_argument("--units", nargs="+", help="units to run (default: rows marked active)")
    parser.add_argument("--ids", nargs="+", help="mutant ids to run")
    parser.add_argument("--jobs", type=int, default=2, help="builds and runs at once (at most 2)")
    parser.add_argument("--separate", action="store_true",
                        help="build every mutant in its own copy under build/mutants/<id>")
    args = parser.parse_args()

    table = draw.read_table()

    # Split a test column such as top:grant_reclaim into the suite and the test it runs first
    for row in table:
        row["test"], _, row["first"] = row["test"].partition(":")
    if args.ids:
        rows = [row for row in table if row["id"] in args.ids]
    elif args.units:
        rows = [row for row in table if row["unit"] in args.units]
    else:
        rows = [row for row in table if row["status"] == "active"]
    if not rows:
        print("error: no mutant selected")
        return 1
    waivers = sum(1 for row in table if row["waiver"].startswith("waived:"))
    if waivers > MAX_WAIVERS:
        print("error: %d waivers in the table, at most %d allowed" % (waivers, MAX_WAIVERS))
        return 1
    unknown = sorted({row["test"] for row in rows} - set(TESTS) - set(ICARUS))
    if unknown:
        print("error: no unit test named %s" % ", ".join(unknown))
        return 1
    named = {name for name, _ in TOP_TESTS}
    unknown = sorted("%s:%s" % (row["test"], row["first"]) for row in rows
                     if row["first"] and (row["test"] != "top" or row["first"] not in named))
    if unknown:
        print("error: no top-level mutant test named %s" % ", ".join(unknown))
        return 1

    # Build each test once with its mutants behind a run-time switch, and check it unmutated
    os.makedirs(OUT, exist_ok=True)
    started = time.time()
    jobs = max(1, min(args.jobs, 2))
    tests = sorted({row["test"] for row in rows}, key=lambda test: BUILD_ORDER.index(test))
    by_test = {test: [row for row in rows if row["test"] == test] for test in tests}
    if args.separate:
        by_test = {test: [] for test in tests}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(prepare, test, by_test[test]): test for test in tests}
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = pending.pop(future)

                # Queue the mutants of a test as soon as its build is checked
                if isinstance(item, str):
                    clean, why, placed, separate, gone = future.result()
                    if args.separate:
                        separate = [row for row in rows if row["test"] == item]
                    for row in gone:
                        results[row["id"]] = ("line gone", "old text not found", 0.0)
                    for row in placed + separate:
                        if not clean:
                            results[row["id"]] = ("no verdict", why, 0.0)
                            continue
                        job = run_guarded if row in placed else run_separate
                        pending[pool.submit(attempt, row, job)] = row
                    continue

                # Report each result as it arrives
                row = item
                results[row["id"]] = future.result()
                result, detail, seconds = results[row["id"]]
                say("%s %-7s %-36s %-9s %s (%s), %.0f s" % (
                    row["id"], row["unit"], "%s:%s" % (os.path.basename(row["file"]),
                                                       row["line"]),
                    result, row["test"], detail, seconds))

    # Record and summarize
    label = "_".join(args.ids or args.units or ["active"])
    if len(label) > 80:
        label = "%d_rows" % len(rows)
    with open(os.path.join(OUT, "results_%s.tsv" % label), "w") as handle:
        handle.write("id\tunit\ttest\tresult\tdetail\tseconds\n")
        for row in rows:
            result, detail, seconds = results[row["id"]]
            handle.write("%s\t%s\t%s\t%s\t%s\t%.0f\n" % (row["id"], row["unit"], row["test"],
                                                         result, detail, seconds))
    tally = {}
    for result, _, _ in results.values():
        tally[result] = tally.get(result, 0) + 1
    print("%d killed, %d survived, %d not built" % (
        tally.get("killed", 0), tally.get("survived", 0), tally.get("not built", 0)))
    others = ["%d %s" % (tally[name], name) for name in ("equivalent", "waived", "line gone",
                                                        "no verdict")
              if name in tally]
    if others:
        print(", ".join(others))
    print("mutant run took %.0f s" % (time.time() - started))
    passed = tally.get("killed", 0) + tally.get("equivalent", 0)
    failed = len(rows) - passed - tally.get("waived", 0)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
