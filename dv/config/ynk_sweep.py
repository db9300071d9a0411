#!/usr/bin/env python3
# Fault and partition sweep of the configurator

import argparse
import multiprocessing
import sys
import time

import ynk_cfgcheck
import ynk_shapes
from ynk_config import Mesh, reset_config
from ynk_configurator import Unroutable, build, ctrl_mask, route_memory_classes

NAMED_SHAPES = ("top_right", "quadrants", "blocks", "l_shape", "u_shape", "t_shape", "snake",
                "path13")


def try_config(mesh, part_of):
    """Build and check one configuration; return None when it routes, else the reason."""
    try:
        config = build(mesh, part_of)
    except Unroutable as error:
        return "configurator: %s" % error
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    if errors:
        return "checker: %s (%d errors)" % (errors[0], len(errors))
    return None


def memory_case(item):
    kind, element = item
    plain = Mesh()
    if kind == "link":
        mesh = Mesh(dead_links=[element])
        name = "link %s-%s" % (plain.coord(element[0]), plain.coord(element[1]))
    else:
        mesh = Mesh(dead_routers=[element])
        name = "router %s" % (plain.coord(element),)
    try:
        config = reset_config(mesh)
        config.mem_route, config.mrsp_route = route_memory_classes(mesh)
        config.ctrl_en = [ctrl_mask(mesh)] * mesh.tiles
    except Unroutable as error:
        return name, "configurator: %s" % error
    checker = ynk_cfgcheck.Checker(mesh, config)
    checker.check_memory()
    checker.check_cycles()
    if checker.errors:
        return name, "checker: %s (%d errors)" % (checker.errors[0], len(checker.errors))
    return name, None


def shape_case(item):
    name, part_of = item
    return name, try_config(Mesh(), part_of)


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
    failed = [(name, reason) for name, reason in results if reason]
    print("%s: %d of %d route (%.0f s)" % (title, len(results) - len(failed), len(results),
                                           time.time() - started))
    for name, reason in failed:
        print("  not routed: %s: %s" % (name, reason))
    sys.stdout.flush()
    return len(failed)


def main():
    parser = argparse.ArgumentParser(description="Sweep single faults and partition shapes.")
    parser.add_argument("--random", type=int, default=200, help="random partitionings")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--skip-faults", action="store_true")
    args = parser.parse_args()
    plain = Mesh()
    failures = 0
    with multiprocessing.Pool(args.jobs) as pool:
        if not args.skip_faults:
            started = time.time()
            print("sweep: every single failed link and router of the memory network", flush=True)
            items = [("link", link) for link in plain.all_links()]
            items += [("router", tile) for tile in range(plain.tiles)]
            failures += report("single faults", run(pool, memory_case, items, "faults"), started)

        started = time.time()
        print("sweep: named partition shapes", flush=True)
        items = [(name, ynk_shapes.NAMED[name](plain)) for name in NAMED_SHAPES]
        failures += report("named shapes", run(pool, shape_case, items, "shapes"), started)

        started = time.time()
        print("sweep: %d random partitionings, seed %d" % (args.random, args.seed), flush=True)
        shapes = ynk_shapes.random_partitionings(args.random, args.seed, plain)
        items = [("random %d (%d partitions)" % (index, len(set(part_of))), part_of)
                 for index, part_of in enumerate(shapes)]
        failures += report("random partitionings", run(pool, shape_case, items, "random"),
                           started)
    print("sweep: %d configurations not routed" % failures)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
