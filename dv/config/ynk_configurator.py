# Routing bit computation for both networks

import collections
import itertools
import random

import numpy as np

import ynk_bypass
from ynk_config import (ADDR_WIDTH, EMPTY_RANGE, MESH_PORTS, OPPOSITE, PORT_E, PORT_L, PORT_N,
                        PORT_NONE, PORT_S, PORT_W, TURN, WINDOW_SHIFT, Config, default_tree,
                        make_route, pack_numbers, pack_ranges, pack_tree_ctrl, split_route,
                        xy_route)

CYCLE_WEIGHT = 8
CHANNELS = 256
MAX_STEPS = 60
LOOP_CHECK = 16
CANDIDATE_PATHS = 24
DETOUR_LENGTH = 3
DESCENT_PASSES = 3
MAX_ROOTS = 1
MAX_ROUNDS = 12
ROOT_ORDER_CACHE = 256

OPPOSITE_PORT = np.array([OPPOSITE[port] for port in MESH_PORTS], dtype=np.int64)

FAIL_NONE, FAIL_NOPORT, FAIL_UTURN, FAIL_OUTSIDE, FAIL_LOOP = range(5)
FAIL_TEXT = {FAIL_NOPORT: "no permitted port", FAIL_UTURN: "U-turn",
             FAIL_OUTSIDE: "leaves the region", FAIL_LOOP: "loops"}


class Unroutable(Exception):
    pass


class Disconnected(Unroutable):
    pass


# Root orders by mesh and region, because the tree builder asks again after a failed search
ROOT_ORDERS = {}


def cycle_core(sources, targets):
    """Channels left after trimming every channel without a predecessor or successor.

    The core is empty exactly when the dependency graph has no cycle.
    """
    adjacency = np.zeros((CHANNELS, CHANNELS), dtype=bool)
    adjacency[sources, targets] = True
    alive = np.zeros(CHANNELS, dtype=bool)
    alive[sources] = True
    alive[targets] = True
    while True:
        sub = adjacency & alive[:, None] & alive[None, :]
        keep = alive & sub.any(axis=0) & sub.any(axis=1)
        if (keep == alive).all():
            return np.nonzero(alive)[0]
        alive = keep


class Problem:
    """A set of routes to find with one bundle per router.

    Pairs are (source tile, destination tile, dst_m, class group). Routes must stay
    on routers of the region. Dependencies are kept per class group.
    """

    def __init__(self, mesh, region, pairs, legal_turn=None):
        self.mesh = mesh
        self.region = np.zeros(mesh.tiles, dtype=bool)
        self.region[list(region)] = True
        self.legal_turn = legal_turn
        tiles = np.arange(mesh.tiles)
        self.tile_x = tiles % mesh.size_x
        self.tile_y = tiles // mesh.size_x
        neighbour = np.full((mesh.tiles, 4), -1, dtype=np.int64)
        for tile in range(mesh.tiles):
            for port in MESH_PORTS:
                other = mesh.neighbour(tile, port)
                if other is not None:
                    neighbour[tile, port] = other
        self.neighbour = neighbour
        pairs = np.array(pairs, dtype=np.int64).reshape(-1, 4)
        self.src = pairs[:, 0]
        self.dst = pairs[:, 1]
        self.dst_m = pairs[:, 2].astype(bool)
        self.group = pairs[:, 3]
        self.dests = np.unique(self.dst)

    def ports(self, routes):
        """Port table [router, destination tile] from the bundles."""
        routes = np.asarray(routes, dtype=np.int64)
        conn = routes & 0xF
        turns = (routes >> 4) & 0xFF
        deroute = (routes >> 12) & 0x7
        cur_x = self.tile_x[:, None]
        cur_y = self.tile_y[:, None]
        dst_x = self.tile_x[None, :]
        dst_y = self.tile_y[None, :]
        go_n, go_s = dst_y > cur_y, dst_y < cur_y
        go_e, go_w = dst_x > cur_x, dst_x < cur_x

        def bit(values, index):
            return ((values >> index) & 1).astype(bool)[:, None]

        def turn(first, second):
            return bit(turns, TURN[(first, second)])

        ok_n = bit(conn, PORT_N) & ((go_n & ~go_e & ~go_w) | (go_n & go_e & turn(PORT_N, PORT_E)) |
                                    (go_n & go_w & turn(PORT_N, PORT_W)))
        ok_e = bit(conn, PORT_E) & ((go_e & ~go_n & ~go_s) | (go_e & go_n & turn(PORT_E, PORT_N)) |
                                    (go_e & go_s & turn(PORT_E, PORT_S)))
        ok_s = bit(conn, PORT_S) & ((go_s & ~go_e & ~go_w) | (go_s & go_e & turn(PORT_S, PORT_E)) |
                                    (go_s & go_w & turn(PORT_S, PORT_W)))
        ok_w = bit(conn, PORT_W) & ((go_w & ~go_n & ~go_s) | (go_w & go_n & turn(PORT_W, PORT_N)) |
                                    (go_w & go_s & turn(PORT_W, PORT_S)))
        deroute_ok = (deroute < 4) & ((conn >> np.minimum(deroute, 3)) & 1).astype(bool)
        fallback = np.where(deroute_ok, deroute, PORT_NONE)[:, None]
        port = np.where(ok_s, PORT_S, fallback)
        port = np.where(ok_n, PORT_N, port)
        port = np.where(ok_w, PORT_W, port)
        port = np.where(ok_e, PORT_E, port)
        here = ~(go_n | go_s | go_e | go_w)
        return np.where(here, PORT_L, port)

    def walk(self, routes):
        """Walk every pair; return failure codes, paths of failures and dependency edges."""
        port_table = self.ports(routes)
        count = len(self.src)
        pos = self.src.copy()
        prev_port = np.full(count, -1, dtype=np.int64)
        status = np.full(count, -1, dtype=np.int64)
        status[~self.region[pos]] = FAIL_OUTSIDE
        hops = np.zeros(count, dtype=np.int64)
        visited = [pos.copy()]
        pos_before = pos.copy()
        edges = []
        checkpoint = np.full(count, -1, dtype=np.int64)
        checkpoint_row = np.zeros(count, dtype=np.int64)
        period = np.zeros(count, dtype=np.int64)
        looping = np.zeros(count, dtype=bool)
        for _ in range(MAX_STEPS):
            active = status < 0
            if not active.any():
                break
            index = np.nonzero(active)[0]
            here = pos[index]
            port = port_table[here, self.dst[index]]
            arrived = port == PORT_L
            status[index[arrived]] = FAIL_NONE
            noport = port == PORT_NONE
            status[index[noport]] = FAIL_NOPORT
            moving = ~(arrived | noport)
            uturn = moving & (prev_port[index] >= 0) & (
                port == OPPOSITE_PORT[np.maximum(prev_port[index], 0)])
            status[index[uturn]] = FAIL_UTURN
            moving &= ~uturn
            index = index[moving]
            hops[index] += 1
            here = here[moving]
            port = port[moving]
            with_input = prev_port[index] >= 0
            if with_input.any():
                before = pos_before[index[with_input]]
                in_channel = before * 4 + prev_port[index[with_input]]
                out_channel = here[with_input] * 4 + port[with_input]
                edges.append((self.group[index[with_input]] * CHANNELS + in_channel) * CHANNELS
                             + out_channel)
            nxt = self.neighbour[here, port]
            outside = ~self.region[nxt]
            status[index[outside]] = FAIL_OUTSIDE
            pos_before = pos.copy()
            pos[index] = nxt
            prev_port[index] = port
            visited.append(pos.copy())

            # Find packets back in an earlier state, at checkpoints on powers of two
            row = len(visited) - 1
            if row < LOOP_CHECK:
                continue
            live = status < 0
            state = pos * 4 + prev_port
            repeat = live & ~looping & (state == checkpoint)
            looping |= repeat
            period[repeat] = row - checkpoint_row[repeat]
            if row & (row - 1) == 0:
                fresh = live & ~looping
                checkpoint[fresh] = state[fresh]
                checkpoint_row[fresh] = row

            # Stop once every packet still moving is in a loop, and repeat each loop's
            # positions up to the last step, so the paths read as after a full walk
            if live.any() and looping[live].all():
                steps = np.arange(row + 1, MAX_STEPS + 1)[:, None]
                rows = np.where(live[None, :],
                                checkpoint_row + (steps - checkpoint_row) % np.maximum(period, 1),
                                row)
                visited.extend(np.array(visited)[rows, np.arange(count)])
                break
        status[status < 0] = FAIL_LOOP
        self.hops = np.where(status == FAIL_LOOP, 0, hops)
        edges = np.unique(np.concatenate(edges)) if edges else np.zeros(0, dtype=np.int64)
        return status, edges, np.array(visited)

    def score(self, routes):
        """Failures plus weighted cycle routers, and the hops the failing pairs still make.

        The hop count breaks ties, so a change that carries a failing packet further
        is preferred; this lets the search cross plateaus one router at a time.
        """
        status, edges, visited = self.walk(routes)
        failing = np.nonzero(status != FAIL_NONE)[0]
        cyclic = set()
        groups = edges // (CHANNELS * CHANNELS)
        for group in np.unique(groups):
            chosen = edges[groups == group] % (CHANNELS * CHANNELS)
            core = cycle_core(chosen // CHANNELS, chosen % CHANNELS)
            cyclic.update(int(channel) // 4 for channel in core)
        value = len(failing) + CYCLE_WEIGHT * len(cyclic)
        progress = int(self.hops[failing].sum())
        return (value, -progress), failing, cyclic, visited, status

    def candidates(self, failing, cyclic, visited, status, rng):
        """Routers worth changing: the end of each failing path, its neighbours, and cycles."""
        routers = set(cyclic)
        chosen = list(failing)
        if len(chosen) > CANDIDATE_PATHS:
            chosen = rng.sample(chosen, CANDIDATE_PATHS)
        for pair in chosen:
            path = visited[:, pair].tolist()
            while len(path) > 1 and path[-1] == path[-2]:
                path.pop()
            routers.update(path[-3:])
            for port in MESH_PORTS:
                other = self.neighbour[path[-1], port]
                if other >= 0:
                    routers.add(int(other))
        return sorted(int(router) for router in routers if self.region[router])

    def moves(self, routes, router):
        """Single changes at a router, and a deroute paired with its U-turn fix."""
        conn, turns, deroute = split_route(routes[router])
        result = []
        for (first, second), bit in TURN.items():
            if turns >> bit & 1:
                result.append({router: make_route(conn, turns & ~(1 << bit), deroute)})
            elif self.legal_turn is None or self.legal_turn(router, first, second):
                result.append({router: make_route(conn, turns | (1 << bit), deroute)})
        for port in list(MESH_PORTS) + [PORT_NONE]:
            if port == deroute or (port != PORT_NONE and not conn >> port & 1):
                continue
            change = {router: make_route(conn, turns, port)}
            result.append(change)
            # Detour: the deroute, then steer the next routers off the way back
            if port == PORT_NONE:
                continue
            back = OPPOSITE[port]
            other = int(self.neighbour[router, port])
            for blocked in MESH_PORTS:
                if blocked in (port, back) or conn >> blocked & 1:
                    continue
                detour = dict(change)
                step = other
                for _ in range(DETOUR_LENGTH):
                    if step < 0 or not self.region[step]:
                        break
                    detour[step] = away_from(routes[step], back)
                    result.append(dict(detour))
                    step = int(self.neighbour[step, blocked])
        return result

    def solve(self, routes, seed=1, max_rounds=40):
        """Local search: apply the change that lowers the score most, or keeps it on a plateau."""
        rng = random.Random(seed)
        routes = list(routes)
        value, failing, cyclic, visited, status = self.score(routes)
        best = (value, list(routes))
        seen = {tuple(routes)}
        for _ in range(max_rounds):
            if value[0] == 0:
                break
            choice = None
            for router in self.candidates(failing, cyclic, visited, status, rng):
                for change in self.moves(routes, router):
                    trial_routes = list(routes)
                    for tile, route in change.items():
                        trial_routes[tile] = route
                    key = tuple(trial_routes)
                    if key in seen:
                        continue
                    trial = self.score(trial_routes)[0]
                    if choice is None or trial < choice[0]:
                        choice = (trial, trial_routes, key)
            if choice is None or choice[0][0] > value[0]:
                break
            routes = choice[1]
            seen.add(choice[2])
            value, failing, cyclic, visited, status = self.score(routes)
            if value < best[0]:
                best = (value, list(routes))
        # Score the best bundles again only when the search has moved on from them
        if best[1] != routes:
            routes = best[1]
            value, failing, cyclic, visited, status = self.score(routes)
        return routes, value[0], failing, cyclic, status


def away_from(route, back):
    """Steer the diagonal quadrants of a bundle off the port back."""
    conn, turns, deroute = split_route(route)

    def setbit(first, second, on):
        nonlocal turns
        bit = TURN[(first, second)]
        turns = turns | (1 << bit) if on else turns & ~(1 << bit)

    if back in (PORT_E, PORT_W):
        for other in (PORT_N, PORT_S):
            setbit(back, other, False)
            setbit(other, back, True)
    else:
        for other in (PORT_E, PORT_W):
            setbit(other, back, True)
    return make_route(conn, turns, deroute)


# Domain network

def bfs_tree(mesh, region, root):
    """Levels and parents of a BFS tree over live links inside the region."""
    level = {root: 0}
    parent = {root: None}
    queue = collections.deque([root])
    while queue:
        tile = queue.popleft()
        # Prefer the vertical parent, so a full mesh from (0,0) gives row 0 plus columns
        for port in (PORT_N, PORT_E, PORT_S, PORT_W):
            other = mesh.neighbour(tile, port)
            if other is None or other not in region or other in level:
                continue
            if not mesh.link_alive(tile, port):
                continue
            level[other] = level[tile] + 1
            parent[other] = tile
            queue.append(other)
    return level, parent


def root_order(mesh, region):
    """Region routers by eccentricity inside the region, then tile number."""
    key = (mesh.size_x, mesh.size_y, mesh.dead_routers, mesh.dead_links, frozenset(region))
    if key not in ROOT_ORDERS:
        if len(ROOT_ORDERS) >= ROOT_ORDER_CACHE:
            ROOT_ORDERS.clear()
        try:
            ROOT_ORDERS[key] = find_root_order(mesh, region)
        except Disconnected as error:
            ROOT_ORDERS[key] = error
    if isinstance(ROOT_ORDERS[key], Disconnected):
        raise Disconnected(str(ROOT_ORDERS[key]))
    return list(ROOT_ORDERS[key])


def find_root_order(mesh, region):
    eccentricity = {}
    for tile in region:
        level, _ = bfs_tree(mesh, region, tile)
        if len(level) != len(region):
            raise Disconnected("partition is not connected")
        eccentricity[tile] = max(level.values())
    return sorted(region, key=lambda tile: (eccentricity[tile], tile))


def updown_legal(mesh, level):
    """Turn legality under Up*/Down*: never a down channel followed by an up channel."""

    def legal(router, first, second):
        middle = mesh.neighbour(router, first)
        if middle is None or middle not in level:
            return False
        last = mesh.neighbour(middle, second)
        if last is None or last not in level or not mesh.link_alive(middle, second):
            # No such turn: the bit only steers the quadrant choice upstream
            return True
        down_first = level[middle] > level[router]
        up_second = level[last] < level[middle]
        return not (down_first and up_second)

    return legal


def domain_initial(mesh, region, level, parent, legal):
    routes = {}
    for tile in region:
        conn = 0
        for port in MESH_PORTS:
            other = mesh.neighbour(tile, port)
            if other is not None and other in region and mesh.link_alive(tile, port):
                conn |= 1 << port
        turns = 0
        for (first, second), bit in TURN.items():
            if conn >> first & 1:
                middle = mesh.neighbour(tile, first)
                if mesh.link_alive(middle, second) and mesh.neighbour(middle, second) in region \
                        and legal(tile, first, second):
                    turns |= 1 << bit
        deroute = PORT_NONE
        if parent[tile] is not None:
            for port in MESH_PORTS:
                if mesh.neighbour(tile, port) == parent[tile]:
                    deroute = port
        routes[tile] = make_route(conn, turns, deroute)
    return routes


def tree_bits(mesh, region, parent):
    bits = {tile: 0 for tile in region}
    for tile, up in parent.items():
        if up is None:
            continue
        for port in MESH_PORTS:
            if mesh.neighbour(tile, port) == up:
                bits[tile] |= 1 << port
                bits[up] |= 1 << OPPOSITE[port]
    return bits


def route_partition(mesh, region, members, max_roots=MAX_ROOTS, seed=1, max_rounds=40):
    """Domain bundles, tree bits, root and routing name of one partition; raises Unroutable.

    Turn models come first, and the one with the lightest heaviest link wins. Up*/Down*
    with the local search is the fallback.
    """
    region = set(region)
    if len(region) == 1:
        tile = next(iter(region))
        return {tile: make_route(0, 0)}, {tile: 0}, tile, "single router"
    pairs = [(source, dest, 0, 0) for source in members for dest in members if source != dest]
    roots = root_order(mesh, region)
    if max_roots is not None:
        roots = roots[:max_roots]
    if pairs:
        found = turn_model_partition(mesh, region, members, pairs, max_rounds)
        if found is not None:
            routes, name = found
            _, parent = bfs_tree(mesh, region, roots[0])
            return routes, tree_bits(mesh, region, parent), roots[0], name
    routes, bits, root = updown_partition(mesh, region, pairs, roots, seed, max_rounds)
    return routes, bits, root, "Up*/Down*"


# Turn models

# Diagonal quadrants as (X port, Y port), in the order NE, NW, SE, SW
QUADRANTS = ((PORT_E, PORT_N), (PORT_W, PORT_N), (PORT_E, PORT_S), (PORT_W, PORT_S))
QUADRANT_NAMES = ("NE", "NW", "SE", "SW")
UNREACHABLE = 1 << 20
TURN_ROUNDS = 4


def turn_models():
    """Y-first flags per quadrant, fewest first, so XY leads and wins ties.

    The two patterns that alternate X and Y round the quadrants are left out, because
    their four turns close a ring round every 2x2 block.
    """
    models = []
    for count in range(5):
        for flags in itertools.product((False, True), repeat=4):
            if sum(flags) == count and flags not in ((False, True, True, False),
                                                     (True, False, False, True)):
                models.append(flags)
    return models


TURN_MODELS = turn_models()


def model_name(flags):
    if not any(flags):
        return "XY"
    if all(flags):
        return "YX"
    return "X first, Y first to %s" % " and ".join(
        name for name, y_first in zip(QUADRANT_NAMES, flags) if y_first)


def model_legal(flags):
    """Turn legality of a model: each quadrant keeps only the turn of its first dimension."""
    allowed = set()
    for (x_port, y_port), y_first in zip(QUADRANTS, flags):
        allowed.add((y_port, x_port) if y_first else (x_port, y_port))
    return lambda router, first, second: (first, second) in allowed


def region_distances(mesh, region):
    """Hops between routers of a region over its live links."""
    dist = np.full((mesh.tiles, mesh.tiles), UNREACHABLE, dtype=np.int64)
    for source in region:
        dist[source, source] = 0
        queue = collections.deque([source])
        while queue:
            tile = queue.popleft()
            for port in MESH_PORTS:
                other = mesh.neighbour(tile, port)
                if other is None or other not in region or not mesh.link_alive(tile, port):
                    continue
                if dist[source, other] == UNREACHABLE:
                    dist[source, other] = dist[source, tile] + 1
                    queue.append(other)
    return dist


class TurnChoice:
    """Per-router counts of destinations that each port brings one hop nearer."""

    def __init__(self, mesh, region, members):
        dist = region_distances(mesh, region)
        self.routers = {}
        for router in sorted(region):
            x, y = mesh.coord(router)
            conn = 0
            for port in MESH_PORTS:
                other = mesh.neighbour(router, port)
                if other is not None and other in region and mesh.link_alive(router, port):
                    conn |= 1 << port

            # Group the destinations by straight direction or diagonal quadrant
            groups = {}
            for dest in members:
                if dest == router:
                    continue
                dest_x, dest_y = mesh.coord(dest)
                horizontal = PORT_E if dest_x > x else PORT_W if dest_x < x else None
                vertical = PORT_N if dest_y > y else PORT_S if dest_y < y else None
                key = (horizontal, vertical) if horizontal is not None and vertical is not None \
                    else horizontal if horizontal is not None else vertical
                groups.setdefault(key, []).append(dest)

            # Count, for each port and group, the destinations on a shortest path through it
            counts = {}
            for key, dests in groups.items():
                for port in MESH_PORTS:
                    if conn >> port & 1:
                        other = mesh.neighbour(router, port)
                        counts[key, port] = int((dist[other, dests] == dist[router, dests] - 1)
                                                .sum())
            wanted = sum(len(dests) for key, dests in groups.items()
                         if isinstance(key, tuple) or not conn >> key & 1)
            self.routers[router] = (conn, groups, counts, wanted)

    def bundle(self, router, flags):
        """Bundle of one router under a model, with the deroute that serves most destinations."""
        conn, groups, counts, wanted = self.routers[router]
        best = None
        for deroute in (PORT_NONE,) + MESH_PORTS:
            if deroute != PORT_NONE and not conn >> deroute & 1:
                continue
            served = 0
            turns = 0

            # Straight destinations take their own port, or the deroute when it is absent
            for port in MESH_PORTS:
                if port in groups and not conn >> port & 1 and deroute != PORT_NONE:
                    served += counts.get((port, deroute), 0)

            # Each quadrant takes its model's first dimension unless another serves more
            for (x_port, y_port), y_first in zip(QUADRANTS, flags):
                key = (x_port, y_port)
                order = (y_port, x_port) if y_first else (x_port, y_port)
                choice = None
                for port in order:
                    if conn >> port & 1:
                        count = counts.get((key, port), 0)
                        if choice is None or count > choice[0]:
                            choice = (count, port)
                if deroute != PORT_NONE and key in groups:
                    count = counts.get((key, deroute), 0)
                    if choice is None or count > choice[0]:
                        choice = (count, None)
                if choice is None:
                    continue
                served += choice[0]
                if choice[1] == x_port:
                    turns |= 1 << TURN[(x_port, y_port)]
                elif choice[1] == y_port:
                    turns |= 1 << TURN[(y_port, x_port)]
            if best is None or served > best[0]:
                best = (served, make_route(conn, turns, deroute))

            # Stop once every destination that needs a choice is served without a deroute
            if served == wanted:
                break
        return best[1]


def link_loads(problem, visited):
    """Routes of the pairs over each directed link, from the positions of a walk."""
    before = visited[:-1]
    after = visited[1:]
    moved = before != after
    keys = before[moved] * problem.mesh.tiles + after[moved]
    return np.bincount(keys, minlength=problem.mesh.tiles * problem.mesh.tiles)


def turn_model_partition(mesh, region, members, pairs, max_rounds):
    """Bundles of the turn model whose routes load the heaviest link least, or None.

    When no model routes every pair, the one with the fewest failures gets a short search
    that sets only its own turns. One search keeps the cost of a partition that ends on
    Up*/Down* or the tree low.
    """
    choice = TurnChoice(mesh, region, members)
    problem = Problem(mesh, region, pairs)
    best = None
    nearest = None
    seen = set()
    for flags in TURN_MODELS:
        routes = [make_route(0, 0)] * mesh.tiles
        for router in region:
            routes[router] = choice.bundle(router, flags)

        # Score each distinct bundle set once, since small regions leave models alike
        key = tuple(routes)
        if key in seen:
            continue
        seen.add(key)
        value, _, _, visited, _ = problem.score(routes)
        if value[0]:
            if nearest is None or value < nearest[0]:
                nearest = (value, routes, flags)
            continue
        heaviest = int(link_loads(problem, visited).max())
        if best is None or heaviest < best[0]:
            best = (heaviest, routes, flags)

    # Search from the nearest model only when none routes as built
    if best is None and nearest is not None and max_rounds:
        _, routes, flags = nearest
        problem.legal_turn = model_legal(flags)
        routes, remaining, _, _, _ = problem.solve(routes, max_rounds=min(max_rounds,
                                                                          TURN_ROUNDS))
        if not remaining:
            best = (0, routes, flags)
    if best is None:
        return None
    _, routes, flags = best
    return {tile: routes[tile] for tile in region}, "turn model " + model_name(flags)


def updown_partition(mesh, region, pairs, roots, seed, max_rounds):
    """Up*/Down* bundles from the first root whose search routes every pair."""
    last_failure = None
    for root in roots:
        level, parent = bfs_tree(mesh, region, root)
        legal = updown_legal(mesh, level)
        initial = domain_initial(mesh, region, level, parent, legal)
        routes = [make_route(0, 0)] * mesh.tiles
        for tile, route in initial.items():
            routes[tile] = route
        problem = Problem(mesh, region, pairs, legal)
        if not pairs:
            routes, value = routes, 0
        else:
            routes, value, failing, cyclic, status = problem.solve(routes, seed=seed,
                                                                   max_rounds=max_rounds)
        if value == 0:
            return {tile: routes[tile] for tile in region}, tree_bits(mesh, region, parent), root
        last_failure = (root, failing, cyclic, status, problem)
    root, failing, cyclic, status, problem = last_failure
    reasons = []
    for pair in failing[:4]:
        source, dest = problem.src[pair], problem.dst[pair]
        reasons.append("%s to %s %s" % (mesh.coord(int(source)), mesh.coord(int(dest)),
                                        FAIL_TEXT[int(status[pair])]))
    if cyclic:
        reasons.append("dependency cycle through %d routers" % len(cyclic))
    raise Unroutable("%d pairs fail, e.g. %s" % (len(failing), "; ".join(reasons)))


# Tree routing

def tree_children(mesh, region, parent):
    """Children of every router on the tree, in port order N, E, S, W."""
    children = {tile: [] for tile in region}
    for tile in region:
        for port in (PORT_N, PORT_E, PORT_S, PORT_W):
            other = mesh.neighbour(tile, port)
            if other is not None and other in region and parent.get(other) == tile \
                    and mesh.link_alive(tile, port):
                children[tile].append((port, other))
    return children


def tree_partition(mesh, region, root=None):
    """Tree-routing registers of one partition on its BFS spanning tree.

    Returns the TREE_CTRL, TREE_RANGE_NE and TREE_RANGE_SW words per router, the
    router numbers, the spanning-tree bits and the root.
    """
    region = set(region)
    if root is None:
        root = root_order(mesh, region)[0]
    _, parent = bfs_tree(mesh, region, root)
    if len(parent) != len(region):
        raise Disconnected("partition is not connected")
    children = tree_children(mesh, region, parent)

    # Number in preorder, so every subtree holds one contiguous range
    numbers = {}
    last = {}
    stack = [(root, False)]
    while stack:
        tile, done = stack.pop()
        if done:
            below = [last[child] for _, child in children[tile]]
            last[tile] = max(below) if below else numbers[tile]
            continue
        numbers[tile] = len(numbers)
        stack.append((tile, True))
        for _, child in reversed(children[tile]):
            stack.append((child, False))

    # Parent port and the range behind each child port
    registers = {}
    for tile in region:
        ranges = {port: EMPTY_RANGE for port in MESH_PORTS}
        for port, child in children[tile]:
            ranges[port] = (numbers[child], last[child])
        up = PORT_NONE
        for port in MESH_PORTS:
            if parent[tile] is not None and mesh.neighbour(tile, port) == parent[tile]:
                up = port
        registers[tile] = (pack_tree_ctrl(up, numbers[tile]),
                           pack_ranges(ranges[PORT_N], ranges[PORT_E]),
                           pack_ranges(ranges[PORT_S], ranges[PORT_W]))
    return registers, numbers, tree_bits(mesh, region, parent), root


def tree_routes(mesh, region):
    """Domain bundles under tree routing: connectivity only, no turns or deroute."""
    routes = {}
    for tile in region:
        conn = 0
        for port in MESH_PORTS:
            other = mesh.neighbour(tile, port)
            if other is not None and other in region and mesh.link_alive(tile, port):
                conn |= 1 << port
        routes[tile] = make_route(conn, 0)
    return routes


# Memory network

def memory_pairs(mesh, live_tiles, controllers):
    pairs = []
    for tile in live_tiles:
        for host in controllers:
            pairs.append((tile, host, 1, 0))
            pairs.append((host, tile, 0, 1))
    return pairs


def set_turn(route, first, second, on):
    conn, turns, deroute = split_route(route)
    bit = TURN[(first, second)]
    turns = turns | (1 << bit) if on else turns & ~(1 << bit)
    return make_route(conn, turns, deroute)


def prefer(route, want, other):
    """Make the quadrant of want and other leave through want."""
    if want in (PORT_E, PORT_W):
        return set_turn(route, want, other, True)
    route = set_turn(route, other, want, False)
    return set_turn(route, want, other, True)


def blocked_ports(mesh):
    """(router, port) pairs whose mesh neighbour exists but cannot be reached."""
    blocked = []
    for tile in range(mesh.tiles):
        if tile in mesh.dead_routers:
            continue
        for port in MESH_PORTS:
            if mesh.neighbour(tile, port) is not None and not mesh.link_alive(tile, port):
                blocked.append((tile, port))
    return blocked


def perpendicular(port):
    return (PORT_N, PORT_S) if port in (PORT_E, PORT_W) else (PORT_E, PORT_W)


def yx_route(mesh, tile):
    conn, _, deroute = split_route(xy_route(mesh, tile))
    turns = 0
    for first in (PORT_N, PORT_S):
        for second in (PORT_E, PORT_W):
            turns |= 1 << TURN[(first, second)]
    return make_route(conn, turns, deroute)


def bypass_routes(mesh, detours, base=xy_route):
    """A base routing with the chosen detour at each blocked port.

    A detour is None (leave the port alone), or a side with a flag that says whether
    the routers past the deroute are steered off the way back.
    """
    routes = [base(mesh, tile) if tile not in mesh.dead_routers else make_route(0, 0)
              for tile in range(mesh.tiles)]
    for (router, blocked), detour in detours:
        if detour is None:
            continue
        side, steer = detour

        # Diagonal quadrants of the blocked port leave through the other port
        for other in perpendicular(blocked):
            routes[router] = prefer(routes[router], other, blocked)
        conn, turns, _ = split_route(routes[router])
        routes[router] = make_route(conn, turns, side)
        if not steer:
            continue

        # Keep the detoured packets from turning back
        back = OPPOSITE[side]
        step = mesh.neighbour(router, side)
        routes[step] = prefer(routes[step], blocked, back)
        beyond = mesh.neighbour(step, blocked)
        if beyond is not None and beyond not in mesh.dead_routers and \
                not mesh.link_alive(beyond, back):
            routes[beyond] = prefer(routes[beyond], blocked, back)
    return routes


def ctrl_mask(mesh):
    """Controllers whose router works."""
    mask = 0
    for index, host in enumerate(mesh.controllers()):
        if host not in mesh.dead_routers:
            mask |= 1 << index
    return mask


def route_memory(mesh, fused=()):
    """Memory bundles: XY, with detours around the mesh's failed routers and links."""
    alive = [tile for tile in range(mesh.tiles) if tile not in mesh.dead_routers]
    live_tiles = [tile for tile in alive if tile not in fused]
    controllers = [host for host in mesh.controllers() if host not in mesh.dead_routers]
    problem = Problem(mesh, alive, memory_pairs(mesh, live_tiles, controllers))
    try:
        return route_bypass(mesh, problem)
    except Unroutable:
        # Fall back to the fixed detours round a dead router
        routes = ynk_bypass.search(mesh, problem)
        if routes is None:
            raise
        return routes


def route_memory_classes(mesh, fused=()):
    """M_REQ and M_RSP bundles: one shared bundle where it routes both classes, else one each.

    The fixed class bundles are checked against both classes' pairs before use, so a
    mesh that neither method routes raises Unroutable.
    """
    try:
        routes = route_memory(mesh, fused)
        return routes, list(routes)
    except Unroutable:
        pair = ynk_bypass.class_routes(mesh)
        if pair is None:
            raise

    # Score each class on its own bundle
    alive = [tile for tile in range(mesh.tiles) if tile not in mesh.dead_routers]
    live_tiles = [tile for tile in alive if tile not in fused]
    controllers = [host for host in mesh.controllers() if host not in mesh.dead_routers]
    pairs = memory_pairs(mesh, live_tiles, controllers)
    for group, routes in enumerate(pair):
        chosen = [item for item in pairs if item[3] == group]
        value, failing, cyclic, _, status = Problem(mesh, alive, chosen).score(routes)
        if value[0]:
            raise Unroutable("class bundles: %d pairs fail, %d routers in cycles"
                             % (len(failing), len(cyclic)))
    return pair


def route_bypass(mesh, problem):
    """XY or YX with detours at the blocked ports, for the pairs of a problem."""

    # Try each base with the detours found by coordinate descent
    blocked = blocked_ports(mesh)
    options = []
    for router, port in blocked:
        sides = [side for side in perpendicular(port) if mesh.link_alive(router, side)]
        options.append([None] + [(side, steer) for steer in (True, False) for side in sides])
    best = None
    for base in (xy_route, yx_route):
        # Coordinate descent over the detour of each blocked port
        choice = [None] * len(blocked)
        current = problem.score(bypass_routes(mesh, list(zip(blocked, choice)), base))[0]
        for _ in range(DESCENT_PASSES):
            changed = False
            for index, option_list in enumerate(options):
                for option in option_list:
                    trial_choice = list(choice)
                    trial_choice[index] = option
                    routes = bypass_routes(mesh, list(zip(blocked, trial_choice)), base)
                    value = problem.score(routes)[0]
                    if value < current:
                        current, choice, changed = value, trial_choice, True
            if not changed or current[0] == 0:
                break
        routes = bypass_routes(mesh, list(zip(blocked, choice)), base)
        if current[0] == 0:
            return routes
        if best is None or current < best[0]:
            best = (current, routes)
    value, failing, cyclic, visited, status = problem.score(best[1])
    reasons = []
    for pair in failing[:4]:
        reasons.append("%s to %s %s" % (mesh.coord(int(problem.src[pair])),
                                        mesh.coord(int(problem.dst[pair])),
                                        FAIL_TEXT[int(status[pair])]))
    if cyclic:
        reasons.append("dependency cycle through %d routers" % len(cyclic))
    raise Unroutable("%d pairs fail, e.g. %s" % (len(failing), "; ".join(reasons)))


# Whole configuration

def window(part_id, partitioned):
    if not partitioned:
        return 0, (1 << ADDR_WIDTH) - 1
    base = part_id << WINDOW_SHIFT
    return base, base + (1 << WINDOW_SHIFT) - 1


def place_partition(config, part_id, region, members, partitioned, xy_domain=False,
                    force_tree=False, max_roots=MAX_ROOTS, max_rounds=MAX_ROUNDS, tree_root=None):
    """Domain registers, window and member mask of one partition, written into config."""
    mesh = config.mesh
    registers = {}
    if xy_domain:
        routes = {tile: xy_route(mesh, tile) for tile in region}
        bits = {tile: default_tree(mesh, tile) for tile in region}
    else:
        try:
            if force_tree:
                raise Unroutable("tree routing chosen")
            routes, bits, root, name = route_partition(mesh, region, members, max_roots,
                                                       max_rounds=max_rounds)
            config.notes.append("partition %d %s, root %s" % (part_id, name, mesh.coord(root)))
        except Disconnected:
            raise
        except Unroutable:
            registers, numbers, bits, root = tree_partition(mesh, region, tree_root)
            routes = tree_routes(mesh, region)
            table = pack_numbers(numbers, mesh.tiles)
            config.notes.append("partition %d tree routing, root %s" % (part_id, mesh.coord(root)))
    mask = sum(1 << tile for tile in members)
    base, limit = window(part_id, partitioned)
    for tile in region:
        config.dom_route[tile] = routes[tile]
        config.tree[tile] = bits[tile]
        config.tree_ctrl[tile], config.tree_range_ne[tile], config.tree_range_sw[tile] = \
            registers.get(tile, (0, 0, 0))
        config.tree_num[tile] = list(table) if registers else [0] * len(config.tree_num[tile])
        config.member_mask[tile] = mask
        config.win_base[tile] = base
        config.win_limit[tile] = limit


def build(mesh, part_of=None, fused=(), xy_domain=False, tree=(), max_roots=MAX_ROOTS,
          max_rounds=MAX_ROUNDS, memory=None, tree_roots=None):
    """Every router's registers. part_of maps each tile to a partition ID.

    A partition uses LBDR when the search routes it and tree routing otherwise.
    tree lists partitions that take tree routing without trying LBDR, or is "all", and
    tree_roots maps a partition to the root of its tree instead of the most central router.
    """
    if part_of is None:
        part_of = [0] * mesh.tiles
    config = Config(mesh)
    config.fused = set(fused) - set(mesh.dead_routers)
    fused = set(fused) | set(mesh.dead_routers)
    if memory is None:
        memory = route_memory_classes(mesh, fused)
    config.mem_route, config.mrsp_route = (list(routes) for routes in memory)
    controllers = mesh.controllers()
    partitioned = len(set(part_of[tile] for tile in range(mesh.tiles)
                          if tile not in mesh.dead_routers)) > 1
    groups = {}
    for tile in range(mesh.tiles):
        config.part[tile] = part_of[tile]
        config.member[tile] = tile not in fused
        config.transit[tile] = tile in fused
        if tile not in mesh.dead_routers:
            groups.setdefault(part_of[tile], []).append(tile)
        config.ctrl_en[tile] = ctrl_mask(mesh)
    failures = []
    for part_id, region in sorted(groups.items()):
        members = [tile for tile in region if tile not in fused]
        try:
            place_partition(config, part_id, region, members, partitioned, xy_domain,
                            tree == "all" or part_id in tree, max_roots, max_rounds,
                            (tree_roots or {}).get(part_id))
        except Disconnected as error:
            failures.append("partition %d (%d routers): %s" % (part_id, len(region), error))
    if failures:
        raise Disconnected("; ".join(failures))
    for tile in mesh.dead_routers:
        config.dom_route[tile] = make_route(0, 0)
        config.tree[tile] = 0
        config.member_mask[tile] = 0
    return config
