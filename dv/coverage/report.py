#!/usr/bin/env python3
"""Coverage report"""
import argparse
import glob
import os
import re
import shlex
import sys
from collections import defaultdict

THRESHOLD = 90.0
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property", re.M)


def read_points(path):
    points = defaultdict(int)
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n")[3:].rpartition("' ")
            fields = {}
            for item in key.split("\001")[1:]:
                name, _, value = item.partition("\002")
                fields[name] = value
            span = fields.get("S", "")
            if fields.get("t") == "user":
                span = cover_scope(fields.get("h", ""))
            ident = (fields.get("f", ""), int(fields.get("l", 0)), int(fields.get("n", 0)),
                     fields.get("t", ""), fields.get("o", ""), span)
            points[ident] += int(count)
    return points


def cover_scope(hierarchy):
    # Keep the generate blocks between the cover instance and the label, so
    # that one label in a loop counts once per iteration
    for mangled, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        hierarchy = hierarchy.replace(mangled, plain)
    parts = hierarchy.split(".")
    for index, part in enumerate(parts):
        if part.startswith("u_cover"):
            return ".".join(parts[index + 1:-1])
    return ""


def span_lines(span):
    if not span:
        return []
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = shlex.split(text)
            if words[0] == "cover" and len(words) >= 3:
                rules.append(("cover", words[1], None, " ".join(words[2:]), number))
            elif len(words) >= 4:
                rules.append((words[0], words[1], words[2], " ".join(words[3:]), number))
            else:
                sys.exit("%s:%d: an exclusion needs a file, a line fragment, an arm and a reason"
                         % (path, number))
    return rules


def source_line(cache, path, number):
    if path not in cache:
        try:
            with open(path) as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--runs", required=True)
    parser.add_argument("--expect", nargs="*", default=[])
    parser.add_argument("--expect-top", required=True)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--missed", default=None)
    parser.add_argument("--filelist", default="rtl/ynk_noc_top.f")
    args = parser.parse_args()
    problems = []

    # Check that every run left its data
    expected = list(args.expect)
    try:
        with open(args.expect_top) as handle:
            top_log = handle.read()
    except OSError:
        top_log = ""
    top_tests = re.findall(r"^running (\S+)", top_log, re.M)
    if not top_tests:
        problems.append("the top-level log names no test")

    # A listed known failure may stop before its data is written
    known = set(re.findall(r"^KNOWN FAIL: (\S+)", top_log, re.M))
    for name in sorted(known):
        print("known failing top-level test %s, its data is not required" % name)
    expected += ["top_" + name for name in top_tests if name not in known]
    for name in expected:
        if not os.path.exists(os.path.join(args.runs, name + ".dat")):
            problems.append("no coverage data from %s" % name)

    points = read_points(args.merged)
    rules = read_exclusions(args.exclusions)
    cache = {}

    # Apply the exclusions, each of which must still match
    excluded = set()
    used = defaultdict(int)
    for ident in points:
        path, line, _, kind, arm, _ = ident
        if kind == "user" or not path.startswith("rtl/"):
            continue
        text = source_line(cache, path, line)
        for index, (rule_path, fragment, rule_arm, _, _) in enumerate(rules):
            if rule_path == path and fragment in text and rule_arm in (arm, "any"):
                excluded.add(ident)
                used[index] += 1
    cover_excluded = {rule[1] for rule in rules if rule[0] == "cover"}
    for index, rule in enumerate(rules):
        if rule[0] != "cover" and not used[index]:
            problems.append("exclusion on line %d of %s matches no point" % (rule[4], args.exclusions))

    # Lines from the spans of statement blocks and arms, branches from the arms
    line_count = defaultdict(int)
    arms = defaultdict(lambda: [0, 0])
    missed = []
    for ident, count in sorted(points.items()):
        path, line, column, kind, arm, span = ident
        if kind == "user" or not path.startswith("rtl/") or ident in excluded:
            continue
        for number in span_lines(span):
            key = (path, number)
            line_count[key] = max(line_count[key], count)
        if arm != "block":
            arms[path][0] += 1
            arms[path][1] += count > 0
        if count == 0:
            missed.append("%s:%d:%d %s  %s" % (path, line, column, arm,
                                               source_line(cache, path, line).strip()))
    lines = defaultdict(lambda: [0, 0])
    for (path, _), count in line_count.items():
        lines[path][0] += 1
        lines[path][1] += count > 0

    # Print the table per file and in total
    def percent(pair):
        return 100.0 * pair[1] / pair[0] if pair[0] else 100.0

    print("%-36s %15s %8s %15s %8s" % ("file", "lines hit/all", "%", "branches hit/all", "%"))
    total_lines = [0, 0]
    total_arms = [0, 0]
    for path in sorted(set(lines) | set(arms)):
        print("%-36s %7d/%-7d %7.1f %7d/%-7d %7.1f" % (path, lines[path][1], lines[path][0],
                                                     percent(lines[path]), arms[path][1],
                                                     arms[path][0], percent(arms[path])))
        for index in range(2):
            total_lines[index] += lines[path][index]
            total_arms[index] += arms[path][index]
    print("%-36s %7d/%-7d %7.1f %7d/%-7d %7.1f" % ("total", total_lines[1], total_lines[0],
                                                 percent(total_lines), total_arms[1],
                                                 total_arms[0], percent(total_arms)))
    print("%d points excluded by %d rules" % (len(excluded), sum(1 for r in rules if r[0] != "cover")))

    # Name the shipped files without points, which hold no procedural code
    with open(args.filelist) as handle:
        shipped = [line.strip() for line in handle if line.strip().startswith("rtl/")]
    instrumented = {ident[0] for ident in points}
    for path in shipped:
        if not path.endswith(".v") or path in lines or path in arms:
            continue
        if path in instrumented:
            print("all points excluded in %s" % path)
        else:
            print("no points in %s (no procedural code in the elaborated builds)" % path)
    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("\n".join(missed) + "\n")
        print("missed points listed in %s" % args.missed)

    # Every listed cover point must be hit
    listed = []
    for name in sorted(glob.glob("dv/bind/ynk_cover_*.sv")):
        with open(name) as handle:
            listed += COVER_LABEL.findall(handle.read())
    if not listed:
        problems.append("no cover points found in dv/bind/ynk_cover_*.sv")
    hits = defaultdict(int)
    for ident, count in points.items():
        if ident[3] == "user":
            hits[(ident[4], ident[5])] += count
    used_cover = set()
    for name in listed:
        variants = sorted(scope for label, scope in hits if label == name)
        if not variants:
            state = "excluded" if name in cover_excluded else "MISSING"
            used_cover.add(name)
            print("cover %-56s %8d  %s" % (name, 0, state))
            if state == "MISSING":
                problems.append("cover point %s not in the data" % name)
            continue
        for scope in variants:
            label = "%s[%s]" % (name, scope) if scope else name
            count = hits[(name, scope)]
            excluded_here = name in cover_excluded or label in cover_excluded
            if excluded_here:
                used_cover.add(label if label in cover_excluded else name)
            state = "hit" if count else "excluded" if excluded_here else "MISSED"
            print("cover %-56s %8d  %s" % (label, count, state))
            if state == "MISSED":
                problems.append("cover point %s never hit" % label)
    for name in sorted(cover_excluded - used_cover):
        if name in listed:
            continue
        problems.append("cover exclusion %s matches no listed point" % name)

    # Decide
    if percent(total_lines) < THRESHOLD:
        problems.append("line coverage %.1f%% is below %.0f%%" % (percent(total_lines), THRESHOLD))
    if percent(total_arms) < THRESHOLD:
        problems.append("branch coverage %.1f%% is below %.0f%%" % (percent(total_arms), THRESHOLD))
    for problem in problems:
        print("coverage: FAIL %s" % problem)
    print("coverage: %s" % ("FAIL" if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
