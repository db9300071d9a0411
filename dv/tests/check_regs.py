#!/usr/bin/env python3
"""Register header check"""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFS = ROOT / "rtl" / "include" / "ynk_defs.vh"
HEADER = ROOT / "sw" / "ynk_regs.h"
DEFAULT_WORK = ROOT / "build" / "check_regs"

# Verilog groups that software must see
REQUIRED_PREFIXES = (
    "YNK_G_", "YNK_R_", "YNK_X_", "YNK_EVT_", "YNK_ED_", "YNK_NR_", "YNK_NODE_",
    "YNK_REG_", "YNK_TURN_", "YNK_PORT_", "YNK_DIR_", "YNK_CLS_",
)
REQUIRED_NAMES = (
    "YNK_MESH_X", "YNK_MESH_Y", "YNK_NUM_VC", "YNK_APB_ADDR_W", "YNK_INIT_CYCLES",
    "YNK_LOG_DEPTH",
)
# Register fields that hold a slice of a wider Verilog bus: field -> (define, bit offset)
SLICE_FIELDS = {
    "YNK_R_LINK_CFG_ERR_THRESH": ("YNK_LC_ERR_THRESH", 0),
    "YNK_R_LINK_CFG_LEAK_PERIOD": ("YNK_LC_LEAK_PERIOD", 0),
    "YNK_R_LINK_CFG_HB_TIMEOUT": ("YNK_LC_HB_TIMEOUT", 0),
    "YNK_R_LINK_CFG_ACK_TIMEOUT": ("YNK_LC_ACK_TIMEOUT", 0),
    "YNK_R_ARB_CFG_AGE_LIMIT": ("YNK_LC_AGE_LIMIT", 32),
    "YNK_R_ARB_CFG_STARVE_LIMIT": ("YNK_LC_STARVE_LIMIT", 32),
}
# Register fields whose width is a Verilog width: field -> expression over defines
WIDTH_FIELDS = {
    "YNK_EVENT_CODE": "YNK_EVT_CODE_W",
    "YNK_EVENT_DATA": "YNK_EVT_DATA_W",
    "YNK_G_LOG_DATA_CODE": "YNK_EVT_CODE_W",
    "YNK_G_LOG_DATA_DATA": "YNK_EVT_DATA_W",
    "YNK_G_LOG_INFO_NODE": "YNK_NODE_W",
    "YNK_R_PART_ID": "width:YNK_RX_PART",
    "YNK_R_PART_MEMBER": "width:YNK_RX_MEMBER",
    "YNK_R_PART_TREE": "width:YNK_RX_TREE",
    "YNK_R_STATUS_IDLE": "YNK_NUM_VC",
    "YNK_X_STATUS_IDLE": "YNK_NUM_VC",
    "YNK_R_STATUS_EPOCH": "width:YNK_HM_EPOCH",
    "YNK_G_STATUS_EPOCH": "width:YNK_HM_EPOCH",
    "YNK_R_STATUS_LINK_FAILED": "YNK_NUM_MESH_PORTS",
    "YNK_R_TIMEOUTS_ENTRY": "16",
    "YNK_X_QUOTA_LIMIT": "bits:YNK_XNI_ENTRIES",
    "YNK_X_QUOTA_RESERVE": "bits:YNK_XNI_ENTRIES",
    "YNK_G_LOG_COUNT_COUNT": "bits:YNK_LOG_DEPTH",
}
# Field positions of the register map that have no define of their own
SPEC_FIELDS = """
YNK_G_STATUS_INIT_DONE 0:0      YNK_G_STATUS_BUSY 1:1         YNK_G_STATUS_ABORTED 2:2
YNK_G_STATUS_EPOCH 7:4          YNK_G_RECONF_CMD_START 0:0    YNK_G_DRAIN_TIMEOUT_CYCLES 31:0
YNK_G_IRQ_LOG 0:0               YNK_G_IRQ_OVERFLOW 1:1        YNK_G_IRQ_RECONF 2:2
YNK_G_LOG_COUNT_COUNT 5:0       YNK_G_LOG_DATA_DATA 23:0      YNK_G_LOG_DATA_CODE 27:24
YNK_G_LOG_INFO_TIME 23:0        YNK_G_LOG_INFO_NODE 30:24     YNK_G_LOG_INFO_VALID 31:31
YNK_R_PART_ID 3:0               YNK_R_PART_MEMBER 4:4         YNK_R_PART_TREE 8:5
YNK_R_PART_TRANSIT 9:9          YNK_NODE_CTRL_DRAIN_EXCLUDE 0:0
YNK_R_TOKEN_RATE 15:0           YNK_R_TOKEN_DEPTH 30:16       YNK_R_TOKEN_ENABLE 31:31
YNK_R_TIMEOUTS_ENTRY 15:0       YNK_R_TIMEOUTS_SNOOP 31:16
YNK_R_STATUS_LINK_FAILED 3:0    YNK_R_STATUS_NI_RESET 4:4     YNK_R_STATUS_FUSED 5:5
YNK_R_STATUS_IDLE 10:6          YNK_R_STATUS_EPOCH 14:11
YNK_EVENT_VALID 0:0             YNK_EVENT_CODE 4:1            YNK_EVENT_DATA 28:5
YNK_EVENT_LOST_COUNT 15:0
YNK_X_QUOTA_LIMIT 6:0           YNK_X_QUOTA_RESERVE 14:8      YNK_X_GRANT_TIMEOUT_CYCLES 15:0
YNK_X_STATUS_NI_RESET 4:4       YNK_X_STATUS_IDLE 10:6
"""
# Reset values of the register map, by field
SPEC_RESETS = {
    "YNK_G_DRAIN_TIMEOUT_RESET": [("YNK_G_DRAIN_TIMEOUT_CYCLES", 1536)],
    "YNK_G_IRQ_MASK_RESET": [("YNK_G_IRQ_LOG", 0), ("YNK_G_IRQ_OVERFLOW", 0),
                             ("YNK_G_IRQ_RECONF", 0)],
    "YNK_NODE_CTRL_RESET": [("YNK_NODE_CTRL_DRAIN_EXCLUDE", 0)],
    "YNK_R_TOKEN_RESET": [("YNK_R_TOKEN_RATE", 0), ("YNK_R_TOKEN_DEPTH", 0),
                          ("YNK_R_TOKEN_ENABLE", 0)],
    "YNK_R_LINK_CFG_RESET": [("YNK_R_LINK_CFG_ERR_THRESH", 8), ("YNK_R_LINK_CFG_LEAK_PERIOD", 64),
                             ("YNK_R_LINK_CFG_HB_TIMEOUT", 64), ("YNK_R_LINK_CFG_ACK_TIMEOUT", 32)],
    "YNK_R_ARB_CFG_RESET": [("YNK_R_ARB_CFG_AGE_LIMIT", 64), ("YNK_R_ARB_CFG_STARVE_LIMIT", 16)],
    "YNK_R_TIMEOUTS_RESET": [("YNK_R_TIMEOUTS_ENTRY", 1024), ("YNK_R_TIMEOUTS_SNOOP", 256)],
    "YNK_X_QUOTA_RESET": [("YNK_X_QUOTA_LIMIT", "YNK_XNI_ENTRIES"), ("YNK_X_QUOTA_RESERVE", 0)],
    "YNK_X_GRANT_TIMEOUT_RESET": [("YNK_X_GRANT_TIMEOUT_CYCLES", 256)],
}


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, ok, detail=""):
        if ok:
            self.passed += 1
            print(f"PASS {name}")
        else:
            self.failed += 1
            print(f"FAIL {name}{': ' + detail if detail else ''}")
        return ok


def parse_verilog(text, tally):
    numbers, fields = {}, {}
    for lineno, line in enumerate(text.splitlines(), 1):
        line = line.split("//")[0].strip()
        if not line.startswith("`define"):
            continue
        match = re.match(r"`define\s+(\w+)(\()?\s*(.*)$", line)
        if not match:
            tally.check(f"defs line {lineno} parses", False, line)
            continue
        name, func, body = match.group(1), match.group(2), match.group(3).strip()
        if func or body == "":
            continue
        sized = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F_]+)", body)
        if sized:
            numbers[name] = int(sized.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[sized.group(2)])
        elif re.fullmatch(r"\d+", body):
            numbers[name] = int(body)
            fields[name] = (int(body), int(body))
        elif re.fullmatch(r"\d+:\d+", body):
            high, low = (int(part) for part in body.split(":"))
            fields[name] = (high, low)
        else:
            tally.check(f"defs line {lineno} parses", False, body)
    return numbers, fields


def parse_header(text, tally):
    literals, functions = {}, set()
    joined = re.sub(r"\\\n", " ", text)
    for lineno, line in enumerate(joined.splitlines(), 1):
        line = line.strip()
        if not line.startswith("#define"):
            continue
        match = re.match(r"#define\s+(\w+)(\()?\s*(.*)$", line)
        if not match:
            tally.check(f"header line {lineno} parses", False, line)
            continue
        name, func, body = match.group(1), match.group(2), match.group(3).strip()
        if func:
            functions.add(name)
            continue
        if body == "" and name.endswith("_H"):
            continue
        literal = re.fullmatch(r"(0[xX][0-9a-fA-F]+|\d+)[uU]?", body)
        if not literal:
            tally.check(f"header {name} is a plain literal", False, body)
            continue
        literals[name] = int(literal.group(1), 0)
    return literals, functions


def field_width(spec, numbers, fields):
    if spec.isdigit():
        return int(spec)
    if spec.startswith("width:"):
        high, low = fields[spec[6:]]
        return high - low + 1
    if spec.startswith("bits:"):
        return numbers[spec[5:]].bit_length()
    return numbers[spec]


def main():
    work = Path(sys.argv[1]).resolve() if len(sys.argv) > 1 else DEFAULT_WORK
    tally = Tally()
    try:
        defs_text = DEFS.read_text()
        header_text = HEADER.read_text()
    except OSError as error:
        tally.check("read inputs", False, str(error))
        print(f"{tally.passed} passed, {tally.failed} failed")
        return 1

    print(f"check_regs: reading {DEFS.relative_to(ROOT)} and {HEADER.relative_to(ROOT)}")
    numbers, fields = parse_verilog(defs_text, tally)
    literals, functions = parse_header(header_text, tally)
    spec_fields = {}
    for name, bits in re.findall(r"(\w+)\s+(\d+:\d+)", SPEC_FIELDS):
        high, low = (int(part) for part in bits.split(":"))
        spec_fields[name] = (high, low)
    checked = set()

    # Check that the memory header stamp field sits where the stamp constants say
    stamp = (numbers.get("YNK_STAMP_LSB", -1) + numbers.get("YNK_STAMP_W", 0) - 1, numbers.get("YNK_STAMP_LSB", -1))
    tally.check("YNK_HM_STAMP matches YNK_STAMP_LSB and YNK_STAMP_W", fields.get("YNK_HM_STAMP") == stamp,
                f"field {fields.get('YNK_HM_STAMP')}, constants {stamp}")

    # Compare numbers that both files define
    print("check_regs: constants")
    for name, value in sorted(literals.items()):
        if name in numbers:
            tally.check(name, value == numbers[name], f"header {value:#x}, defs {numbers[name]:#x}")
            checked.add(name)

    # Compare byte offsets with word indices
    print("check_regs: byte offsets")
    for name, value in sorted(literals.items()):
        if name.endswith("_OFFSET") and name[:-7] in numbers:
            index = numbers[name[:-7]]
            tally.check(name, value == 4 * index, f"header {value:#x}, 4 x {index}")
            checked.add(name)

    # Check every field's shift and mask
    print("check_regs: fields")
    bases = sorted({name[:-6] for name in literals if name.endswith("_SHIFT")} |
                   {name[:-5] for name in literals if name.endswith("_MASK") and name not in numbers})
    field_masks = {}
    for base in bases:
        shift, mask = literals.get(base + "_SHIFT"), literals.get(base + "_MASK")
        if shift is None or mask is None:
            if base + "_MASK" in literals and base + "_SHIFT" not in literals:
                mask_only = literals[base + "_MASK"]
                low = (mask_only & -mask_only).bit_length() - 1
                shaped = mask_only != 0 and ((mask_only >> low) + 1) & (mask_only >> low) == 0
                tally.check(f"{base}_MASK contiguous", shaped and mask_only < (1 << 32))
                checked.add(base + "_MASK")
                continue
            tally.check(f"{base} has shift and mask", False)
            continue
        checked.update({base + "_SHIFT", base + "_MASK"})
        width = (mask >> shift).bit_length() if mask else 0
        shaped = mask == ((1 << width) - 1) << shift and width > 0 and mask < (1 << 32)
        tally.check(f"{base} mask matches shift", shaped, f"shift {shift}, mask {mask:#x}")
        field_masks[base] = mask
        if base in fields:
            high, low = fields[base]
            tally.check(f"{base} equals defs", (shift, width) == (low, high - low + 1),
                        f"header [{shift + width - 1}:{shift}], defs [{high}:{low}]")
        if base in SLICE_FIELDS:
            define, offset = SLICE_FIELDS[base]
            high, low = fields[define]
            tally.check(f"{base} equals {define}", (shift, width) == (low - offset, high - low + 1),
                        f"header [{shift + width - 1}:{shift}], defs [{high}:{low}] - {offset}")
        if base in WIDTH_FIELDS:
            expected = field_width(WIDTH_FIELDS[base], numbers, fields)
            tally.check(f"{base} width", width == expected, f"header {width}, expected {expected}")
        if base in spec_fields:
            high, low = spec_fields[base]
            tally.check(f"{base} position", (shift, width) == (low, high - low + 1),
                        f"header [{shift + width - 1}:{shift}], map [{high}:{low}]")
        if not ({base} & (set(fields) | set(SLICE_FIELDS) | set(spec_fields))):
            tally.check(f"{base} is a known field", False, "no define and no register map entry")

    # Check reset values field by field
    print("check_regs: reset values")
    for name, parts in SPEC_RESETS.items():
        value = literals.get(name)
        if not tally.check(f"{name} present", value is not None):
            continue
        checked.add(name)
        expected = 0
        for field, field_value in parts:
            if isinstance(field_value, str):
                field_value = numbers[field_value]
            expected |= field_value << literals[field + "_SHIFT"]
        tally.check(f"{name} value", value == expected, f"header {value:#x}, expected {expected:#x}")

    # Check the derived constants
    print("check_regs: derived constants")
    turns_xy = sum(1 << numbers[f"YNK_TURN_{turn}"] for turn in ("EN", "ES", "WN", "WS"))
    derived = {
        "YNK_NR_R_XY": turns_xy,
        "YNK_ACTIVE_OFFSET": 4 << numbers["YNK_REG_ACTIVE_BIT"],
        "YNK_X_NUM_QUOTA": 1 << field_width("width:YNK_RX_PART", numbers, fields),
        "YNK_R_WIN_HI_MASK": (1 << (numbers["YNK_ADDR_WIDTH"] - 32)) - 1,
        "YNK_R_WIN_BASE_LO_RESET": 0,
        "YNK_R_WIN_BASE_HI_RESET": 0,
        "YNK_R_WIN_LIMIT_LO_RESET": 0xFFFFFFFF,
        "YNK_R_WIN_LIMIT_HI_RESET": (1 << (numbers["YNK_ADDR_WIDTH"] - 32)) - 1,
        "YNK_R_CTRL_EN_RESET": (1 << numbers["YNK_MESH_Y"]) - 1,
    }
    for name, expected in derived.items():
        value = literals.get(name)
        tally.check(name, value == expected, f"header {value}, expected {expected:#x}")
        checked.add(name)
    tally.check("YNK_X_GRANT_TIMEOUT follows the quotas",
                literals.get("YNK_X_GRANT_TIMEOUT") == numbers["YNK_X_QUOTA0"] + literals.get("YNK_X_NUM_QUOTA", -1))
    tally.check("YNK_R_CTRL_EN_MASK covers every controller",
                literals.get("YNK_R_CTRL_EN_MASK") == (1 << numbers["YNK_MESH_Y"]) - 1)

    # Every header constant must have been compared
    print("check_regs: coverage")
    for name in sorted(set(literals) - checked):
        tally.check(f"{name} compared", False, "no define, field or derived rule covers it")
    for name in sorted(numbers):
        if name.startswith(REQUIRED_PREFIXES) or name in REQUIRED_NAMES:
            tally.check(f"{name} in header", name in literals)
            if name.startswith(("YNK_R_", "YNK_X_")):
                tally.check(f"{name}_OFFSET in header", name + "_OFFSET" in literals)
    for name in sorted(fields):
        if name.startswith(REQUIRED_PREFIXES) and name not in numbers:
            tally.check(f"{name} field in header", name + "_SHIFT" in literals and name + "_MASK" in literals)
    for name in sorted(fields):
        if name.startswith("YNK_LC_") and not name.endswith("_W"):
            tally.check(f"{name} reached by a register field",
                        name in {define for define, _ in SLICE_FIELDS.values()})

    # Compile the header and evaluate its macros
    print("check_regs: compiling the header as C99")
    work.mkdir(parents=True, exist_ok=True)
    source = work / "regs_probe.c"
    binary = work / "regs_probe"
    source.write_text(
        '#include <stdio.h>\n#include "ynk_regs.h"\n'
        "int main(void) {\n"
        "  for (unsigned y = 0; y < YNK_MESH_Y; y++)\n"
        "    for (unsigned x = 0; x < YNK_MESH_X; x++)\n"
        '      printf("%u %u %u %u %u\\n", x, y, (unsigned)YNK_R_ROUTE_RESET(x, y),\n'
        "             (unsigned)YNK_R_PART_RESET(x, y, 0), (unsigned)YNK_R_PART_RESET(x, y, 1));\n"
        '  printf("addr %u %u %u\\n", (unsigned)YNK_NODE_ADDR(YNK_TILE_NODE(3, 2), YNK_R_PART_OFFSET),\n'
        "         (unsigned)YNK_NODE_ADDR(YNK_XNI_NODE(5), YNK_X_QUOTA_OFFSET(7)),\n"
        "         (unsigned)YNK_NODE_ADDR(YNK_NODE_ALL, YNK_R_TOKEN_OFFSET + YNK_ACTIVE_OFFSET));\n"
        "  return 0;\n}\n")
    try:
        build = subprocess.run(["cc", "-std=c99", "-Wall", "-Wextra", "-Wpedantic", "-Werror",
                                "-I", str(HEADER.parent), "-o", str(binary), str(source)],
                               capture_output=True, text=True, timeout=60)
        compiled = build.returncode == 0
        detail = build.stderr.strip()
    except (OSError, subprocess.TimeoutExpired) as error:
        compiled, detail = False, str(error)
    tally.check("header compiles", compiled, detail)
    if compiled:
        run = subprocess.run([str(binary)], capture_output=True, text=True, timeout=60)
        rows = run.stdout.split("\n")
        mesh_x, mesh_y = numbers["YNK_MESH_X"], numbers["YNK_MESH_Y"]
        direction = {d: 1 << numbers[f"YNK_DIR_{d}"] for d in "NESW"}
        low = {name: fields[name][1] for name in ("YNK_NR_R", "YNK_NR_DRT")}
        mismatches = []
        for row in rows[:mesh_x * mesh_y]:
            x, y, route, part_good, part_fused = (int(item) for item in row.split())
            links = ((direction["N"] if y < mesh_y - 1 else 0) | (direction["E"] if x < mesh_x - 1 else 0) |
                     (direction["S"] if y > 0 else 0) | (direction["W"] if x > 0 else 0))
            tree = ((direction["N"] if y < mesh_y - 1 else 0) | (direction["S"] if y > 0 else 0) |
                    (direction["E"] if y == 0 and x < mesh_x - 1 else 0) |
                    (direction["W"] if y == 0 and x > 0 else 0))
            route_expected = (numbers["YNK_PORT_NONE"] << low["YNK_NR_DRT"]) | (turns_xy << low["YNK_NR_R"]) | links
            tree_field = tree << spec_fields["YNK_R_PART_TREE"][1]
            good_expected = (1 << spec_fields["YNK_R_PART_MEMBER"][1]) | tree_field
            fused_expected = (1 << spec_fields["YNK_R_PART_TRANSIT"][1]) | tree_field
            if (route, part_good, part_fused) != (route_expected, good_expected, fused_expected):
                mismatches.append(f"({x},{y})")
        tally.check("route and partition reset values at every tile", not mismatches, " ".join(mismatches[:8]))
        base, stride = numbers["YNK_NODE_BASE"], numbers["YNK_NODE_STRIDE"]
        addresses = [int(item) for item in rows[mesh_x * mesh_y].split()[1:]]
        expected_addresses = [
            base + (2 * mesh_x + 3) * stride + 4 * numbers["YNK_R_PART"],
            base + (numbers["YNK_NODE_XNI_BASE"] + 5) * stride + 4 * (numbers["YNK_X_QUOTA0"] + 7),
            base + numbers["YNK_NODE_ALL"] * stride + 4 * (numbers["YNK_R_TOKEN"] + (1 << numbers["YNK_REG_ACTIVE_BIT"])),
        ]
        tally.check("address macros", addresses == expected_addresses, f"{addresses} vs {expected_addresses}")
    for name in sorted(functions):
        print(f"check_regs: macro {name} compiled")

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
