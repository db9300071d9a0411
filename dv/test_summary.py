#!/usr/bin/env python3
"""Add up the suite results of one test run."""
import os
import sys

root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
results = os.path.join(root, "build", "results")
suites = sys.argv[1:]
passed = failed = known = 0
for suite in suites:
    path = os.path.join(results, suite + ".txt")
    if not os.path.exists(path):
        print("summary: %s did not run" % suite)
        failed += 1
        continue
    verdict, suite_passed, suite_failed, suite_known, *reason = open(path).read().split(" ", 4)
    print("summary: %-12s %-5s %s passed, %s failed, %s known %s" % (
        suite, verdict, suite_passed, suite_failed, suite_known, " ".join(reason).strip()))
    passed += int(suite_passed)
    failed += int(suite_failed)
    known += int(suite_known)
print("known failures (listed in dv/known_failures.txt): %d" % known)
print("%d passed, %d failed" % (passed, failed))
sys.exit(1 if failed else 0)
