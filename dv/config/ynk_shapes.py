# Named and random partitionings of the mesh

import random

from ynk_config import MESH_PORTS, Mesh


def by_rule(mesh, rule):
    return [rule(*mesh.coord(tile)) for tile in range(mesh.tiles)]


def single(mesh):
    return [0] * mesh.tiles


def top_right(mesh):
    half_x, half_y = mesh.size_x // 2, mesh.size_y // 2
    return by_rule(mesh, lambda x, y: int(x >= half_x and y >= half_y))


def row_halves(mesh):
    """The lower and the upper half of the rows."""
    half_y = mesh.size_y // 2
    return by_rule(mesh, lambda x, y: int(y >= half_y))


def quadrants(mesh):
    half_x, half_y = mesh.size_x // 2, mesh.size_y // 2
    return by_rule(mesh, lambda x, y: 2 * int(y >= half_y) + int(x >= half_x))


def blocks(mesh):
    """Partitions of 2x2 tiles, numbered row by row."""
    per_row = mesh.size_x // 2
    return by_rule(mesh, lambda x, y: (y // 2) * per_row + x // 2)


def l_shape(mesh):
    """Columns 0-1 and rows 0-1, and the rest."""
    return by_rule(mesh, lambda x, y: int(x < 2 or y < 2))


def u_shape(mesh):
    """Columns 0-1 and 6-7 joined by rows 0-1, and the 4x6 block they enclose."""
    return by_rule(mesh, lambda x, y: int(x < 2 or x >= mesh.size_x - 2 or y < 2))


def t_shape(mesh):
    """Rows 6-7 with columns 3-4 below them; the two blocks either side of the stem."""
    def rule(x, y):
        if y >= mesh.size_y - 2 or x in (3, 4):
            return 1
        return 0 if x < 3 else 2
    return by_rule(mesh, rule)


def snake(mesh):
    """Even rows joined alternately at the east and west ends, and the row pieces between."""
    def rule(x, y):
        if y % 2 == 0:
            return 0
        if (y % 4 == 1 and x == mesh.size_x - 1) or (y % 4 == 3 and x == 0):
            return 0
        return 1 + y // 2
    return by_rule(mesh, rule)


PATH13 = [(1, 0), (0, 0), (0, 1), (0, 2), (1, 2), (2, 0), (3, 0), (3, 1), (3, 2), (3, 3),
          (3, 4), (2, 4), (1, 4)]


def path13(mesh):
    """A 13-tile path from (1,0) with a west and an east arm, and the rest."""
    return by_rule(mesh, lambda x, y: int((x, y) in PATH13))


def path13_split(mesh):
    """The 13-tile path, the right half, and the 19 tiles of the left half round the path."""
    def rule(x, y):
        if (x, y) in PATH13:
            return 0
        return 1 if x >= mesh.size_x // 2 else 2
    return by_rule(mesh, rule)


NAMED = {
    "single": single,
    "top_right": top_right,
    "row_halves": row_halves,
    "quadrants": quadrants,
    "blocks": blocks,
    "l_shape": l_shape,
    "u_shape": u_shape,
    "t_shape": t_shape,
    "snake": snake,
    "path13": path13,
    "path13_split": path13_split,
}


def random_partitioning(mesh, rng, max_parts=16):
    """Grow 2 to max_parts regions from random seeds until every tile belongs to one."""
    count = rng.randint(2, max_parts)
    seeds = rng.sample(range(mesh.tiles), count)
    part_of = [-1] * mesh.tiles
    frontier = []
    for part, seed in enumerate(seeds):
        part_of[seed] = part
        frontier.append(seed)
    while frontier:
        tile = frontier.pop(rng.randrange(len(frontier)))
        choices = [mesh.neighbour(tile, port) for port in MESH_PORTS]
        choices = [other for other in choices if other is not None and part_of[other] < 0]
        if not choices:
            continue
        other = rng.choice(choices)
        part_of[other] = part_of[tile]
        frontier.append(other)
        frontier.append(tile)
    return part_of


def random_partitionings(count, seed=2026, mesh=None):
    mesh = mesh or Mesh()
    rng = random.Random(seed)
    return [random_partitioning(mesh, rng) for _ in range(count)]
