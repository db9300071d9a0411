# Routing configuration model

import os
import re

REPO_ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFS_PATH = os.path.join(REPO_ROOT, "rtl", "include", "ynk_defs.vh")


def parse_defs(path=DEFS_PATH):
    """Return the `define macros of the shared include as integers or bit ranges."""
    values = {}
    pattern = re.compile(r"^\s*`define\s+(YNK_\w+)\s+(.*?)\s*(//.*)?$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line)
            if not match:
                continue
            name, text = match.group(1), match.group(2).strip()
            if "(" in name or "(" in text:
                continue
            value = parse_value(text)
            if value is not None:
                values[name] = value
    return values


def parse_value(text):
    """Decode 12, 3'd7, 20'h10000 or a 14:12 range."""
    text = text.replace("_", "")
    range_match = re.fullmatch(r"(\d+):(\d+)", text)
    if range_match:
        return (int(range_match.group(1)), int(range_match.group(2)))
    sized = re.fullmatch(r"(\d+)?'([bdh])([0-9a-fA-F]+)", text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2)]
        return int(sized.group(3), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


DEFS = parse_defs()


def field_lsb(name):
    value = DEFS[name]
    return value[1] if isinstance(value, tuple) else value


# Ports and directions
PORT_N = DEFS["YNK_PORT_N"]
PORT_E = DEFS["YNK_PORT_E"]
PORT_S = DEFS["YNK_PORT_S"]
PORT_W = DEFS["YNK_PORT_W"]
PORT_L = DEFS["YNK_PORT_L"]
PORT_M = DEFS["YNK_PORT_M"]
PORT_NONE = DEFS["YNK_PORT_NONE"]
MESH_PORTS = (PORT_N, PORT_E, PORT_S, PORT_W)
PORT_NAME = {PORT_N: "N", PORT_E: "E", PORT_S: "S", PORT_W: "W",
             PORT_L: "L", PORT_M: "M", PORT_NONE: "-"}
OPPOSITE = {PORT_N: PORT_S, PORT_S: PORT_N, PORT_E: PORT_W, PORT_W: PORT_E}
STEP = {PORT_N: (0, 1), PORT_E: (1, 0), PORT_S: (0, -1), PORT_W: (-1, 0)}

# Turn bits, Rxy: leaving through x, may turn to y at the next router
TURN = {(PORT_N, PORT_E): DEFS["YNK_TURN_NE"], (PORT_N, PORT_W): DEFS["YNK_TURN_NW"],
        (PORT_E, PORT_N): DEFS["YNK_TURN_EN"], (PORT_E, PORT_S): DEFS["YNK_TURN_ES"],
        (PORT_S, PORT_E): DEFS["YNK_TURN_SE"], (PORT_S, PORT_W): DEFS["YNK_TURN_SW"],
        (PORT_W, PORT_N): DEFS["YNK_TURN_WN"], (PORT_W, PORT_S): DEFS["YNK_TURN_WS"]}
XY_TURNS = (TURN[(PORT_E, PORT_N)], TURN[(PORT_E, PORT_S)],
            TURN[(PORT_W, PORT_N)], TURN[(PORT_W, PORT_S)])

# Route bundle fields
NR_C_LSB = field_lsb("YNK_NR_C")
NR_R_LSB = field_lsb("YNK_NR_R")
NR_DRT_LSB = field_lsb("YNK_NR_DRT")

# PART register fields; the include holds no macros for them
PART_ID_LSB = 0
PART_MEMBER_BIT = 4
PART_TREE_LSB = 5
PART_TRANSIT_BIT = 9

# Tree routing registers
TC_MODE_BIT = field_lsb("YNK_TC_MODE")
TC_PARENT_LSB = field_lsb("YNK_TC_PARENT")
TC_NUM_LSB = field_lsb("YNK_TC_NUM")
TR_LO_LSB = field_lsb("YNK_TR_LO")
TR_HI_LSB = field_lsb("YNK_TR_HI")
TRR_SECOND_LSB = field_lsb("YNK_TRR_SECOND")
TREE_NUM_REGS = DEFS["YNK_TREE_NUM_REGS"]
TN_PER_REG = DEFS["YNK_TN_PER_REG"]
TN_STRIDE = DEFS["YNK_TN_STRIDE"]
NUM_MASK = (1 << DEFS["YNK_TNUM_W"]) - 1
EMPTY_RANGE = (NUM_MASK, 0)

# Classes
CLS_C_REQ = DEFS["YNK_CLS_C_REQ"]
CLS_C_SNP = DEFS["YNK_CLS_C_SNP"]
CLS_C_RSP = DEFS["YNK_CLS_C_RSP"]
CLS_M_REQ = DEFS["YNK_CLS_M_REQ"]
CLS_M_RSP = DEFS["YNK_CLS_M_RSP"]
CLASS_NAME = {CLS_C_REQ: "C_REQ", CLS_C_SNP: "C_SNP", CLS_C_RSP: "C_RSP",
              CLS_M_REQ: "M_REQ", CLS_M_RSP: "M_RSP"}

# APB map
NODE_BASE = DEFS["YNK_NODE_BASE"]
NODE_STRIDE = DEFS["YNK_NODE_STRIDE"]
NODE_ALL = DEFS["YNK_NODE_ALL"]
RECONF_CMD = DEFS["YNK_G_RECONF_CMD"]
REG = {name[len("YNK_R_"):]: value for name, value in DEFS.items()
       if name.startswith("YNK_R_")}
ADDR_WIDTH = DEFS["YNK_ADDR_WIDTH"]

# Partition windows: partition p owns [p << WINDOW_SHIFT, (p + 1) << WINDOW_SHIFT)
WINDOW_SHIFT = ADDR_WIDTH - 4


class Mesh:
    """Mesh geometry with failed routers and links."""

    def __init__(self, size_x=None, size_y=None, dead_routers=(), dead_links=()):
        self.size_x = size_x or DEFS["YNK_MESH_X"]
        self.size_y = size_y or DEFS["YNK_MESH_Y"]
        self.tiles = self.size_x * self.size_y
        self.dead_routers = frozenset(dead_routers)
        self.dead_links = frozenset(frozenset(link) for link in dead_links)

        # Tabulate neighbours and live links, which the searches ask for most
        self.neighbours = [{port: self.find_neighbour(tile, port) for port in MESH_PORTS}
                           for tile in range(self.tiles)]
        self.live = [{port: self.find_link(tile, port) for port in MESH_PORTS}
                     for tile in range(self.tiles)]

    def coord(self, tile):
        return tile % self.size_x, tile // self.size_x

    def tile(self, x, y):
        return y * self.size_x + x

    def find_neighbour(self, tile, port):
        x, y = self.coord(tile)
        step_x, step_y = STEP[port]
        x, y = x + step_x, y + step_y
        if 0 <= x < self.size_x and 0 <= y < self.size_y:
            return self.tile(x, y)
        return None

    def find_link(self, tile, port):
        other = self.find_neighbour(tile, port)
        if other is None or tile in self.dead_routers or other in self.dead_routers:
            return False
        return frozenset((tile, other)) not in self.dead_links

    def neighbour(self, tile, port):
        """Tile through a mesh port, or None past the edge."""
        return self.neighbours[tile][port]

    def link_alive(self, tile, port):
        return self.live[tile][port]

    def controllers(self):
        """Controller k → hosting tile, at the contract's positions."""
        half = self.size_y // 2
        result = []
        for k in range(self.size_y):
            if k < half:
                result.append(self.tile(0, 2 * k + 1))
            else:
                result.append(self.tile(self.size_x - 1, 2 * (k - half) + 1))
        return result

    def all_links(self):
        """Every mesh link once, as (tile, tile) with the lower tile first."""
        links = []
        for tile in range(self.tiles):
            for port in (PORT_E, PORT_N):
                other = self.neighbour(tile, port)
                if other is not None:
                    links.append((tile, other))
        return links


def make_route(conn, turns, deroute=PORT_NONE):
    """Pack a route bundle from a direction mask, a turn mask and a deroute port."""
    return (conn << NR_C_LSB) | (turns << NR_R_LSB) | (deroute << NR_DRT_LSB)


def split_route(route):
    conn = (route >> NR_C_LSB) & 0xF
    turns = (route >> NR_R_LSB) & 0xFF
    deroute = (route >> NR_DRT_LSB) & 0x7
    return conn, turns, deroute


class Config:
    """Register contents of every router node for both networks."""

    def __init__(self, mesh):
        self.mesh = mesh
        tiles = mesh.tiles
        self.mem_route = [0] * tiles
        self.mrsp_route = [0] * tiles
        self.dom_route = [0] * tiles
        self.part = [0] * tiles
        self.member = [True] * tiles
        self.transit = [False] * tiles
        self.tree = [0] * tiles
        self.ctrl_en = [(1 << len(mesh.controllers())) - 1] * tiles
        self.win_base = [0] * tiles
        self.win_limit = [(1 << ADDR_WIDTH) - 1] * tiles
        self.member_mask = [0] * tiles
        self.tree_ctrl = [0] * tiles
        self.tree_range_ne = [0] * tiles
        self.tree_range_sw = [0] * tiles
        self.tree_num = [[0] * TREE_NUM_REGS for _ in range(tiles)]
        self.fused = set()
        self.notes = []

    def part_reg(self, tile):
        return ((self.part[tile] << PART_ID_LSB) |
                (int(self.member[tile]) << PART_MEMBER_BIT) |
                (self.tree[tile] << PART_TREE_LSB) |
                (int(self.transit[tile]) << PART_TRANSIT_BIT))

    def set_part_reg(self, tile, value):
        self.part[tile] = (value >> PART_ID_LSB) & 0xF
        self.member[tile] = bool((value >> PART_MEMBER_BIT) & 1)
        self.tree[tile] = (value >> PART_TREE_LSB) & 0xF
        self.transit[tile] = bool((value >> PART_TRANSIT_BIT) & 1)

    def tree_mode(self, tile):
        return bool((self.tree_ctrl[tile] >> TC_MODE_BIT) & 1)

    def partitions(self):
        """Partition ID → routers carrying it, dead routers left out."""
        groups = {}
        for tile in range(self.mesh.tiles):
            if tile not in self.mesh.dead_routers:
                groups.setdefault(self.part[tile], []).append(tile)
        return groups

    def members(self, part_id):
        return [tile for tile in range(self.mesh.tiles)
                if self.part[tile] == part_id and self.member[tile]
                and tile not in self.mesh.dead_routers]


def xy_route(mesh, tile):
    """XY bundle with the connectivity of live links."""
    conn = 0
    for port in MESH_PORTS:
        if mesh.link_alive(tile, port):
            conn |= 1 << port
    turns = 0
    for bit in XY_TURNS:
        turns |= 1 << bit
    return make_route(conn, turns)


def default_tree(mesh, tile):
    """Row 0 plus every column, as at reset."""
    x, y = mesh.coord(tile)
    tree = 0
    if y > 0:
        tree |= 1 << PORT_S
    if y < mesh.size_y - 1:
        tree |= 1 << PORT_N
    if y == 0 and x > 0:
        tree |= 1 << PORT_W
    if y == 0 and x < mesh.size_x - 1:
        tree |= 1 << PORT_E
    return tree


def reset_config(mesh, fused=()):
    """Register contents after reset, before any write."""
    config = Config(mesh)
    config.fused = set(fused)
    plain = Mesh(mesh.size_x, mesh.size_y)
    for tile in range(mesh.tiles):
        config.mem_route[tile] = xy_route(plain, tile)
        config.mrsp_route[tile] = xy_route(plain, tile)
        config.dom_route[tile] = xy_route(plain, tile)
        config.tree[tile] = default_tree(plain, tile)
        config.member[tile] = tile not in fused
        config.transit[tile] = tile in fused
    mask = sum(1 << tile for tile in range(mesh.tiles) if tile not in fused)
    config.member_mask = [mask] * mesh.tiles
    return config


def pack_range(low, high):
    return (low << TR_LO_LSB) | (high << TR_HI_LSB)


def pack_ranges(first, second):
    """One TREE_RANGE word from the (low, high) ranges of its two ports."""
    return pack_range(*first) | (pack_range(*second) << TRR_SECOND_LSB)


def pack_tree_ctrl(parent, number):
    return (1 << TC_MODE_BIT) | (parent << TC_PARENT_LSB) | (number << TC_NUM_LSB)


def pack_numbers(numbers, tiles):
    """TREE_NUM words from a tile → number map; absent tiles stay 0."""
    words = [0] * TREE_NUM_REGS
    for tile in range(tiles):
        if tile in numbers:
            index, lane = divmod(tile, TN_PER_REG)
            words[index] |= (numbers[tile] & NUM_MASK) << (TN_STRIDE * lane)
    return words
