#!/usr/bin/env python3
"""Layout summary of one or more ORFS runs."""

import json
import math
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(
    r"^(\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+) power (\S+)"
    r" insertion (\S+) (\S+)$")
NEIGHBOUR_LATENCY = re.compile(r"^set_clock_latency -source (\S+) \[get_clocks \{clk_nbr\}\]$")
DRC_ENTRY = re.compile(r"^\s*violation type:")
NETS_LINE = re.compile(r"^nets (\d+) unrouted (\d+)$")
UNROUTED_ENTRY = re.compile(r"^unrouted \S")

# Runs in the order of make pnr
RUN_ORDER = ("pnr_input_mesh", "pnr_input_lm", "pnr_link_tx", "pnr_router", "pnr_tile_ni",
             "pnr_target_ni", "pnr_mesh")

# Blocks whose flops sit on the other side of each run's ports. A block of the
# router faces router flops one own tree later than its clock pin, so it faces
# itself, and the router faces its neighbours, which are routers too. OUTSIDE is
# an agent or controller that is not laid out here, whose tree counts as zero.
OUTSIDE = "outside"
FACING = {
    "pnr_input_mesh": ("pnr_input_mesh",),
    "pnr_input_lm": ("pnr_input_lm",),
    "pnr_link_tx": ("pnr_link_tx",),
    "pnr_router": ("pnr_router", "pnr_tile_ni", "pnr_target_ni"),
    "pnr_tile_ni": ("pnr_router", OUTSIDE),
    "pnr_target_ni": ("pnr_router", OUTSIDE),
    "pnr_mesh": (OUTSIDE,),
}


def fail(message):
    print(f"pnr_report: FAILED: {message}")
    sys.exit(1)


def number(text, where):
    try:
        value = float(text)
    except (TypeError, ValueError):
        fail(f"cannot parse '{text}' in {where}")
    if math.isnan(value):
        fail(f"{where} gives NaN")
    return value


def report_text(path):
    # Read a report that the run must have left
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(report_text(path))
    except json.JSONDecodeError as error:
        fail(f"cannot parse {path}: {error}")
    for key in keys:
        if key not in metrics:
            fail(f"{path.name} has no {key}")
    return [number(metrics[key], f"{path.name} {key}") for key in keys]


def read_corners(path):
    corners = {}
    for line in report_text(path).splitlines():
        match = CORNER_LINE.match(line)
        if not match:
            fail(f"cannot parse '{line}' in {path}")
        corners[match.group(1)] = [number(value, path.name) for value in match.groups()[1:]]
    for corner in ("WC", "BC"):
        if corner not in corners:
            fail(f"{path} has no {corner} corner")
    return corners


def read_neighbour(path):
    figures = [match.group(1) for match in map(NEIGHBOUR_LATENCY.match, report_text(path).splitlines())
               if match]
    if len(figures) != 1:
        fail(f"{path} gives {len(figures)} source latencies of clk_nbr, not one")
    return number(figures[0], f"{path.name} clk_nbr latency")


def count_drc(path):
    # The router writes an empty file when it leaves no violation
    return sum(1 for line in report_text(path).splitlines() if DRC_ENTRY.match(line))


def read_nets(path):
    # Check the count against the nets listed under it
    lines = report_text(path).splitlines()
    match = NETS_LINE.match(lines[0]) if lines else None
    if not match:
        fail(f"cannot parse the first line of {path}")
    nets, unrouted = (int(value) for value in match.groups())
    for line in lines[1:]:
        if not UNROUTED_ENTRY.match(line):
            fail(f"cannot parse '{line}' in {path}")
    if len(lines) - 1 != unrouted:
        fail(f"{path.name} lists {len(lines) - 1} unrouted nets, its count {unrouted}")
    if nets == 0:
        fail(f"{path} counts no signal net")
    return nets, unrouted


def report(work, nickname):
    logs = work / "logs" / "asap7" / nickname / "base"
    results = work / "results" / "asap7" / nickname / "base"
    reports = work / "reports" / "asap7" / nickname / "base"

    # Read the finished design, the corners and the router's checks
    cells, macros, area, utilization = read_metrics(logs / "6_report.json", [
        "finish__design__instance__count", "finish__design__instance__count__macros",
        "finish__design__instance__area", "finish__design__instance__utilization"])
    drc, antenna = read_metrics(logs / "5_2_route.json", [
        "detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"])
    corners = read_corners(reports / "6_corners.rpt")
    nets, unrouted = read_nets(reports / "6_nets.rpt")
    wc_setup_ws, wc_setup_tns, wc_hold_ws, _, wc_power, wc_tree_min, wc_tree_max = corners["WC"]
    bc_setup_ws, _, bc_hold_ws, bc_hold_tns, _, bc_tree_min, bc_tree_max = corners["BC"]
    neighbour = read_neighbour(results / "6_final.sdc")

    # Check the metric against the router's own report
    drc_listed = count_drc(reports / "5_route_drc.rpt")
    if drc_listed != drc:
        fail(f"5_route_drc.rpt lists {drc_listed} violations, the metric {drc:.0f}")
    if not (reports / "drt_antennas.log").is_file():
        fail(f"missing report {reports / 'drt_antennas.log'}")

    # Print one block per run, slack in ns
    print(f"{nickname}:")
    print(f"  cells {cells:.0f} ({macros:.0f} macros), area {area:.1f} um2, "
          f"utilization {utilization * 100:.1f}%")
    print(f"  WC setup worst {wc_setup_ws / 1000:+.3f} ns, total {wc_setup_tns / 1000:.3f} ns")
    print(f"  BC hold worst {bc_hold_ws / 1000:+.3f} ns, total {bc_hold_tns / 1000:.3f} ns")
    print(f"  WC hold worst {wc_hold_ws / 1000:+.3f} ns, BC setup worst {bc_setup_ws / 1000:+.3f} ns")
    print(f"  power at WC {wc_power * 1000:.2f} mW")
    print(f"  detailed route: {drc:.0f} DRC violations, {antenna:.0f} antenna nets")
    print(f"  signal nets: {nets}, {unrouted} unrouted")
    print(f"  clock insertion {wc_tree_min:.1f} to {wc_tree_max:.1f} ps at WC, "
          f"{bc_tree_min:.1f} to {bc_tree_max:.1f} ps at BC, neighbour latency {neighbour:.1f} ps")
    slacks = (wc_setup_ws, wc_hold_ws, bc_setup_ws, bc_hold_ws)
    closed = min(slacks) >= 0 and drc == 0 and antenna == 0 and unrouted == 0
    figures = {nickname: (neighbour, bc_tree_min)}
    for latency_run, tree_run in facing_pairs(nickname):
        closed = check_neighbour(work, nickname, figures, latency_run, tree_run) and closed
    return closed


def facing_pairs(nickname):
    # List every pair of runs whose latency and tree meet at this run's ports
    if nickname not in FACING:
        fail(f"no neighbour rule for {nickname}")
    pairs = [(nickname, tree_run) for tree_run in FACING[nickname]]
    pairs += [(latency_run, nickname) for latency_run, tree_runs in FACING.items()
              if latency_run != nickname and nickname in tree_runs]
    return pairs


def run_figures(work, run):
    # Read the neighbour latency and smallest BC insertion of another run
    base = Path(work).parent.parent / run.removeprefix("pnr_") / "work"
    corners = read_corners(base / "reports" / "asap7" / run / "base" / "6_corners.rpt")
    neighbour = read_neighbour(base / "results" / "asap7" / run / "base" / "6_final.sdc")
    return neighbour, corners["BC"][5]


def check_neighbour(work, nickname, figures, latency_run, tree_run):
    # Check the pair in the report of the later run, which needs the earlier one
    runs = [run for run in (latency_run, tree_run) if run != OUTSIDE]
    later = max(runs, key=RUN_ORDER.index)
    if later != nickname:
        print(f"  latency of {latency_run} against the tree of {tree_run}: checked by {later}")
        return True
    for run in runs:
        if run not in figures:
            figures[run] = run_figures(work, run)
    latency = figures[latency_run][0]
    if tree_run == OUTSIDE:
        limit = 0.0
        print(f"  latency of {latency_run} {latency:.1f} ps against an agent outside the mesh, "
              f"whose tree counts as 0 ps")
    else:
        limit = figures[tree_run][1]
        print(f"  latency of {latency_run} {latency:.1f} ps against the tree of {tree_run}, "
              f"smallest {limit:.1f} ps at BC")
    if latency > limit:
        print(f"  neighbour latency exceeds that insertion by {latency - limit:.1f} ps, "
              f"so input hold is optimistic")
        return False
    return True


def main():
    if len(sys.argv) < 3:
        fail("usage: pnr_report.py WORK_HOME NICKNAME...")
    work = Path(sys.argv[1])
    closed = [report(work, nickname) for nickname in sys.argv[2:]]
    if not all(closed):
        print("pnr_report: NOT CLOSED")
        sys.exit(1)
    print("pnr_report: closed")


if __name__ == "__main__":
    main()
