#!/usr/bin/env python3
"""Run one test suite, apply the known-failure list and record the counts."""
import os
import re
import resource
import subprocess
import sys
import time

SUMMARY = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed")
FAIL = re.compile(r"^\s*(?:\[\S+\]\s*)?FAIL(?:ED)?[:\s]+([A-Za-z0-9_.\-/]+)")
LISTED = re.compile(r"^\s*KNOWN FAIL:\s*([A-Za-z0-9_.\-/]+)")


def known_failures(path, suite):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit("known-failure entry without a reason: %s" % line)
            owner, _, test = name.partition(":")
            if owner == suite:
                known[test] = reason.strip()
    return known


def main():
    if len(sys.argv) < 4 or sys.argv[2] != "--":
        sys.exit("usage: run_suite.py SUITE -- COMMAND...")
    suite = sys.argv[1]
    command = sys.argv[3:]
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    known = known_failures(os.path.join(root, "dv", "known_failures.txt"), suite)
    results = os.path.join(root, "build", "results")
    os.makedirs(results, exist_ok=True)

    # Run and echo the suite, keeping its output beside the result
    print("test: %s: %s" % (suite, " ".join(command)), flush=True)
    start = time.monotonic()
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace")
    passed = failed = None
    failures = []
    listed = 0
    log = open(os.path.join(results, suite + ".log"), "w")
    for line in process.stdout:
        sys.stdout.write("  " + line)
        log.write(line)
        match = SUMMARY.match(line)
        if match:
            passed = (passed or 0) + int(match.group(1))
            failed = (failed or 0) + int(match.group(2))
        match = FAIL.match(line)
        if match:
            failures.append(match.group(1))
        if LISTED.match(line):
            listed += 1
    code = process.wait()
    log.close()
    elapsed = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    processor = usage.ru_utime + usage.ru_stime

    # Decide, counting only listed failures as known
    unknown = [name for name in failures if name not in known]
    if passed is None:
        verdict, reason = "FAIL", "no summary line"
    elif code != 0 and (failed == 0 or unknown or not failures):
        verdict, reason = "FAIL", "exit code %d" % code
    elif unknown:
        verdict, reason = "FAIL", "failed: " + " ".join(unknown)
    elif len(failures) < failed:
        verdict, reason = "FAIL", "%d failures without a FAIL line" % (failed - len(failures))
    elif failed:
        verdict, reason = "KNOWN", "known failures: " + " ".join(failures)
    else:
        verdict, reason = "PASS", ""
    with open(os.path.join(results, suite + ".txt"), "w") as handle:
        failed_count = max(len(unknown), 1) if verdict == "FAIL" else 0
        handle.write("%s %d %d %d %s\n" % (verdict, passed or 0, failed_count,
                                             len(failures) - len(unknown) + listed, reason))
    print("test: %s: %s %s" % (suite, verdict, reason), flush=True)
    print("test: %s: %.0f s elapsed, %.0f s of processor time" % (suite, elapsed, processor),
          flush=True)
    return 0 if verdict in ("PASS", "KNOWN") else 1


if __name__ == "__main__":
    sys.exit(main())
