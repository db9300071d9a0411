#!/usr/bin/env python3
# Fault and partition sweep of the configurator

import argparse
import copy
import multiprocessing
import sys
import time

import ynk_cfgcheck
import ynk_shapes
from ynk_config import Mesh, reset_config
from ynk_configurator import (Disconnected, Unroutable, build, ctrl_mask, place_partition,
                              route_memory_classes)

NAMED_SHAPES = ("top_right", "quadrants", "blocks", "l_shape", "u_shape", "t_shape", "snake",
                "path13", "path13_split")

HEALTHY_MEMORY = route_memory_classes(Mesh())

# Outcomes of one configuration
ROUTED, DISCONNECTED, FAILED = "routed", "disconnected", "not routed"


def mechanisms(config):
    return sum("tree routing" in note for note in config.notes)


def try_config(mesh, part_of, memory=None):
    """Build and check one configuration; return the outcome, its reason and tree partitions."""
    try:
        config = build(mesh, part_of, memory=memory)
    except Disconnected as error:
        return DISCONNECTED, str(error), 0
    except Unroutable as error:
        return FAILED, "configurator: %s" % error, 0
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    if errors:
        return FAILED, "checker: %s (%d errors)" % (errors[0], len(errors)), 0
    return ROUTED, "", mechanisms(config)


def fault_mesh(kind, element):
    if kind == "link":
        return Mesh(dead_links=[element])
    return Mesh(dead_routers=[element])


def fault_name(kind, element):
    plain = Mesh()
    if kind == "link":
        return "link %s-%s" % (plain.coord(element[0]), plain.coord(element[1]))
    return "router %s" % (plain.coord(element),)


def memory_case(item):
    kind, element = item
    mesh = fault_mesh(kind, element)
    name = fault_name(kind, element)
    try:
        config = reset_config(mesh)
        config.mem_route, config.mrsp_route = route_memory_classes(mesh)
        config.ctrl_en = [ctrl_mask(mesh)] * mesh.tiles
    except Unroutable as error:
        return name, FAILED, "configurator: %s" % error, 0
    checker = ynk_cfgcheck.Checker(mesh, config)
    checker.check_memory()
    checker.check_cycles()
    if checker.errors:
        return name, FAILED, "checker: %s (%d errors)" % (checker.errors[0], len(checker.errors)), 0
    return name, ROUTED, "", 0


def shape_case(item):
    name, part_of = item
    outcome, reason, trees = try_config(Mesh(), part_of)
    return name, outcome, reason, trees


def clone(config):
    """Copy of a configuration whose register lists can be changed on their own."""
    other = copy.copy(config)
    for name, value in vars(config).items():
        if isinstance(value, list):
            setattr(other, name, [list(item) if isinstance(item, list) else item
                                  for item in value])
    return other


def partitioning_faults(item):
    """One partitioning with every single fault; only the partition that holds it is redone.

    A failed link between two partitions carries no domain route, so such a fault leaves
    the domain registers as they are. The memory network of each fault is the same for
    every partitioning and is checked in the single-fault sweep, so it is left out here.
    """
    index, part_of, faults, rounds = item
    plain = Mesh()
    base = build(plain, part_of, memory=HEALTHY_MEMORY)
    results = []
    for fault in faults:
        kind, element = fault
        name = "random %d, %s" % (index, fault_name(kind, element))
        if kind == "link" and part_of[element[0]] != part_of[element[1]]:
            results.append((name, ROUTED, "", 0))
            continue
        mesh = fault_mesh(kind, element)
        tile = element[0] if kind == "link" else element
        part = part_of[tile]
        config = clone(base)
        config.mesh = mesh
        config.notes = []
        region = [other for other in range(mesh.tiles)
                  if part_of[other] == part and other not in mesh.dead_routers]
        if kind == "router":
            config.member[element] = False
            config.transit[element] = True
        if not region:
            results.append((name, ROUTED, "", 0))
            continue
        try:
            place_partition(config, part, region, region, len(set(part_of)) > 1,
                            max_rounds=rounds)
        except Disconnected as error:
            results.append((name, DISCONNECTED, "partition %d: %s" % (part, error), 0))
            continue
        checker = ynk_cfgcheck.Checker(mesh, config)
        checker.check_partition(part, region)
        checker.check_cycles()
        if checker.errors:
            results.append((name, FAILED, "checker: %s (%d errors)"
                            % (checker.errors[0], len(checker.errors)), 0))
        else:
            results.append((name, ROUTED, "", mechanisms(config)))
    return results


def run(pool, function, items, title):
    """Map over the pool, printing progress every tenth of the items."""
    results = []
    step = max(1, len(items) // 10)
    for result in pool.imap(function, items):
        results.append(result)
        if len(results) % step == 0:
            print("  %s: %d of %d done" % (title, len(results), len(items)), flush=True)
    return results


def report(title, results, started):
    """Print a result line and every failure; return the count not routed."""
    count = {ROUTED: 0, DISCONNECTED: 0, FAILED: 0}
    trees = 0
    for name, outcome, reason, tree_parts in results:
        count[outcome] += 1
        trees += tree_parts
        if outcome == FAILED:
            print("  not routed: %s: %s" % (name, reason))
    print("%s: %d cases, %d routed (%d partitions on tree routing), %d disconnected, "
          "%d not routed (%.0f s)" % (title, len(results), count[ROUTED], trees,
                                      count[DISCONNECTED], count[FAILED], time.time() - started))
    sys.stdout.flush()
    return count[FAILED]


def main():
    parser = argparse.ArgumentParser(description="Sweep single faults and partition shapes.")
    parser.add_argument("--random", type=int, default=1000, help="random partitionings")
    parser.add_argument("--with-faults", type=int, default=100,
                        help="random partitionings also swept with every single fault")
    parser.add_argument("--fault-rounds", type=int, default=0,
                        help="LBDR search rounds for a partition that holds a fault")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--skip-memory", action="store_true",
                        help="leave out the single faults of the memory network")
    parser.add_argument("--skip-named", action="store_true", help="leave out the named shapes")
    args = parser.parse_args()
    plain = Mesh()
    failures = 0
    with multiprocessing.Pool(args.jobs) as pool:
        faults = [("link", link) for link in plain.all_links()]
        faults += [("router", tile) for tile in range(plain.tiles)]
        if not args.skip_memory:
            started = time.time()
            print("sweep: every single failed link and router of the memory network", flush=True)
            results = run(pool, memory_case, faults, "faults")
            failures += report("single faults", results, started)

        if not args.skip_named:
            started = time.time()
            print("sweep: named partition shapes", flush=True)
            items = [(name, ynk_shapes.NAMED[name](plain)) for name in NAMED_SHAPES]
            failures += report("named shapes", run(pool, shape_case, items, "shapes"), started)

        started = time.time()
        print("sweep: %d random partitionings, seed %d" % (args.random, args.seed), flush=True)
        shapes = ynk_shapes.random_partitionings(max(args.random, args.with_faults), args.seed,
                                                 plain)
        items = [("random %d (%d partitions)" % (index, len(set(part_of))), part_of)
                 for index, part_of in enumerate(shapes[:args.random])]
        failures += report("random partitionings", run(pool, shape_case, items, "random"),
                           started)

        started = time.time()
        count = min(args.with_faults, len(shapes))
        print("sweep: the first %d random partitionings with each of %d single faults"
              % (count, len(faults)), flush=True)
        items = [(index, shapes[index], faults, args.fault_rounds)
                 for index in range(count)]
        results = [result for group in run(pool, partitioning_faults, items, "with faults")
                   for result in group]
        failures += report("random partitionings with a fault", results, started)
    print("sweep: %d configurations not routed" % failures)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
