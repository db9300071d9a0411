#!/usr/bin/env python3
# Memory-network bypass of a failed router

import sys

from ynk_config import (PORT_E, PORT_N, PORT_S, PORT_W, TURN, make_route, split_route,
                        xy_route)


def set_turns(route, on=(), off=()):
    conn, turns, deroute = split_route(route)
    for pair in on:
        turns |= 1 << TURN[pair]
    for pair in off:
        turns &= ~(1 << TURN[pair])
    return make_route(conn, turns, deroute)


def set_deroute(route, port):
    conn, turns, _ = split_route(route)
    return make_route(conn, turns, port)


def ring_routes(mesh, dead, lower_side, upper_side):
    """XY with the flows through a dead interior router sent round it."""
    x0, y0 = mesh.coord(dead)
    routes = [xy_route(mesh, tile) if tile != dead else make_route(0, 0)
              for tile in range(mesh.tiles)]

    # Send row traffic one row up or down at the router before the dead one
    west = mesh.tile(x0 - 1, y0)
    east = mesh.tile(x0 + 1, y0)
    routes[west] = set_turns(routes[west], on=[(PORT_N, PORT_E), (PORT_S, PORT_E)])
    routes[east] = set_turns(routes[east], on=[(PORT_N, PORT_W), (PORT_S, PORT_W)])

    # Deroute column traffic into a side column
    for row, side, climb in ((y0 - 1, lower_side, PORT_N), (y0 + 1, upper_side, PORT_S)):
        back = PORT_W if side == PORT_E else PORT_E
        step = 1 if side == PORT_E else -1
        beside = mesh.tile(x0, row)
        routes[beside] = set_deroute(routes[beside], side)

        # Hand the side router's quadrant towards the dead column to the Y port.
        # A packet that reached the router beside the dead one from the side column
        # with the dead column ahead would need a U-turn there.
        corner = mesh.tile(x0 + step, row)
        routes[corner] = set_turns(routes[corner], on=[(climb, back)], off=[(back, climb)])

        # Row traffic that climbed into the dead row leaves it the same way
        level = mesh.tile(x0 + step, y0)
        routes[level] = set_deroute(routes[level], climb)
    return routes


def search(mesh, problem):
    """Ring bundles round a dead interior router that route the problem, or None.

    The two sides must differ. With one side column for both rows, the dead row's
    far side is reached from above and below at once and needs two deroute ports.
    """
    if len(mesh.dead_routers) != 1 or mesh.dead_links:
        return None
    dead = next(iter(mesh.dead_routers))
    x0, y0 = mesh.coord(dead)
    if not (0 < x0 < mesh.size_x - 1 and 0 < y0 < mesh.size_y - 1):
        return None
    for lower, upper in ((PORT_E, PORT_W), (PORT_W, PORT_E)):
        routes = ring_routes(mesh, dead, lower, upper)
        if problem.score(routes)[0][0] == 0:
            return routes
    return None


# One bundle per memory class

def yx_bundle(mesh, tile):
    conn, _, deroute = split_route(xy_route(mesh, tile))
    route = make_route(conn, 0, deroute)
    return set_turns(route, on=[(PORT_N, PORT_E), (PORT_N, PORT_W), (PORT_S, PORT_E),
                                (PORT_S, PORT_W)])


def class_routes(mesh):
    """M_REQ and M_RSP bundles round a dead interior router, or None.

    Requests run XY and responses YX. Both then cross the dead router only in its
    own row, because every controller sits in an edge column, and both step round
    it through the rows above and below.
    """
    if len(mesh.dead_routers) != 1 or mesh.dead_links:
        return None
    dead = next(iter(mesh.dead_routers))
    x0, y0 = mesh.coord(dead)
    if not (0 < x0 < mesh.size_x - 1 and 0 < y0 < mesh.size_y - 1):
        return None
    if x0 in (1, mesh.size_x - 2) and y0 < 2:
        return None
    blank = make_route(0, 0)
    request = [xy_route(mesh, tile) if tile != dead else blank for tile in range(mesh.tiles)]
    response = [yx_bundle(mesh, tile) if tile != dead else blank for tile in range(mesh.tiles)]
    west = mesh.tile(x0 - 1, y0)
    east = mesh.tile(x0 + 1, y0)

    # Eastbound packets climb at the west neighbour, westbound ones drop at the east one
    request[west] = set_deroute(set_turns(request[west], on=[(PORT_N, PORT_E), (PORT_S, PORT_E)]),
                                PORT_N)
    request[east] = set_deroute(set_turns(request[east], on=[(PORT_N, PORT_W), (PORT_S, PORT_W)]),
                                PORT_S)
    if x0 in (1, mesh.size_x - 2):
        edge_response(mesh, response, x0, y0)
        return request, response

    # Keep detoured responses in the X direction until past the dead column
    response[west] = set_deroute(response[west], PORT_N)
    response[east] = set_deroute(response[east], PORT_S)
    for x in (x0 - 1, x0):
        tile = mesh.tile(x, y0 + 1)
        response[tile] = set_turns(response[tile], on=[(PORT_E, PORT_S)])
    for x in (x0, x0 + 1):
        tile = mesh.tile(x, y0 - 1)
        response[tile] = set_turns(response[tile], on=[(PORT_W, PORT_N)])
    return request, response


def mirror_route(route):
    """The same bundle with east and west swapped."""
    conn, turns, deroute = split_route(route)
    swap = {PORT_E: PORT_W, PORT_W: PORT_E}
    mirrored_conn = 0
    for port in (PORT_N, PORT_E, PORT_S, PORT_W):
        if conn >> port & 1:
            mirrored_conn |= 1 << swap.get(port, port)
    mirrored_turns = 0
    for (first, second), bit in TURN.items():
        if turns >> bit & 1:
            mirrored_turns |= 1 << TURN[(swap.get(first, first), swap.get(second, second))]
    return make_route(mirrored_conn, mirrored_turns, swap.get(deroute, deroute))


def edge_response(mesh, response, x0, y0):
    """Responses round a dead router in the column next to a controller column.

    The west case is built and mirrored for the east one. Responses from the west
    controllers for the dead router's row drop one row and climb the column past the
    dead one, which then also carries those for the dead column above the dead row.
    Responses from the east controllers for the edge router in the dead row leave the
    row two columns early and pass two rows below, clear of that climb.
    """
    size_x = mesh.size_x
    flip = x0 != 1

    def place(x, y):
        return mesh.tile(size_x - 1 - x if flip else x, y)

    def edit(x, y, change):
        tile = place(x, y)
        route = mirror_route(response[tile]) if flip else response[tile]
        route = change(route)
        response[tile] = mirror_route(route) if flip else route

    # Drop and climb past the dead column
    edit(0, y0, lambda route: set_deroute(route, PORT_S))
    edit(0, y0 - 1, lambda route: set_turns(route, on=[(PORT_E, PORT_N)]))
    edit(1, y0 - 1, lambda route: set_deroute(set_turns(route, on=[(PORT_E, PORT_N)]), PORT_E))

    # Leave the dead row two columns early and pass two rows below
    def close_west(route):
        conn, turns, _ = split_route(route)
        return make_route(conn & ~(1 << PORT_W), turns, PORT_S)

    edit(3, y0, close_west)
    edit(3, y0 - 1, lambda route: set_deroute(set_turns(route, off=[(PORT_W, PORT_N),
                                                                    (PORT_N, PORT_W)]), PORT_S))
    for x in (1, 2, 3):
        edit(x, y0 - 2, lambda route: set_turns(route, on=[(PORT_W, PORT_N)]))


# Single-fault sweep

def check_classes(mesh, request, response):
    """Checker errors of M_REQ on the request bundles and of M_RSP on the response ones."""
    # Import here, because the configurator imports this module
    from ynk_cfgcheck import Checker
    from ynk_config import reset_config
    from ynk_configurator import ctrl_mask
    config = reset_config(mesh)
    config.mem_route = request
    config.mrsp_route = response
    config.ctrl_en = [ctrl_mask(mesh)] * mesh.tiles
    checker = Checker(mesh, config)
    checker.check_memory()
    checker.check_cycles()
    return checker.errors


def sweep(class_bundles):
    """Count the single faults bypassed, with or without one bundle per memory class."""
    from ynk_config import Mesh
    from ynk_configurator import Unroutable, route_memory
    plain = Mesh()
    faults = [("router %s" % (plain.coord(tile),), Mesh(dead_routers=[tile]))
              for tile in range(plain.tiles)]
    for low, high in plain.all_links():
        name = "link %s-%s" % (plain.coord(low), plain.coord(high))
        faults.append((name, Mesh(dead_links=[(low, high)])))
    missed = []
    for name, mesh in faults:
        try:
            routes = route_memory(mesh)
            errors = check_classes(mesh, routes, routes)
        except Unroutable as error:
            errors = [str(error)]
        how = "shared bundle"
        if errors and class_bundles:
            pair = class_routes(mesh)
            if pair is not None:
                errors = check_classes(mesh, *pair)
                how = "class bundles"
        if errors:
            missed.append(name)
            print("FAIL %s: %s" % (name, errors[0]))
        else:
            print("PASS %s (%s)" % (name, how))
        sys.stdout.flush()
    routers = sum(1 for name in missed if name.startswith("router"))
    print("%d of 64 router faults and %d of 112 link faults bypassed%s"
          % (64 - routers, 112 - (len(missed) - routers),
             " with class bundles" if class_bundles else ""))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(sweep("--shared-bundle" not in sys.argv[1:]))
