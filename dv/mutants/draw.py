#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED = 20261220
FIRST_DRAW = 30

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "waiver"]

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to
# a copy of rtl/ and dv/ under build/mutants/<id>/, never to the product RTL. The row
# names the unit test that must catch it. Rows are only appended (draw.py --add N).
# A row is removed only when its mutant does not build or its line is gone.
# status: active rows run in CI, pending rows wait for their unit's tests to pass.
# A top row can name the top-level test that kills it (top:NAME), which then runs first.
"""

UNITS = ["cfg", "xni", "router", "link", "tni"]

# Lines of the fault manager in the controller, and of the quota logic in the target NI
FAULT_LINES = re.compile(
    r"evt|event|dead_|isolat|link_fail|irq|log_|timestamp|abort_|overflow|failed_|report|cut_off"
)
QUOTA_LINES = re.compile(
    r"quota|pool_room|eligible|claimed|count_reg|accept|refuse|offer_take|use_take|reclaim|free_part"
)

# Places of the per-unit draws: the test that must catch them, then files with an
# optional filter on the line text
PLACES = {
    "tree_route": ("router", [("rtl/common/ynk_tree_route.v", None)]),
    "bcast": ("bcast", [("rtl/tni/ynk_tni_bcast.v", None)]),
    "regulator": ("tni_axi", [("rtl/tni/ynk_tni_regulator.v", None)]),
    "fault": ("cfg", [("rtl/cfg/ynk_cfg_log.v", None), ("rtl/cfg/ynk_part_ctrl.v", FAULT_LINES)]),
    "reconf": ("cfg", [("rtl/cfg/ynk_reconf_seq.v", None)]),
    "cfg_node": ("cfg", [("rtl/cfg/ynk_cfg_node.v", None)]),
    "output": ("router", [("rtl/router/ynk_crossbar.v", None),
                          ("rtl/router/ynk_output_unit.v", None)]),
    "link": ("link", [("rtl/link/ynk_link_crc.v", None), ("rtl/link/ynk_link_rx.v", None),
                      ("rtl/link/ynk_link_tx.v", None)]),
    "quota": ("xni", [("rtl/xni/ynk_xni_grant.v", None), ("rtl/xni/ynk_target_ni.v", QUOTA_LINES),
                      ("rtl/xni/ynk_xni_table.v", QUOTA_LINES)]),
    "top": ("top", [("rtl/top/ynk_noc_top.v", None), ("rtl/top/ynk_tile.v", None),
                    ("rtl/cfg/ynk_cfg_fabric.v", None), ("rtl/cfg/ynk_cfg_tree.v", None),
                    ("rtl/cfg/ynk_cfg_down_stage.v", None),
                    ("rtl/cfg/ynk_cfg_reduce_stage.v", None), ("rtl/cfg/ynk_xni_node.v", None)]),
}

# Keywords that open a line holding no logic
SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|task|endtask|generate|endgenerate|begin|end|endcase|else\s*$|"
    r"else\s+begin|always|initial|for\s*\(|case\s*\(|casez\s*\(|`|\)|\.|#)"
)
INSTANCE = re.compile(r"^\w+\s+(#\s*\(|\w+\s*\()")
WIRE_DECL = re.compile(r"^wire\b")

CONTROL_NAME = re.compile(
    r"valid|ready|state|_en\b|_en_|enable|grant|req|credit|count|cnt|ptr|busy|stop|idle|"
    r"ack|head|tail|full|empty|done|pend|timeout|timer|hold|settle|step|own|sel|pick|prio|"
    r"age|lock|start|commit|abort|fire|push|pop|inflight|outstanding|last|accept|drop|sink|"
    r"alloc|win|retry|fail|wait|stall|block|go|take|free|used|quota|reserv|level|token|found|active",
    re.IGNORECASE,
)


def test_of(unit, path):
    name = os.path.basename(path)
    if unit == "router":
        return "alloc" if name in ("ynk_vc_sw_alloc.v", "ynk_prio_rr.v") else "router"
    if unit == "tni":
        axi = name.startswith("ynk_tni_axi") or name == "ynk_tni_regulator.v"
        return "tni_axi" if axi else "tni"
    return unit


def strip_comments(lines):
    out = []
    in_block = False
    for text in lines:
        code = ""
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
            elif text.startswith("//", i):
                break
            elif text.startswith("/*", i):
                in_block = True
                i += 2
            else:
                code += text[i]
                i += 1
        out.append(code.rstrip())
    return out


def assign_split(code):
    """Return (lhs, op, rhs) of a statement, or None."""
    match = re.match(
        r"^(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?|(?:[\w`']+\s*(?:,\s*[\w`']+\s*)*:\s*))?"
        r"([\w\[\]{}:+\-\s,`'.]+?)\s*(<=|=)(?!=)\s*(.+)$",
        code,
    )
    if not match:
        return None
    return match.group(1), match.group(2), match.group(3)


def condition_span(code):
    """Return (start, end) of the condition inside if (...), or None."""
    match = re.match(r"^(?:else\s+)?if\s*\(", code)
    if not match:
        return None
    depth = 0
    for i in range(match.end() - 1, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), i
    return None


def expression_span(code):
    """Return the span where comparison operators are expressions, not assignments."""
    span = condition_span(code)
    if span:
        return span
    parts = assign_split(code)
    if parts:
        start = code.rfind(parts[2])
        return start, len(code)
    if code.lstrip()[:1] in "|&^?:(+-!~" or code.lstrip()[:1].isalnum():
        return 0, len(code)
    return None


# Fault operators, in a fixed order
def op_invert_condition(code):
    span = condition_span(code)
    if not span:
        return []
    start, end = span
    return [code[:start] + "!(" + code[start:end] + ")" + code[end:]]


def op_swap_eq_ne(code):
    out = []
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        new = "!=" if match.group(1) == "==" else "=="
        out.append(code[: match.start()] + new + code[match.end() :])
    return out


def op_swap_lt_le(code):
    span = expression_span(code)
    if not span:
        return []
    out = []
    start, end = span
    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code[start:end]):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        at = start + match.start()
        out.append(code[:at] + swap + code[start + match.end() :])
    return out


def op_swap_and_or(code):
    out = []
    for match in re.finditer(r"&&|\|\|", code):
        new = "||" if match.group(0) == "&&" else "&&"
        out.append(code[: match.start()] + new + code[match.end() :])
    for match in re.finditer(r"(?<=[\w\])'}])\s*(?<![&|])([&|])(?![&|=])", code):
        new = "|" if match.group(1) == "&" else "&"
        out.append(code[: match.start(1)] + new + code[match.end(1) :])
    return out


def in_part_select(code, at):
    start = code.rfind("[", 0, at)
    end = code.find("]", at)
    return start > code.rfind("]", 0, at) and end >= 0 and ":" in code[start:end]


def op_swap_plus_minus(code):
    out = []
    for match in re.finditer(r"(?<=[\w\])'}])\s*([+-])(?![:+-])", code):
        if in_part_select(code, match.start(1)):
            continue
        new = "-" if match.group(1) == "+" else "+"
        out.append(code[: match.start(1)] + new + code[match.end(1) :])
    return out


def op_constant_step(code):
    span = expression_span(code)
    if not span:
        return []
    out = []
    start, end = span
    literal = re.compile(r"(?<![\w`'])(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w`'\[:])(\d+)(?![\w'\]:{])")
    for match in literal.finditer(code, start, end):
        if match.group(1):
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            digits = {10: "%d", 16: "%x", 2: "{:b}"}[base]
            text = digits.format(value) if base == 2 else digits % value
            new = "%d'%s%s" % (width, match.group(2), text)
        else:
            value = int(match.group(4))
            new = str(value + 1)
        out.append(code[: match.start()] + new + code[match.end() :])
    return out


def op_drop_term(code):
    span = expression_span(code)
    if not span:
        return []
    out = []
    start, end = span
    operand = r"[!~]?[\w`]+(?:\[[^\]]*\])*"
    term_first = re.compile(r"([(=?:&|{,]\s*)(" + operand + r")\s*(&&|\|\||&|\|)\s*(?=[\w(!~`{])")
    for match in term_first.finditer(code, start, end):
        out.append(code[: match.end(1)] + code[match.end() :])
    term_last = re.compile(r"\s*(&&|\|\||&|\|)\s*(" + operand + r")(?=\s*[;)])")
    for match in term_last.finditer(code, start, end):
        if code[: match.start()].rstrip()[-1:] in "(=":
            continue
        out.append(code[: match.start()] + code[match.end() :])
    return out


def op_stuck_at(code):
    parts = assign_split(code)
    if not parts or not code.endswith(";"):
        return []
    rhs = parts[2][:-1].strip()
    # Leave literal values to constant_step, because forcing one can be a no-op
    if not rhs or "?" in rhs and ":" not in rhs:
        return []
    names = re.sub(r"\d+'[dhb][0-9a-fA-F_xz]+|`\w+|\b[A-Z][A-Z0-9_]*\b", "", rhs)
    if not re.search(r"[a-z]", names):
        return []
    head = code[: code.rfind(parts[2])]
    return [head + "(" + rhs + ")" + suffix + ";" for suffix in (" & 1'b0", " | 1'b1")]


OPERATORS = [
    ("invert_condition", op_invert_condition),
    ("swap_eq_ne", op_swap_eq_ne),
    ("swap_lt_le", op_swap_lt_le),
    ("swap_and_or", op_swap_and_or),
    ("swap_plus_minus", op_swap_plus_minus),
    ("constant_step", op_constant_step),
    ("drop_term", op_drop_term),
    ("stuck_at", op_stuck_at),
]


def is_logic(code):
    text = code.strip()
    if not text or SKIP_START.match(text) or INSTANCE.match(text):
        return False
    if WIRE_DECL.match(text) and "=" not in text:
        return False
    # Tie-offs of unused bits have no function to break
    if re.search(r"\bunused\w*\s*=", text):
        return False
    if re.match(r"^default\s*:\s*$", text) or re.match(r"^[\w`']+\s*:\s*(begin)?$", text):
        return False
    return True


def scan_unit(unit):
    """Return the logic lines of a unit as dicts, in file and line order."""
    folder = os.path.join(ROOT, "rtl", unit)
    rows = []
    for name in sorted(os.listdir(folder)):
        if name.endswith(".v"):
            path = os.path.join("rtl", unit, name)
            rows += scan_file(unit, path, test_of(unit, path))
    return rows


def scan_file(unit, path, test, keep=None):
    """Return the logic lines of one file as dicts, optionally only those that keep matches."""
    rows = []
    with open(os.path.join(ROOT, path)) as handle:
        raw = handle.read().split("\n")
    codes = strip_comments(raw)
    lhs = ""
    for number, (text, code) in enumerate(zip(raw, codes), start=1):
        if not is_logic(code):
            continue
        parts = assign_split(code.strip())
        if parts:
            lhs = parts[0]
        if keep is not None and not keep.search(code):
            continue
        conditional = condition_span(code.strip()) is not None
        decision = re.search(r"&&|\|\||==|!=", code)
        name = parts[0] if parts else lhs
        control = conditional or bool(decision) or bool(CONTROL_NAME.search(name))
        faults = []
        # Only lines whose code is the whole line, so old text matches exactly
        if code.strip() == text.strip():
            for operator, function in OPERATORS:
                variants = [v for v in function(code.strip()) if v != code.strip()]
                if variants:
                    faults.append((operator, variants))
        rows.append({
            "unit": unit,
            "file": path,
            "line": number,
            "kind": "control" if control else "data",
            "old": text.strip(),
            "faults": faults,
            "test": test,
        })
    return rows


def random_source(folder, tag):
    """Write a random-source file for shuf, derived from the seed and a tag."""
    path = os.path.join(folder, re.sub(r"\W", "_", tag) + ".bin")
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(("%d/%s/%d" % (SEED, tag, block)).encode()).digest())
    return path


def shuf(folder, tag, items, count):
    """Shuffle items with GNU shuf on a deterministic source and keep count."""
    if not items or count <= 0:
        return []
    source = random_source(folder, tag)
    result = subprocess.run(
        ["shuf", "--random-source=" + source, "-n", str(count)],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True,
    )
    return [line for line in result.stdout.split("\n") if line]


def quotas(sizes, total):
    """Split total over units in proportion to size, by largest remainder."""
    whole = sum(sizes.values())
    share = {unit: total * size / whole for unit, size in sizes.items()}
    counts = {unit: int(value) for unit, value in share.items()}
    rest = sorted(share, key=lambda unit: (counts[unit] - share[unit], unit))
    for unit in rest[: total - sum(counts.values())]:
        counts[unit] += 1
    return counts


def pick(folder, batch, unit, kind, pool, want):
    """Draw want lines of one kind from pool, then one operator and one place on each."""
    drawn = []
    picked = shuf(folder, "%d/%s/%s" % (batch, unit, kind), sorted(pool), want)
    for key in picked:
        row = dict(pool[key])
        names = [operator for operator, _ in row["faults"]]
        operator = shuf(folder, "%d/%s/operator" % (batch, key), names, 1)[0]
        variants = dict(row["faults"])[operator]
        new = shuf(folder, "%d/%s/variant" % (batch, key), variants, 1)[0]
        row.update(operator=operator, new=new)
        drawn.append(row)
        print("drew %s line %d (%s, %s)" % (row["file"], row["line"], kind, operator))
    return drawn


def open_lines(rows, kind, taken):
    return {
        "%s:%d" % (row["file"], row["line"]): row
        for row in rows
        if row["kind"] == kind and row["faults"] and (row["file"], row["old"]) not in taken
    }


def draw(count, batch, taken):
    lines = {unit: scan_unit(unit) for unit in UNITS}
    per_unit = quotas({unit: len(rows) for unit, rows in lines.items()}, count)
    drawn = []
    control_left = count // 2 + count % 2
    with tempfile.TemporaryDirectory() as folder:
        for unit in UNITS:
            share = per_unit[unit]
            control = min(share - share // 2, control_left) if unit != UNITS[-1] else control_left
            control = max(0, min(control, share))
            control_left -= control
            for kind, want in (("control", control), ("data", share - control)):
                drawn += pick(folder, batch, unit, kind, open_lines(lines[unit], kind, taken), want)
    return drawn


def draw_place(place, count, batch, taken):
    """Draw count rows from one place of PLACES, half of them control lines where it has them."""
    test, files = PLACES[place]
    lines = []
    for path, keep in files:
        lines += scan_file(place, path, test, keep)
    drawn = []
    with tempfile.TemporaryDirectory() as folder:
        control = open_lines(lines, "control", taken)
        data = open_lines(lines, "data", taken)
        want_control = min(count - count // 2, len(control))
        want_data = min(count - want_control, len(data))
        want_control = min(count - want_data, len(control))
        drawn += pick(folder, batch, place, "control", control, want_control)
        drawn += pick(folder, batch, place, "data", data, want_data)
    if len(drawn) < count:
        print("warning: %s has only %d open lines for %d rows" % (place, len(drawn), count))
    return drawn


def read_table():
    rows = []
    with open(TABLE) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row.get(column, "")) for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants.")
    parser.add_argument("--add", type=int, metavar="N", help="append N rows to the existing table")
    parser.add_argument("--place", choices=sorted(PLACES),
                        help="draw the --add rows from one place of PLACES only")
    parser.add_argument("--ready", nargs="+", metavar="UNIT", help="mark the rows of these units active")
    args = parser.parse_args()

    exists = os.path.exists(TABLE)
    rows = read_table() if exists else []

    # Mark units whose own tests pass
    if args.ready:
        for row in rows:
            if row["unit"] in args.ready:
                row["status"] = "active"
        write_table(rows)
        print("marked active: %s" % " ".join(args.ready))
        return 0

    # Draw once, then only append
    if exists and not args.add:
        print("error: %s exists, the draw is not repeated (use --add N)" % os.path.relpath(TABLE, ROOT))
        return 1
    count = args.add if args.add else FIRST_DRAW
    number = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    taken = {(row["file"], row["old"]) for row in rows}
    if args.place and not args.add:
        print("error: --place needs --add N")
        return 1
    rows_new = draw_place(args.place, count, number, taken) if args.place else draw(count, number, taken)
    for row in rows_new:
        row.update(id="M%02d" % number, status="pending", waiver="")
        rows.append(row)
        number += 1
    write_table(rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
