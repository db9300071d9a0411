#!/usr/bin/env python3
# Configurator and checker self-tests

import os
import random
import subprocess
import sys
import tempfile
import traceback

import numpy as np

import ynk_cfgcheck
import ynk_cfggen
import ynk_configurator
import ynk_shapes
from ynk_config import (DEFS, PORT_E, PORT_N, PORT_S, PORT_W, Mesh, make_route, reset_config,
                        xy_route)
from ynk_config import EMPTY_RANGE, PORT_NONE, pack_ranges
from ynk_configurator import (Disconnected, Problem, Unroutable, build, ctrl_mask,
                              route_memory_classes, route_partition, tree_partition)

TESTS = []


def test(function):
    TESTS.append(function)
    return function


def check_clean(mesh, config):
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    assert not errors, "checker: %s" % errors[:3]


@test
def register_map_from_include():
    # Offsets typed from the register table: node base 0x10000, stride 0x200, PART is index 2
    assert ynk_cfggen.node_address(27, "PART") == 0x13608
    assert ynk_cfggen.node_address(0, "MEMBER_HI") == 0x10028
    assert DEFS["YNK_G_RECONF_CMD"] == 0x8
    assert DEFS["YNK_NR_DRT"] == (14, 12)


@test
def port_tables_agree():
    # The search's vector LBDR against the checker's scalar one, on random bundles
    mesh = Mesh()
    rng = random.Random(7)
    problem = Problem(mesh, range(mesh.tiles), [(0, 1, 0, 0)])
    for _ in range(20):
        routes = [make_route(rng.randrange(16), rng.randrange(256), rng.choice([0, 1, 2, 3, 7]))
                  for _ in range(mesh.tiles)]
        table = problem.ports(routes)
        for router in range(mesh.tiles):
            for dest in range(mesh.tiles):
                x, y = mesh.coord(router)
                dx, dy = mesh.coord(dest)
                expected = ynk_cfgcheck.lbdr(x, y, dx, dy, 0, routes[router])
                assert table[router, dest] == expected, (router, dest)


@test
def loop_stop_matches_full_walk():
    # Random bundles send some packets round loops. A walk that stops once every packet
    # left is in a loop must return what a walk to the step limit returns.
    mesh = Mesh()
    rng = random.Random(11)
    pairs = [(source, dest, 0, source % 2) for source in range(mesh.tiles)
             for dest in range(0, mesh.tiles, 3) if source != dest]
    looping = 0
    for _ in range(40):
        routes = []
        for tile in range(mesh.tiles):
            conn = sum(1 << port for port in (PORT_N, PORT_E, PORT_S, PORT_W)
                       if mesh.neighbour(tile, port) is not None and rng.random() < 0.9)
            routes.append(make_route(conn, rng.randrange(256), rng.choice([0, 1, 2, 3, 7])))
        problem = Problem(mesh, range(mesh.tiles), pairs)
        short = problem.walk(routes) + (problem.hops,)
        saved = ynk_configurator.LOOP_CHECK
        ynk_configurator.LOOP_CHECK = ynk_configurator.MAX_STEPS + 1
        try:
            full = problem.walk(routes) + (problem.hops,)
        finally:
            ynk_configurator.LOOP_CHECK = saved
        for first, second in zip(short, full):
            assert first.shape == second.shape and (first == second).all()
        looping += int((full[0] == ynk_configurator.FAIL_LOOP).any())
    print("  %d of 40 bundle sets had looping packets" % looping)
    assert looping


@test
def default_routes_all_pairs():
    mesh = Mesh()
    config = ynk_cfggen.make_case("default")
    checker = ynk_cfgcheck.Checker(mesh, config)
    assert checker.run(), checker.errors[:3]
    # 64 * 63 ordered pairs per domain class, 64 tiles * 8 controllers per memory class
    assert checker.counts[0] == [4032, 0] and checker.counts[2] == [4032, 0]
    assert checker.counts[3] == [512, 0] and checker.counts[4] == [512, 0]


@test
def xy_graph_acyclic():
    mesh = Mesh()
    config = reset_config(mesh)
    checker = ynk_cfgcheck.Checker(mesh, config)
    checker.check_memory()
    checker.check_cycles()
    assert not checker.errors, checker.errors[:3]
    # XY has exactly the four X-to-Y turns, so no dependency goes from a Y channel to an X one
    for (tile, first), (_, second) in checker.graphs[3].edges():
        assert not (first in (0, 2) and second in (1, 3)), (tile, first, second)


@test
def planted_cycle_detected():
    # A 2x2 partition whose routers only send clockwise, so every route follows the ring
    mesh = Mesh()
    config = build(mesh, ynk_shapes.blocks(mesh))
    ring = {mesh.tile(0, 0): PORT_N, mesh.tile(0, 1): PORT_E, mesh.tile(1, 1): PORT_S,
            mesh.tile(1, 0): PORT_W}
    for tile, port in ring.items():
        config.dom_route[tile] = make_route(1 << port, 0xFF, port)
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    assert any("C_REQ dependency cycle" in error for error in errors), errors[:3]
    assert not any("C_REQ (" in error and "no permitted" in error for error in errors)


@test
def partition_crossing_detected():
    # Open the east port of (3,4) towards the top-right partition and let SE traffic use it
    mesh = Mesh()
    config = build(mesh, ynk_shapes.top_right(mesh))
    tile = mesh.tile(3, 4)
    config.dom_route[tile] = xy_route(mesh, tile)
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    assert any("leaves partition 0" in error for error in errors), errors[:3]


@test
def broken_tree_detected():
    mesh = Mesh()
    config = build(mesh, ynk_shapes.quadrants(mesh))
    config.tree[mesh.tile(1, 1)] = 0
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    assert any(error.startswith("C_SNP") for error in errors), errors[:3]


@test
def every_link_fault_bypassed():
    plain = Mesh()
    failed = []
    for link in plain.all_links():
        mesh = Mesh(dead_links=[link])
        try:
            config = reset_config(mesh)
            config.mem_route, config.mrsp_route = route_memory_classes(mesh)
        except Unroutable as error:
            failed.append("%s: %s" % (link, error))
            continue
        checker = ynk_cfgcheck.Checker(mesh, config)
        checker.check_memory()
        checker.check_cycles()
        if checker.errors:
            failed.append("%s: %s" % (link, checker.errors[0]))
    print("  %d of 112 link faults bypassed" % (112 - len(failed)))
    assert not failed, failed[:5]


@test
def every_router_fault_bypassed():
    plain = Mesh()
    failed = []
    for tile in range(plain.tiles):
        mesh = Mesh(dead_routers=[tile])
        try:
            config = reset_config(mesh)
            config.mem_route, config.mrsp_route = route_memory_classes(mesh)
            config.ctrl_en = [ctrl_mask(mesh)] * mesh.tiles
        except Unroutable as error:
            failed.append("%s: %s" % (plain.coord(tile), error))
            continue
        checker = ynk_cfgcheck.Checker(mesh, config)
        checker.check_memory()
        checker.check_cycles()
        if checker.errors:
            failed.append("%s: %s" % (plain.coord(tile), checker.errors[0]))
    print("  %d of 64 router faults bypassed" % (64 - len(failed)))
    for line in failed:
        print("  not bypassed: %s" % line)
    assert not failed, "%d router faults not bypassed" % len(failed)


@test
def mrsp_walks_own_bundle():
    # Clear every M_RSP bundle and keep XY for M_REQ. A response to the controller's own
    # tile ejects at once, and each of the other 8 * 63 stops at its first router.
    mesh = Mesh()
    config = reset_config(mesh)
    config.mrsp_route = [make_route(0, 0)] * mesh.tiles
    checker = ynk_cfgcheck.Checker(mesh, config)
    checker.check_memory()
    assert checker.counts[3] == [512, 0], checker.counts[3]
    assert checker.counts[4] == [512, 504], checker.counts[4]
    assert all(error.startswith("M_RSP") for error in checker.errors), checker.errors[:3]


@test
def class_bundles_differ_round_dead_router():
    # (2,2) is one of the router faults that a shared memory bundle cannot bypass
    mesh = Mesh(dead_routers=[Mesh().tile(2, 2)])
    request, response = route_memory_classes(mesh)
    assert request != response
    config = reset_config(mesh)
    config.mem_route, config.mrsp_route = request, response
    config.ctrl_en = [ctrl_mask(mesh)] * mesh.tiles
    checker = ynk_cfgcheck.Checker(mesh, config)
    checker.check_memory()
    checker.check_cycles()
    assert not checker.errors, checker.errors[:3]


@test
def path_shape_unroutable():
    mesh = Mesh()
    region = [mesh.tile(x, y) for x, y in ynk_shapes.PATH13]
    try:
        route_partition(mesh, region, region, max_roots=3)
    except Unroutable as error:
        print("  reported: %s" % error)
        return
    raise AssertionError("the 13-tile path partition was routed")


@test
def named_partitions_route():
    mesh = Mesh()
    for name in ("top_right", "quadrants", "blocks", "l_shape", "u_shape", "t_shape"):
        config = build(mesh, ynk_shapes.NAMED[name](mesh))
        errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
        assert not errors, "%s: %s" % (name, errors[:3])


@test
def apb_round_trip():
    mesh = Mesh()
    config = ynk_cfggen.make_case("bypass_link_3_3_4_3")
    lines = ynk_cfggen.apb_lines("round_trip", config)
    with tempfile.NamedTemporaryFile("w", suffix=".apb", delete=False) as handle:
        handle.write("\n".join(lines) + "\n")
    try:
        loaded_mesh, loaded = ynk_cfgcheck.load_apb(handle.name)
    finally:
        os.unlink(handle.name)
    assert loaded_mesh.dead_links == config.mesh.dead_links
    for tile in range(mesh.tiles):
        assert loaded.mem_route[tile] == config.mem_route[tile]
        assert loaded.mrsp_route[tile] == config.mrsp_route[tile]
        assert loaded.dom_route[tile] == config.dom_route[tile]
        assert loaded.part_reg(tile) == config.part_reg(tile)
        assert loaded.member_mask[tile] == config.member_mask[tile]
        assert loaded.win_base[tile] == config.win_base[tile]
        assert loaded.win_limit[tile] == config.win_limit[tile]
        assert loaded.tree_ctrl[tile] == config.tree_ctrl[tile]
        assert loaded.tree_range_ne[tile] == config.tree_range_ne[tile]
        assert loaded.tree_range_sw[tile] == config.tree_range_sw[tile]
        assert loaded.tree_num[tile] == config.tree_num[tile]


@test
def bad_sequences_rejected():
    for text in ("W 10000 00000000\n", "W 10000\nW 00008 00000001\n",
                 "W 10ffc 00000000\nW 00008 00000001\n"):
        with tempfile.NamedTemporaryFile("w", suffix=".apb", delete=False) as handle:
            handle.write(text)
        try:
            ynk_cfgcheck.load_apb(handle.name)
        except ynk_cfgcheck.CheckError:
            continue
        finally:
            os.unlink(handle.name)
        raise AssertionError("accepted %r" % text)


@test
def committed_cases_current():
    for name in ynk_cfggen.CASES:
        path = os.path.join(ynk_cfggen.CASE_DIR, name + ".apb")
        with open(path) as handle:
            committed = handle.read().splitlines()
        assert committed == ynk_cfggen.apb_lines(name, ynk_cfggen.make_case(name)), name


@test
def fused_cases_transit_only():
    # The fused routers carry their partition's ID but no member bit, and no mask holds them
    for name, count in (("two_part_fused", 2), ("two_part_fused_2x2", 1)):
        mesh, config = ynk_cfgcheck.load_apb(os.path.join(ynk_cfggen.CASE_DIR, name + ".apb"))
        assert len(config.fused) == count, (name, config.fused)
        outside = sum(1 << tile for tile in config.fused)
        for tile in config.fused:
            assert config.transit[tile] and not config.member[tile], (name, tile)
        assert not any(mask & outside for mask in config.member_mask), name
        assert not ynk_cfgcheck.check(mesh, config, log=lambda text: None), name

    # A fused tile put back into its partition's masks is reported
    mesh, config = ynk_cfgcheck.load_apb(os.path.join(ynk_cfggen.CASE_DIR, "two_part_fused.apb"))
    tile = min(config.fused)
    config.member[tile] = True
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    assert any("member bit" in error for error in errors), errors[:3]
    config.member[tile] = False
    config.transit[tile] = False
    errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
    assert any("not transit only" in error for error in errors), errors[:3]


@test
def uniform_load_of_xy():
    # Under XY, link (3,0) E carries the 4 sources west of it in row 0 to the 32 tiles east
    mesh, config = ynk_cfgcheck.load_apb(os.path.join(ynk_cfggen.CASE_DIR, "default.apb"))
    [(part, members, router, port, flits)] = ynk_cfgcheck.uniform_load(mesh, config, 0.3)
    assert members == 64 and abs(flits - 128 * 0.3 / 63) < 1e-9, (router, port, flits)



@test
def mixed_load_of_xy():
    # Under XY, link (0,4) N carries coherence from the 40 tiles of rows 0 to 4 to the 3
    # tiles above it in column 0, line requests from those 40 tiles to the 2 controllers
    # above it, and responses from the 4 controllers of rows 1 and 3 to those 3 tiles
    mesh = Mesh(8, 8)
    router, port, flits = ynk_cfgcheck.heaviest(
        ynk_cfgcheck.mix_load(mesh, reset_config(mesh), 1.0, 0.2))
    expected = 120 * 0.8 / 63 + 40 * 2 * 0.2 / 8 + 4 * 3 * 0.2 / 8
    assert (mesh.coord(router), port) == ((0, 4), PORT_N), (mesh.coord(router), port)
    assert abs(flits - expected) < 1e-9, (flits, expected)

    # Without line requests the load is uniform_load's, and no port takes more than it gets
    load = ynk_cfgcheck.mix_load(mesh, reset_config(mesh), 0.3)
    [(_, _, router, port, flits)] = ynk_cfgcheck.uniform_load(mesh, reset_config(mesh), 0.3)
    assert abs(load[(router, port)] - flits) < 1e-9
    assert abs(max(load.values()) - flits) < 1e-9


@test
def mesh_bench_load_of_xy():
    # Under XY, link (0,3) N carries unicasts from the 32 tiles of rows 0 to 3 to the 4 tiles
    # above it in column 0, their line requests to controllers 2 and 3, the responses of the
    # 4 controllers of rows 1 and 3 to those 4 tiles, and the snoops of the 60 tiles below
    # that tree edge
    mesh = Mesh(8, 8)
    snoop = 1.0 / 512
    router, port, flits = ynk_cfgcheck.heaviest(
        ynk_cfgcheck.endpoint_load(mesh, reset_config(mesh), 1.0, 1.0 / 32, snoop))
    expected = (32 * 4 * (1 - snoop) * 31 / 32 / 63 + 32 * 2 * (1 - snoop) / 32 / 8
                + 4 * 4 / 64 + 60 * snoop)
    assert (mesh.coord(router), port) == ((0, 3), PORT_N), (mesh.coord(router), port)
    assert abs(flits - expected) < 1e-9, (flits, expected)
    assert ynk_cfgcheck.mesh_bench_peak(8, 8) == "+peak_link=%d +peak_at=(0,3)N" % round(
        1000 * expected)


@test
def quadrants_take_xy():
    # In a 4x4 partition under XY, link (1,0) E carries the 2 sources west of it in row 0
    # to the 8 members east of it
    mesh, config = ynk_cfgcheck.load_apb(os.path.join(ynk_cfggen.CASE_DIR, "four_quadrants.apb"))
    for part, members, router, port, flits in ynk_cfgcheck.uniform_load(mesh, config, 0.3):
        assert members == 16 and abs(flits - 16 * 0.3 / 15) < 1e-9, (part, router, port, flits)
    assert ynk_cfggen.make_case("four_quadrants").notes[0].startswith("partition 0 turn model XY")


@test
def top_right_rest_spread():
    # Y first to SE only: link (2,0) E carries row 0 sources west of it to the 24 members
    # from column 3 on (72 routes), and the 21 sources above them to (3,0) to (7,0) (105)
    mesh, config = ynk_cfgcheck.load_apb(os.path.join(ynk_cfggen.CASE_DIR, "two_part.apb"))
    loads = {part: (router, port, flits)
             for part, _, router, port, flits in ynk_cfgcheck.uniform_load(mesh, config, 0.3)}
    router, port, flits = loads[0]
    assert (mesh.coord(router), port) == ((2, 0), PORT_E), loads[0]
    assert abs(flits - 177 * 0.3 / 47) < 1e-9, flits

def tree_errors(config):
    return ynk_cfgcheck.check(config.mesh, config, log=lambda text: None)


@test
def tree_numbering_2x2():
    # Root (0,0); its N child (0,1) and that one's E child (1,1) come before the E child (1,0)
    mesh = Mesh(2, 2)
    registers, numbers, bits, root = tree_partition(mesh, range(4))
    assert root == 0 and numbers == {0: 0, 2: 1, 3: 2, 1: 3}, numbers
    # Root: parent none, number 0, N range 1-2, E range 3-3, S and W empty
    assert registers[0] == (1 | (7 << 1), pack_ranges((1, 2), (3, 3)),
                            pack_ranges(EMPTY_RANGE, EMPTY_RANGE)), registers[0]
    assert registers[3] == (1 | (3 << 1) | (2 << 4), pack_ranges(EMPTY_RANGE, EMPTY_RANGE),
                            pack_ranges(EMPTY_RANGE, EMPTY_RANGE)), registers[3]
    config = ynk_cfggen.make_case("tree_2x2")
    assert all(ctrl & 1 for ctrl in config.tree_ctrl)
    assert config.tree_num[3][0] == 0x02010300, hex(config.tree_num[3][0])
    assert not tree_errors(config)


@test
def tree_subtrees_contiguous():
    mesh = Mesh()
    region = [mesh.tile(x, y) for x, y in ynk_shapes.PATH13]
    registers, numbers, bits, root = tree_partition(mesh, region)
    assert sorted(numbers.values()) == list(range(13))
    for tile, (ctrl, range_ne, range_sw) in registers.items():
        _, parent, own, ranges = ynk_cfgcheck.tree_fields(ctrl, range_ne, range_sw)
        assert own == numbers[tile]
        for port, (low, high) in ranges.items():
            if low > high:
                continue
            inside = [other for other, number in numbers.items() if low <= number <= high]
            assert len(inside) == high - low + 1 and own < low, (tile, port)


@test
def unroutable_shapes_take_tree():
    # The committed cases equal the configurator's output, as checked above
    for name, routers in (("snake", 36), ("path13", 32)):
        mesh, config = ynk_cfgcheck.load_apb(os.path.join(ynk_cfggen.CASE_DIR, name + ".apb"))
        assert sum(ctrl & 1 for ctrl in config.tree_ctrl) == routers, name
        errors = ynk_cfgcheck.check(mesh, config, log=lambda text: None)
        assert not errors, "%s: %s" % (name, errors[:3])


@test
def lbdr_partition_keeps_zero_tree_registers():
    config = ynk_cfggen.make_case("two_part")
    assert not any(config.tree_ctrl) and not any(map(any, config.tree_num))


@test
def broken_range_detected():
    # Empty the N range of the 2x2 root, so (0,1) and (1,1) are reached from nowhere
    config = ynk_cfggen.make_case("tree_2x2")
    config.tree_range_ne[0] = pack_ranges(EMPTY_RANGE, (3, 3))
    errors = tree_errors(config)
    assert any("C_REQ" in error and "in no range at the root" in error for error in errors), \
        errors[:3]


@test
def wrong_parent_detected():
    # (0,1) names its child (1,1) as its parent, so climbing heads bounce back from there
    config = ynk_cfggen.make_case("tree_2x2")
    config.tree_ctrl[2] = (config.tree_ctrl[2] & ~(7 << 1)) | (PORT_E << 1)
    errors = tree_errors(config)
    assert any("C_REQ (0, 1)" in error and "U-turn at (1, 1)" in error for error in errors), \
        errors[:3]


@test
def wrong_number_detected():
    # The table of (0,0) gives (1,0) the number of (1,1), so the head ejects at the wrong router
    config = ynk_cfggen.make_case("tree_2x2")
    config.tree_num[0][0] = 0x02020100
    errors = tree_errors(config)
    assert any("DEST_DROP" in error for error in errors), errors[:3]


@test
def tree_cycle_detected():
    # Every 2x2 router sends every foreign number clockwise, so all routes arrive on a ring
    config = ynk_cfggen.make_case("tree_2x2")
    clockwise = {0: 0, 2: 1, 3: 2, 1: 3}
    for tile, port in clockwise.items():
        ranges = [EMPTY_RANGE] * 4
        ranges[port] = (0, 63)
        own = (config.tree_ctrl[tile] >> 4) & 63
        config.tree_ctrl[tile] = 1 | (PORT_NONE << 1) | (own << 4)
        config.tree_range_ne[tile] = pack_ranges(ranges[0], ranges[1])
        config.tree_range_sw[tile] = pack_ranges(ranges[2], ranges[3])
    errors = tree_errors(config)
    assert any("C_REQ dependency cycle" in error for error in errors), errors[:3]
    assert not any("C_REQ (" in error for error in errors), errors[:3]


@test
def disconnected_partition_reported():
    mesh = Mesh(dead_links=[(Mesh().tile(1, 0), Mesh().tile(2, 0))])
    try:
        build(mesh, ynk_shapes.path13(mesh))
    except Disconnected as error:
        print("  reported: %s" % error)
        return
    raise AssertionError("a partition cut in two was built")


@test
def reduced_sweep():
    # Fixed seed, so the same 20 partitionings and one of them with every single fault.
    # The named shapes and the memory faults have their own tests above.
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "ynk_sweep.py")
    result = subprocess.run([sys.executable, script, "--random", "20", "--with-faults", "1",
                             "--skip-memory", "--skip-named"], capture_output=True, text=True)
    for line in result.stdout.splitlines():
        if not line.endswith("done"):
            print("  " + line)
    assert result.returncode == 0, result.stderr[-2000:]


def main():
    np.seterr(all="raise")
    names = sys.argv[1:]
    passed = failed = 0
    for function in TESTS:
        if names and function.__name__ not in names:
            continue
        print("test %s" % function.__name__)
        sys.stdout.flush()
        try:
            function()
        except Exception:
            failed += 1
            print("FAIL %s" % function.__name__)
            traceback.print_exc(limit=2, file=sys.stdout)
        else:
            passed += 1
            print("PASS %s" % function.__name__)
        sys.stdout.flush()
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
