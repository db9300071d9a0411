#!/usr/bin/env python3
# Channel dependency and connectivity check of a routing configuration

import argparse
import functools
import sys

import networkx as nx

from ynk_config import (CLASS_NAME, CLS_C_REQ, CLS_C_RSP, CLS_C_SNP, CLS_M_REQ, CLS_M_RSP,
                        NODE_ALL, NODE_BASE, NODE_STRIDE, RECONF_CMD, REG, Mesh, reset_config)

# Port codes as the contract numbers them, kept apart from the configurator's tables
N, E, S, W, L, M, NONE = 0, 1, 2, 3, 4, 5, 7
MESH = (N, E, S, W)
REVERSE = {N: S, E: W, S: N, W: E}
NAME = {N: "N", E: "E", S: "S", W: "W", L: "L", M: "M", NONE: "none"}

# Route bundle: C[3:0], R[11:4] in order NE,NW,EN,ES,SE,SW,WN,WS, DRT[14:12]
R_NE, R_NW, R_EN, R_ES, R_SE, R_SW, R_WN, R_WS = range(4, 12)


@functools.lru_cache(maxsize=1 << 16)
def lbdr(cur_x, cur_y, dst_x, dst_y, dst_m, bundle):
    """Output port at (cur_x, cur_y) for a destination, written from the contract text."""
    def bit(index):
        return (bundle >> index) & 1 == 1

    north, south = dst_y > cur_y, dst_y < cur_y
    east, west = dst_x > cur_x, dst_x < cur_x
    if not (north or south or east or west):
        return M if dst_m else L
    go_n = bit(N) and ((north and not east and not west) or (north and east and bit(R_NE)) or
                       (north and west and bit(R_NW)))
    go_e = bit(E) and ((east and not north and not south) or (east and north and bit(R_EN)) or
                       (east and south and bit(R_ES)))
    go_s = bit(S) and ((south and not east and not west) or (south and east and bit(R_SE)) or
                       (south and west and bit(R_SW)))
    go_w = bit(W) and ((west and not north and not south) or (west and north and bit(R_WN)) or
                       (west and south and bit(R_WS)))
    if go_e:
        return E
    if go_w:
        return W
    if go_n:
        return N
    if go_s:
        return S
    deroute = (bundle >> 12) & 7
    if deroute < 4 and bit(deroute):
        return deroute
    return NONE


# Tree routing registers as the register table gives them
TREE_CTRL_MODE = 0
TREE_CTRL_PARENT = 1
TREE_CTRL_NUM = 4
RANGE_SECOND = 16
TREE_NUM_FIRST = 24
TREE_NUM_COUNT = 16


def tree_fields(ctrl, range_ne, range_sw):
    """Mode, parent port, own number and the (low, high) range of each mesh port."""
    ranges = {}
    for first, second, word in ((N, E, range_ne), (S, W, range_sw)):
        for port, shift in ((first, 0), (second, RANGE_SECOND)):
            ranges[port] = ((word >> shift) & 63, (word >> (shift + 6)) & 63)
    return ctrl & 1, (ctrl >> TREE_CTRL_PARENT) & 7, (ctrl >> TREE_CTRL_NUM) & 63, ranges


def tree_port(fields, number):
    """Output port at a tree-routed router for a destination number.

    L when the number is the router's own, the one mesh port whose range holds it,
    the parent otherwise, and NONE at the root. Two ranges that both hold it raise
    CheckError, because the choice between them is not defined.
    """
    _, parent, own, ranges = fields
    if number == own:
        return L
    holding = [port for port in MESH if ranges[port][0] <= number <= ranges[port][1]]
    if len(holding) > 1:
        raise CheckError("number %d lies in the ranges of %s" % (
            number, " and ".join(NAME[port] for port in holding)))
    if holding:
        return holding[0]
    return parent if parent in MESH else NONE


class CheckError(Exception):
    pass


def acyclic(edges):
    """True when the dependencies (channel, channel) admit a topological order."""
    successors = {}
    indegree = {}
    for first, second in edges:
        successors.setdefault(first, []).append(second)
        indegree[second] = indegree.get(second, 0) + 1
        indegree.setdefault(first, 0)
    ready = [channel for channel, count in indegree.items() if count == 0]
    done = 0
    while ready:
        channel = ready.pop()
        done += 1
        for other in successors.get(channel, ()):
            indegree[other] -= 1
            if indegree[other] == 0:
                ready.append(other)
    return done == len(indegree)


def load_apb(path, mesh_x=None, mesh_y=None):
    """Apply an APB write sequence to the reset state; return the state and declared faults."""
    dead_routers = set()
    dead_links = set()
    fused = set()
    writes = []
    reconf = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            if text.startswith("#"):
                words = text[1:].split()
                if words[:1] == ["mesh"] and len(words) == 3 and mesh_x is None:
                    mesh_x, mesh_y = int(words[1]), int(words[2])
                elif words[:1] == ["fused"] and len(words) == 2:
                    fused.add(int(words[1]))
                elif words[:2] == ["fault", "router"]:
                    dead_routers.add(int(words[2]))
                elif words[:2] == ["fault", "link"]:
                    dead_links.add((int(words[2]), int(words[3])))
                continue
            words = text.split()
            if len(words) != 3 or words[0] != "W":
                raise CheckError("%s:%d: cannot parse '%s'" % (path, number, text))
            address, data = int(words[1], 16), int(words[2], 16)
            if reconf:
                raise CheckError("%s:%d: write after RECONF_CMD" % (path, number))
            if address == RECONF_CMD:
                reconf = data & 1 == 1
                continue
            writes.append((number, address, data))
    if not reconf:
        raise CheckError("%s: the sequence does not end with a RECONF_CMD write" % path)

    mesh = Mesh(mesh_x, mesh_y, dead_routers, dead_links)
    config = reset_config(mesh, fused)
    index = {value: name for name, value in REG.items()}
    for number, address, data in writes:
        offset = address - NODE_BASE
        if offset < 0 or offset % 4:
            raise CheckError("%s:%d: address %05x is not a node register" % (path, number, address))
        node, reg = offset // NODE_STRIDE, (offset % NODE_STRIDE) // 4
        nodes = range(mesh.tiles) if node == NODE_ALL else [node]
        if node >= mesh.tiles and node != NODE_ALL:
            continue
        name = index.get(reg)
        if TREE_NUM_FIRST <= reg < TREE_NUM_FIRST + TREE_NUM_COUNT:
            for tile in nodes:
                config.tree_num[tile][reg - TREE_NUM_FIRST] = data & 0x3F3F3F3F
            continue
        if name is None:
            raise CheckError("%s:%d: register index %d is not mapped" % (path, number, reg))
        for tile in nodes:
            apply_write(config, tile, name, data)
    return mesh, config


def apply_write(config, tile, name, data):
    if name == "MEM_ROUTE":
        config.mem_route[tile] = data & 0x7FFF
    elif name == "MRSP_ROUTE":
        config.mrsp_route[tile] = data & 0x7FFF
    elif name == "DOM_ROUTE":
        config.dom_route[tile] = data & 0x7FFF
    elif name == "PART":
        config.set_part_reg(tile, data)
    elif name == "CTRL_EN":
        config.ctrl_en[tile] = data
    elif name == "MEMBER_LO":
        config.member_mask[tile] = (config.member_mask[tile] & ~0xFFFFFFFF) | data
    elif name == "MEMBER_HI":
        config.member_mask[tile] = (config.member_mask[tile] & 0xFFFFFFFF) | (data << 32)
    elif name == "WIN_BASE_LO":
        config.win_base[tile] = (config.win_base[tile] & ~0xFFFFFFFF) | data
    elif name == "WIN_BASE_HI":
        config.win_base[tile] = (config.win_base[tile] & 0xFFFFFFFF) | (data << 32)
    elif name == "WIN_LIMIT_LO":
        config.win_limit[tile] = (config.win_limit[tile] & ~0xFFFFFFFF) | data
    elif name == "WIN_LIMIT_HI":
        config.win_limit[tile] = (config.win_limit[tile] & 0xFFFFFFFF) | (data << 32)
    elif name == "TREE_CTRL":
        config.tree_ctrl[tile] = data & 0x3FF
    elif name == "TREE_RANGE_NE":
        config.tree_range_ne[tile] = data & 0x0FFF0FFF
    elif name == "TREE_RANGE_SW":
        config.tree_range_sw[tile] = data & 0x0FFF0FFF


class Checker:
    """Walks every route of a configuration and builds its dependency graphs."""

    def __init__(self, mesh, config):
        self.mesh = mesh
        self.config = config
        self.errors = []
        self.counts = {cls: [0, 0] for cls in CLASS_NAME}
        self.fields = {}
        self.tree_ports = {}

        # Channels and dependencies in order of first use, so a graph built from them
        # lists nodes and successors as adding them one route at a time would
        self.channels = {cls: {} for cls in CLASS_NAME}
        self.dependencies = {cls: {} for cls in CLASS_NAME}

        # Tabulate coordinates and the router behind each mesh port
        self.coords = [mesh.coord(tile) for tile in range(mesh.tiles)]
        self.links = [[self.find_step(tile, port) for port in MESH] for tile in range(mesh.tiles)]

    def graph(self, cls):
        """Dependency graph of one class."""
        graph = nx.DiGraph()
        graph.add_nodes_from(self.channels[cls])
        graph.add_edges_from(self.dependencies[cls])
        return graph

    @property
    def graphs(self):
        return {cls: self.graph(cls) for cls in CLASS_NAME}

    def alive(self, tile):
        return tile not in self.mesh.dead_routers

    def find_step(self, tile, port):
        x, y = self.mesh.coord(tile)
        x += {E: 1, W: -1}.get(port, 0)
        y += {N: 1, S: -1}.get(port, 0)
        if not (0 <= x < self.mesh.size_x and 0 <= y < self.mesh.size_y):
            return None
        other = self.mesh.tile(x, y)
        if not self.alive(other) or frozenset((tile, other)) in self.mesh.dead_links:
            return None
        return other

    def step(self, tile, port):
        """Next router through a mesh port, or None if there is no working link."""
        return self.links[tile][port]

    def number_of(self, source, dest):
        """Destination number the source NI stamps into the head."""
        return (self.config.tree_num[source][dest // 4] >> (8 * (dest % 4))) & 63

    def route(self, bundles, source, dest, dst_m, part=None):
        """Hops of one packet as (router, output port); raises CheckError on a drop.

        Domain routes (part given) follow tree routing at every router whose TREE_CTRL
        mode bit is set, and LBDR elsewhere.
        """
        mesh = self.mesh
        config = self.config
        coords = self.coords
        links = self.links
        dst_x, dst_y = coords[dest]
        number = self.number_of(source, dest) if part is not None else 0
        here = source
        in_port = None
        hops = []
        for _ in range(4 * mesh.tiles):
            x, y = coords[here]
            if part is not None and config.tree_ctrl[here] & 1:
                port = self.tree_ports.get((here, number))
                if port is None:
                    if here not in self.fields:
                        self.fields[here] = tree_fields(config.tree_ctrl[here],
                                                        config.tree_range_ne[here],
                                                        config.tree_range_sw[here])
                    port = tree_port(self.fields[here], number)
                    self.tree_ports[(here, number)] = port
                if port == NONE:
                    raise CheckError("number %d in no range at the root %s"
                                     % (number, mesh.coord(here)))
                if port == L and here != dest:
                    raise CheckError("number %d ejects at %s, dropped as DEST_DROP"
                                     % (number, mesh.coord(here)))
            else:
                port = lbdr(x, y, dst_x, dst_y, dst_m, bundles[here])
            if port == NONE:
                raise CheckError("no permitted port at %s" % (mesh.coord(here),))
            if port == in_port:
                raise CheckError("U-turn at %s" % (mesh.coord(here),))
            if port in (L, M):
                if here != dest or (port == M) != bool(dst_m):
                    raise CheckError("ejected at %s" % (mesh.coord(here),))
                return hops
            if not (bundles[here] >> port) & 1:
                raise CheckError("port %s at %s has its connectivity bit clear"
                                 % (NAME[port], mesh.coord(here)))
            nxt = links[here][port]
            if nxt is None:
                raise CheckError("port %s at %s leads to no working router"
                                 % (NAME[port], mesh.coord(here)))
            if part is not None and config.part[nxt] != part:
                raise CheckError("leaves partition %d into %s" % (part, mesh.coord(nxt)))
            hops.append((here, port))
            in_port = REVERSE[port]
            here = nxt
        raise CheckError("loops")

    def add_path(self, cls, hops):
        self.channels[cls].update(dict.fromkeys(hops))
        self.dependencies[cls].update(dict.fromkeys(zip(hops, hops[1:])))

    def unicast(self, classes, bundles, source, dest, dst_m, part=None):
        """Walk one route and add it to the graph of every class that takes it."""
        if isinstance(classes, int):
            classes = (classes,)
        for cls in classes:
            self.counts[cls][0] += 1
        try:
            hops = self.route(bundles, source, dest, dst_m, part)
        except CheckError as error:
            for cls in classes:
                self.counts[cls][1] += 1
                self.errors.append("%s %s to %s%s: %s" % (
                    CLASS_NAME[cls], self.mesh.coord(source), self.mesh.coord(dest),
                    " (M)" if dst_m else "", error))
            return
        for cls in classes:
            self.add_path(cls, hops)

    def check_domain(self):
        for part, region in sorted(self.config.partitions().items()):
            self.check_partition(part, region)
        self.check_windows()

    def check_partition(self, part, region):
        config = self.config
        members = config.members(part)
        mask = sum(1 << tile for tile in members)
        for tile in members:
            if config.member_mask[tile] != mask:
                self.errors.append("partition %d: member mask at %s is %016x, expected %016x"
                                   % (part, self.mesh.coord(tile), config.member_mask[tile],
                                      mask))
        for source in members:
            for dest in members:
                if source != dest:
                    # C_REQ and C_RSP follow the same route function and bits
                    self.unicast((CLS_C_REQ, CLS_C_RSP), config.dom_route, source, dest, 0, part)
            self.broadcast(part, region, source)

    def broadcast(self, part, region, source):
        """Replicate a snoop along the tree bits and confirm every member gets one copy."""
        config = self.config
        mesh = self.mesh
        self.counts[CLS_C_SNP][0] += 1
        received = {}
        # Each entry is (router, input port, input channel)
        pending = [(source, None, None)]
        failure = None
        while pending and failure is None:
            here, in_port, in_channel = pending.pop()
            if here in received:
                failure = "reaches %s twice" % (mesh.coord(here),)
                break
            received[here] = True
            for port in MESH:
                if not (config.tree[here] >> port) & 1 or port == in_port:
                    continue
                nxt = self.step(here, port)
                if nxt is None:
                    failure = "tree bit %s at %s leads to no working router" % (
                        NAME[port], mesh.coord(here))
                    break
                if config.part[nxt] != part:
                    failure = "tree leaves partition %d into %s" % (part, mesh.coord(nxt))
                    break
                if not (config.tree[nxt] >> REVERSE[port]) & 1:
                    failure = "tree edge %s-%s is one-sided" % (mesh.coord(here), mesh.coord(nxt))
                    break
                channel = (here, port)
                self.channels[CLS_C_SNP].setdefault(channel)
                if in_channel is not None:
                    self.dependencies[CLS_C_SNP].setdefault((in_channel, channel))
                pending.append((nxt, REVERSE[port], channel))
        if failure is None:
            missing = [tile for tile in config.members(part) if tile not in received]
            if missing:
                failure = "misses %d members, e.g. %s" % (len(missing), mesh.coord(missing[0]))
        if failure is not None:
            self.counts[CLS_C_SNP][1] += 1
            self.errors.append("C_SNP from %s: %s" % (mesh.coord(source), failure))

    def check_fused(self):
        """Fused and transit-only routers forward traffic and take no part in coherence."""
        config = self.config
        mesh = self.mesh
        outside = 0
        for tile in range(mesh.tiles):
            if not self.alive(tile):
                continue
            if config.transit[tile] and config.member[tile]:
                self.errors.append("transit-only router %s has its member bit set" % (mesh.coord(tile),))
            if config.transit[tile] or tile in config.fused:
                outside |= 1 << tile
        for tile in sorted(config.fused):
            if not config.transit[tile]:
                self.errors.append("fused tile %s is not transit only" % (mesh.coord(tile),))
        for tile in range(mesh.tiles):
            if self.alive(tile) and config.member_mask[tile] & outside:
                self.errors.append("member mask at %s holds a fused or transit-only tile"
                                   % (mesh.coord(tile),))

    def check_windows(self):
        config = self.config
        windows = {}
        for tile in range(self.mesh.tiles):
            if not self.alive(tile):
                continue
            window = (config.win_base[tile], config.win_limit[tile])
            part = config.part[tile]
            if windows.setdefault(part, window) != window:
                self.errors.append("partition %d: window at %s differs" % (part, self.mesh.coord(tile)))
        ranges = sorted(windows.items(), key=lambda item: item[1])
        for (part_a, (base_a, limit_a)), (part_b, (base_b, _)) in zip(ranges, ranges[1:]):
            if base_b <= limit_a:
                self.errors.append("partitions %d and %d have overlapping windows" % (part_a, part_b))
        for part, (base, limit) in windows.items():
            if limit < base:
                self.errors.append("partition %d: empty window" % part)

    def check_memory(self):
        config = self.config
        hosts = self.mesh.controllers()
        for tile in range(self.mesh.tiles):
            if not self.alive(tile) or config.transit[tile]:
                continue
            for index, host in enumerate(hosts):
                if not (config.ctrl_en[tile] >> index) & 1:
                    continue
                if not self.alive(host):
                    self.errors.append("tile %s enables controller %d on a failed router"
                                       % (self.mesh.coord(tile), index))
                    continue
                self.unicast(CLS_M_REQ, config.mem_route, tile, host, 1)
                self.unicast(CLS_M_RSP, config.mrsp_route, host, tile, 0)

    def check_cycles(self):
        for cls in CLASS_NAME:
            # Search with networkx only when a topological sort leaves channels over
            if acyclic(self.dependencies[cls]):
                continue
            try:
                cycle = nx.find_cycle(self.graph(cls))
            except nx.NetworkXNoCycle:
                continue
            text = " -> ".join("%s%s" % (self.mesh.coord(tile), NAME[port]) for (tile, port), _ in cycle)
            self.errors.append("%s dependency cycle: %s" % (CLASS_NAME[cls], text))

    def run(self):
        self.check_fused()
        self.check_domain()
        self.check_memory()
        self.check_cycles()
        return not self.errors


def check(mesh, config, log=print):
    checker = Checker(mesh, config)
    checker.run()
    for cls, (total, failed) in sorted(checker.counts.items()):
        log("  %-5s %5d routes, %d failed, %d channels, %d dependencies" % (
            CLASS_NAME[cls], total, failed, len(checker.channels[cls]),
            len(checker.dependencies[cls])))
    return checker.errors


def uniform_load(mesh, config, rate):
    """Heaviest link of each partition when every member offers rate flits per cycle to
    uniformly random other members, as (partition, members, router, port, flits per cycle)."""
    checker = Checker(mesh, config)
    result = []
    for part in sorted(config.partitions()):
        members = config.members(part)
        if len(members) < 2:
            continue
        share = rate / (len(members) - 1)
        load = {}
        for source in members:
            for dest in members:
                if source == dest:
                    continue
                for hop in checker.route(config.dom_route, source, dest, 0, part):
                    load[hop] = load.get(hop, 0.0) + share
        (router, port), flits = max(load.items(), key=lambda item: item[1])
        result.append((part, len(members), router, port, flits))
    return result


# Injection channels of the L and M ports, beside the ejection channels L and M
L_IN, M_IN = 8, 9
NAME.update({L_IN: "L in", M_IN: "M in"})


def channel_loader(checker):
    """Return a load map and the functions that add flits to a channel and along a route."""
    load = {}

    def add(channel, flits):
        load[channel] = load.get(channel, 0.0) + flits

    def follow(bundles, source, inject, dest, dst_m, flits, part=None):
        add((source, inject), flits)
        for hop in checker.route(bundles, source, dest, dst_m, part):
            add(hop, flits)
        add((dest, M if dst_m else L), flits)

    return load, add, follow


def mix_load(mesh, config, rate, memory_share=0.0):
    """Flits per cycle on every channel, as {(router, port): flits}, when every member offers
    rate flits per cycle. A share of them are line requests spread evenly over the
    controllers that its CTRL_EN enables, and the rest are coherence messages to uniformly
    random other members of its partition. A line request is a read (1 request flit, 3
    response flits) or a write (3 and 1) with equal odds, so M_RSP carries as many flits as
    M_REQ. Ejection is counted on the L and M output ports and injection on L in and M in."""
    checker = Checker(mesh, config)
    hosts = mesh.controllers()
    load, add, follow = channel_loader(checker)

    for part in sorted(config.partitions()):
        members = config.members(part)
        for source in members:
            enabled = [index for index in range(len(hosts)) if (config.ctrl_en[source] >> index) & 1]
            if len(members) > 1:
                share = rate * (1.0 - memory_share) / (len(members) - 1)
                for dest in members:
                    if dest != source:
                        follow(config.dom_route, source, L_IN, dest, 0, share, part)
            for index in enabled:
                share = rate * memory_share / len(enabled)
                follow(config.mem_route, source, L_IN, hosts[index], 1, share)
                follow(config.mrsp_route, hosts[index], M_IN, source, 0, share)
    return load


def endpoint_load(mesh, config, rate, memory_share, snoop_share):
    """Flits per cycle on every channel, as {(router, port): flits}, when every tile and every
    controller offers rate flits per cycle, as the mesh testbench does. A tile sends a
    snoop_share of its flits as broadcasts on the spanning tree, a memory_share of the rest
    to uniformly random controllers on M_REQ, and the rest to uniformly random other tiles.
    A controller sends all of its flits to uniformly random tiles on M_RSP."""
    checker = Checker(mesh, config)
    hosts = mesh.controllers()
    tiles = range(mesh.tiles)
    load, add, follow = channel_loader(checker)

    # Replicate each snoop flit once on every tree channel away from its source
    def spread(source, flits):
        add((source, L_IN), flits)
        pending = [(source, None)]
        while pending:
            here, in_port = pending.pop()
            if here != source:
                add((here, L), flits)
            for port in MESH:
                if (config.tree[here] >> port) & 1 and port != in_port:
                    add((here, port), flits)
                    pending.append((checker.step(here, port), REVERSE[port]))

    unicast = rate * (1.0 - snoop_share)
    for source in tiles:
        part = config.part[source]
        spread(source, rate * snoop_share)
        for host in hosts:
            follow(config.mem_route, source, L_IN, host, 1, unicast * memory_share / len(hosts))
        for dest in tiles:
            if dest != source:
                follow(config.dom_route, source, L_IN, dest, 0,
                       unicast * (1.0 - memory_share) / (mesh.tiles - 1), part)
    for host in hosts:
        for dest in tiles:
            follow(config.mrsp_route, host, M_IN, dest, 0, rate / mesh.tiles)
    return load


def mesh_bench_peak(size_x, size_y):
    """Busiest channel of the mesh testbench's random load on the reset routes, as the
    plusargs that the testbench takes, in thousandths of a flit per cycle per flit offered."""
    mesh = Mesh(size_x, size_y)
    config = reset_config(mesh)
    load = endpoint_load(mesh, config, 1.0, 1.0 / 32, 1.0 / (8 * mesh.tiles))
    router, port, flits = heaviest(load)
    x, y = mesh.coord(router)
    return "+peak_link=%d +peak_at=(%d,%d)%s" % (round(1000 * flits), x, y,
                                                 NAME[port].replace(" ", "_"))


def heaviest(load):
    """Busiest channel of a load map, as (router, port, flits)."""
    (router, port), flits = max(load.items(), key=lambda item: (item[1], -item[0][0], -item[0][1]))
    return router, port, flits


def main():
    parser = argparse.ArgumentParser(description="Check the routing configuration of APB sequences.")
    parser.add_argument("files", nargs="*", help="APB write sequences (.apb)")
    parser.add_argument("--max-errors", type=int, default=20)
    parser.add_argument("--uniform", type=float, metavar="RATE",
                        help="also print the heaviest domain link of each partition under "
                             "uniform traffic of RATE flits per member per cycle")
    parser.add_argument("--memory", type=float, metavar="PERCENT",
                        help="with --uniform, also print the busiest channel of the mesh when "
                             "PERCENT of those flits are line requests to the controllers")
    parser.add_argument("--mesh-bench", metavar="XxY",
                        help="print the busiest channel of the mesh testbench's random load "
                             "on the reset routes of an XxY mesh, as its plusargs")
    args = parser.parse_args()
    if args.mesh_bench:
        size_x, size_y = (int(size) for size in args.mesh_bench.split("x"))
        print(mesh_bench_peak(size_x, size_y))
        return 0
    if not args.files:
        parser.error("no APB write sequences named")
    passed = failed = 0
    for path in args.files:
        print("checking %s" % path)
        try:
            mesh, config = load_apb(path)
            errors = check(mesh, config)
        except (CheckError, OSError, ValueError) as error:
            errors = [str(error)]
        for error in errors[:args.max_errors]:
            print("  error: %s" % error)
        if len(errors) > args.max_errors:
            print("  ... %d more errors" % (len(errors) - args.max_errors))
        if errors:
            print("FAIL %s" % path)
            failed += 1
        else:
            # Print the channel load of a uniform pattern, which needs routes that check clean
            if args.uniform:
                for part, count, router, port, flits in uniform_load(mesh, config, args.uniform):
                    print("  partition %d: %d members at %.3f, heaviest link %s %s carries %.2f "
                          "flits per cycle" % (part, count, args.uniform, mesh.coord(router),
                                               NAME[port], flits))
                if args.memory is not None:
                    router, port, flits = heaviest(mix_load(mesh, config, args.uniform,
                                                            args.memory / 100.0))
                    print("  with %g%% line requests the busiest channel %s %s carries %.2f "
                          "flits per cycle" % (args.memory, mesh.coord(router), NAME[port], flits))
            print("PASS %s" % path)
            passed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
