#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the table
# =============================================================================
"""Draws lines of the RTL units with shuf and writes one fault per line to
dv/mutants/mutants.tsv. An existing table is never rewritten. When rows have
left it, the shortfall of each class is drawn again and appended.

  draw.py            write the table, or append the shortfall
  draw.py --units U  append lines of units that joined later, per class
  draw.py --list     print every candidate line with its class and fault
"""

import argparse
import os
import pathlib
import random
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# =============================================================================
# Draw settings
# =============================================================================

SEED = 4711
PER_CLASS = {"control": 15, "data": 15}
FILE_CAP = 2
UNIT_CAP = 4

# package, RAM wrappers, RAM models and the wiring-only top level
EXCLUDED_FILES = {
    "vtnr_pkg.sv",
    "vtnr_dma_pkg.sv",
    "vtnr_ram_sp.sv",
    "vtnr_ram_sp_model.sv",
    "vtnr_ram_1r1w.sv",
    "vtnr_ram_1r1w_model.sv",
    "vtnr_top.sv",
}

# file name pattern, unit
UNITS = [
    (r"vtnr_dma\w*\.sv", "dma"),
    (r"vtnr_median\.sv", "median"),
    (r"vtnr_(ref_)?cache\w*\.sv", "cache"),
    (r"vtnr_seq\w*\.sv", "seq"),
    (r"vtnr_regs\.sv", "regs"),
    (r"vtnr_input\w*\.sv", "input"),
    (r"vtnr_warp\w*\.sv", "warp"),
    (r"vtnr_fifo\w*\.sv", "fifo"),
    (r"vtnr_coarse\w*\.sv", "coarse"),
    (r"vtnr_(fine\w*|sad_array)\.sv", "fine"),
    (r"vtnr_composer\w*\.sv", "composer"),
    (r"vtnr_(\w+)\.sv", None),  # any other file is its own unit
]

# unit, test that must catch its mutants
TESTS = {
    "dma":    "dma_random_s1",
    "median": "median_seed2",
    "cache":  "cache_random_s1",
    "seq":    "seq_random_s31",
    "regs":   "top_registers",
    "coarse": "coarse_random_s1",
    "fine":   "fine_random_s1",
    "composer": "composer_basic8",
}
TOP_TEST = "top_random_s11"

# Words of a target name that mark a handshake, state, counter, pointer or
# enable. A data word anywhere in the name overrides them.
CONTROL_WORDS = {
    "valid", "ready", "take", "issue", "grant", "req", "ack", "done", "fire", "push", "pop",
    "hold", "stall", "advance", "pending", "credit", "allow", "left", "remain",
    "state", "active", "busy", "start", "first", "last", "full", "empty", "flush", "found", "hit",
    "miss", "irq", "commit", "go", "stop", "skip", "en", "enable", "phase",
    "count", "cnt", "ptr", "rd", "wr", "idx", "index", "x", "y", "bx", "by", "col", "row", "line", "frame",
}
DATA_WORDS = {"data", "pixel", "pix", "sum", "value", "word", "addr", "rsp", "info", "field", "slot"}
NAME_AFFIXES = {"i", "o", "r", "nxt", "q", "d"}

# =============================================================================
# Faults
# =============================================================================

# Each operator returns (start, end, replacement) of its first site in the
# text, or None. Sites are searched only inside the region of the line that
# holds an expression.


def first_site(pattern, text, replace):
    for match in re.finditer(pattern, text):
        new = replace(match)
        if new is not None and new != match.group(0):
            return match.start(), match.end(), new
    return None


def op_eq_swap(text, rng):
    return first_site(r"(?<![=!<>])(==|!=)(?![=?])", text,
                      lambda m: "!=" if m.group(1) == "==" else "==")


def op_lt_swap(text, rng):
    return first_site(r"(?<![<>=!-])(<(?![<=\-])|>=)", text,
                      lambda m: ">=" if m.group(1) == "<" else "<")


def op_gt_swap(text, rng):
    return first_site(r"(?<![<>=!|-])(>(?![>=])|<=)", text,
                      lambda m: "<=" if m.group(1) == ">" else ">")


def op_logic_swap(text, rng):
    return first_site(r"&&|\|\|", text, lambda m: "||" if m.group(0) == "&&" else "&&")


def op_bitwise_swap(text, rng):
    return first_site(r"(?<=[\w\)\]\}] )[&|](?![&|=>-])", text,
                      lambda m: "|" if m.group(0) == "&" else "&")


def op_add_to_sub(text, rng):
    return first_site(r"(?<![+'])\+(?![+:=])", text, lambda m: "-")


def step(value, rng):
    if value == 0:
        return 1
    return value + rng.choice((-1, 1))


def op_const_step(text, rng):
    sized = r"(\d+)'([bdh])([0-9a-fA-F_]+)"
    cast = r"(?<=')\((\d+)\)"
    plain = r"(?<![\w'\[\.:<>$])(\d+)(?![\w'\]:])"

    def sized_step(m):
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = step(value, rng) % (1 << width)
        if base == "b":
            return f"{width}'b{value:0{len(digits)}b}"
        if base == "h":
            return f"{width}'h{value:0{len(digits)}x}"
        return f"{width}'d{value}"

    sites = [first_site(sized, text, sized_step),
             first_site(cast, text, lambda m: f"({step(int(m.group(1)), rng)})"),
             first_site(plain, text, lambda m: str(step(int(m.group(1)), rng)))]
    sites = [s for s in sites if s is not None]
    return min(sites) if sites else None


def op_index_step(text, rng):
    return first_site(r"\[(\d+)\]", text, lambda m: f"[{step(int(m.group(1)), rng)}]")


def op_shift_step(text, rng):
    return first_site(r"(>>>|<<<|>>|<<)(\s*)(\d+)(?![\w'])", text,
                      lambda m: f"{m.group(1)}{m.group(2)}{step(int(m.group(3)), rng)}")


OPERATORS = {
    "eq_swap": op_eq_swap,
    "lt_swap": op_lt_swap,
    "gt_swap": op_gt_swap,
    "logic_swap": op_logic_swap,
    "bitwise_swap": op_bitwise_swap,
    "add_to_sub": op_add_to_sub,
    "const_step": op_const_step,
    "index_step": op_index_step,
    "shift_step": op_shift_step,
    "cond_invert": None,  # whole condition of an if
    "stuck": None,        # whole right-hand side of a one-line assignment
}

# =============================================================================
# Line scanner
# =============================================================================

STRUCTURE = re.compile(
    r"^(end|begin|else|end else|end else begin|else begin|endcase|endfunction|endmodule"
    r"|endgenerate|join|end\s*:\s*\w+|\);|\)|\(|\{|\}|\}\)?;?|default\s*:\s*(begin)?)$")
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|genvar|typedef|localparam|parameter|import"
    r"|input|output|inout|module|function|automatic|struct|enum)\b")
TYPED_DECLARATION = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;$")
ASSIGNMENT = re.compile(
    r"^(?P<head>(assign\s+)?(?P<lhs>[A-Za-z_][\w\.]*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*)"
    r"\s*(<=|=)\s*)(?P<rhs>.*)$")
CASE_HEAD = re.compile(r"^((unique|priority)\s+)?case[zx]?\s*\(.*\)$")
CASE_LABEL = re.compile(r"^(?P<label>[^:?]+?)\s*:\s*(begin)?$")
SKIPPED = re.compile(
    r"^(for|foreach|always_ff|always_comb|always_latch|always|initial|final|generate|case|unique"
    r"|priority|casez|casex|return\s*;|\.|\w+\s*#\s*\(|\)\s*\w+\s*\(|\$|assert|assume|cover"
    r"|a_\w+\s*:|`)")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def paren_balance(text):
    return text.count("(") - text.count(")") + text.count("{") - text.count("}")


def target_is_control(lhs):
    name = re.sub(r"\[[^\]]*\]", "", lhs.strip()).replace(".", "_")
    parts = [p for p in name.lower().split("_") if p and p not in NAME_AFFIXES]
    parts += [p[:-1] for p in parts if len(p) > 3 and p.endswith("s")]
    if any(p in DATA_WORDS or p.endswith("data") for p in parts):
        return False
    return any(p in CONTROL_WORDS or p.endswith(("valid", "ready", "last")) for p in parts)


def is_counter(lhs, rhs):
    """A register that adds to or subtracts from itself."""
    name = re.split(r"[\[\.\s]", lhs.strip())[0]
    base = re.sub(r"_(r|nxt)$", "", name)
    self_ref = rf"\b{re.escape(base)}(_r|_nxt)?(\[[^\]]*\])*"
    return re.search(rf"{self_ref}\s+[+-]\s|\s[+-]\s+{self_ref}", rhs) is not None


def matching_paren(text, open_index):
    depth = 0
    for i in range(open_index, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return None


def scan(path):
    """Yields (line number, text, class, regions, statement) for each candidate.

    regions is a list of (start, end) spans of the line that hold an
    expression. statement is one of "if", "assign", "assign_full", "label",
    "cont", "return".
    """
    lines = path.read_text().splitlines()
    in_block_comment = False
    in_guard = 0
    in_header = False
    in_function_header = False
    depth = 0
    head_kind = None
    head_control = False
    complete = True

    for number, raw in enumerate(lines, 1):
        text = raw
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        code = strip_comment(text).strip()
        if code.startswith("/*"):
            if "*/" not in code:
                in_block_comment = True
            continue
        if not code:
            continue

        # assertion guards, possibly nested in generate blocks
        if re.match(r"^`ifn?def\b", code):
            if in_guard or "SYNTHESIS" in code:
                in_guard += 1
            continue
        if in_guard:
            if re.match(r"^`endif\b", code):
                in_guard -= 1
            continue

        # module and function headers
        if re.match(r"^module\b", code):
            in_header = True
        if in_header:
            if re.match(r"^\)\s*;$", code) or re.search(r"\)\s*;$", code) and "(" in code:
                in_header = False
            continue
        if re.match(r"^function\b", code):
            in_function_header = not code.endswith(";")
            continue
        if in_function_header:
            if code.endswith(";"):
                in_function_header = False
            continue

        starts_statement = complete and depth == 0
        depth = max(0, depth + paren_balance(code))
        complete = depth == 0 and (
            code.endswith(";") or code.endswith("begin") or STRUCTURE.match(code) is not None
            or re.search(r"\bend$", code) is not None or CASE_HEAD.match(code) is not None)

        if STRUCTURE.match(code) or DECLARATION.match(code) or SKIPPED.match(code):
            if starts_statement:
                head_kind = None
            continue
        if TYPED_DECLARATION.match(code) and "=" not in code:
            continue

        offset = len(raw) - len(raw.lstrip())
        body = strip_comment(raw)

        if starts_statement:
            head_kind = None
            if_match = re.search(r"\bif\s*\(", body)
            assign_match = ASSIGNMENT.match(code)
            label_match = CASE_LABEL.match(code)
            if if_match:
                open_index = body.index("(", if_match.start())
                close_index = matching_paren(body, open_index)
                kind = "if"
                if close_index is None:
                    region = (open_index + 1, len(body))
                    head_kind, head_control, kind = "cont", True, "cont"
                else:
                    region = (open_index + 1, close_index)
                condition = body[region[0]:region[1]].strip()
                if condition in ("!i_rst_n", "~i_rst_n"):
                    continue
                yield number, raw, "control", [region], kind
            elif assign_match:
                rhs_start = offset + assign_match.start("rhs")
                control = target_is_control(assign_match.group("lhs")) or is_counter(
                    assign_match.group("lhs"), assign_match.group("rhs"))
                full = code.endswith(";") and depth == 0
                kind = "assign_full" if full else "assign"
                if not full:
                    head_kind, head_control = "cont", control
                yield number, raw, "control" if control else "data", \
                    [(rhs_start, len(body))], kind
            elif label_match:
                yield number, raw, "control", \
                    [(offset, offset + len(label_match.group("label")))], "label"
            elif code.startswith("return "):
                yield number, raw, "data", [(body.index("return") + 6, len(body))], "return"
        elif head_kind == "cont":
            yield number, raw, "control" if head_control else "data", \
                [(offset, len(body))], "cont"


# =============================================================================
# Fault choice
# =============================================================================


def literal_value(text):
    """Value of a constant, -1 for all ones, None for anything else."""
    if text in ("'0", "'1"):
        return 0 if text == "'0" else -1
    match = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
    if match:
        width = int(match.group(1))
        value = int(match.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(2)])
        return -1 if value == (1 << width) - 1 and width > 1 else value
    if text.isdigit():
        return int(text)
    return None


def choose_fault(path, number, text, regions, kind):
    """First operator that applies, in an order shuffled from the seed."""
    rng = random.Random(f"{SEED}:{path.name}:{number}")
    order = list(OPERATORS)
    rng.shuffle(order)
    for name in order:
        if name == "cond_invert":
            if kind != "if":
                continue
            start, end = regions[0]
            condition = text[start:end].strip()
            lead = start + len(text[start:end]) - len(text[start:end].lstrip())
            return name, text[:lead] + f"!({condition})" + text[lead + len(condition):]
        if name == "stuck":
            if kind != "assign_full":
                continue
            start, end = regions[0]
            rhs = text[start:end].rstrip()
            value = rhs.rstrip(";").strip()
            constant = literal_value(value)
            if constant == 0:
                stuck = "'1"
            elif constant is not None and constant in (1, -1):
                stuck = "'0"
            else:
                stuck = rng.choice(("'0", "'1"))
            return f"{name}_{stuck[1]}", text[:start] + stuck + ";" + text[start + len(rhs):]
        for start, end in regions:
            site = OPERATORS[name](text[start:end], rng)
            if site is not None:
                first, last, new = site
                return name, text[:start + first] + new + text[start + last:]
    return None


# =============================================================================
# Candidates and the draw
# =============================================================================


def unit_of(path):
    for pattern, unit in UNITS:
        match = re.fullmatch(pattern, path.name)
        if match:
            return unit if unit is not None else match.group(1)
    return None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if path.name in EXCLUDED_FILES:
            continue
        unit = unit_of(path)
        for number, text, klass, regions, kind in scan(path):
            fault = choose_fault(path, number, text, regions, kind)
            if fault is None:
                continue
            operator, new = fault
            rows.append({
                "unit": unit,
                "file": str(path.relative_to(ROOT)),
                "line": number,
                "class": klass,
                "operator": operator,
                "old": text.strip(),
                "new": new.strip(),
                "test": TESTS.get(unit, TOP_TEST),
            })
    return rows


def shuffled(keys):
    """Order of keys after shuf with a fixed random source."""
    command = f"shuf --random-source=<(yes {SEED})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=False)
    order = result.stdout.split()
    if result.returncode != 0 or sorted(order) != sorted(keys):
        sys.exit(f"draw.py: shuf failed: {result.stderr.strip()}")
    return order




def shown(path):
    return os.path.relpath(path, ROOT)


def set_table(path):
    global TABLE
    TABLE = path.resolve()


COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

HEADER = """\
# =============================================================================
# mutants.tsv : one-line RTL faults and the test that catches each
# =============================================================================
#
# Every row is a deliberate test bug. It is applied only to a copy of rtl/
# under build/mutants/<id>/ and never to the design itself.
#
# Lines are drawn by dv/mutants/draw.py with shuf and a fixed random source
# (seed {seed}), {control} control and {data} data lines, at most {file_cap} per file
# and {unit_cap} per unit. The fault of each line is the first operator of the
# script's list that applies, in an order shuffled from the same seed.
# Old and new text are the whole line without its indentation.
#
# This file is generated by draw.py and only grows. A row is removed only
# when its mutant does not build or its line is gone from the RTL, and the
# next draw appends a replacement of the same class.
#
"""


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"draw.py: malformed row in {TABLE.name}: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(existing):
    pool = candidates()
    by_key = {f"{r['file']}:{r['line']}": r for r in pool}
    taken = {(r["file"], r["old"]) for r in existing}
    per_file = {}
    per_unit = {}
    need = dict(PER_CLASS)
    for row in existing:
        per_file[row["file"]] = per_file.get(row["file"], 0) + 1
        per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
        need[row["class"]] -= 1

    drawn = []
    for klass in PER_CLASS:
        keys = [k for k, r in by_key.items() if r["class"] == klass]
        for key in shuffled(keys):
            if need[klass] <= 0:
                break
            row = by_key[key]
            if (row["file"], row["old"]) in taken:
                continue
            if per_file.get(row["file"], 0) >= FILE_CAP or per_unit.get(row["unit"], 0) >= UNIT_CAP:
                continue
            per_file[row["file"]] = per_file.get(row["file"], 0) + 1
            per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
            need[klass] -= 1
            drawn.append(row)
        if need[klass] > 0:
            sys.exit(f"draw.py: only {PER_CLASS[klass] - need[klass]} {klass} lines available")
    return drawn


def draw_units(existing, units, per_class):
    """Tops up each named unit to per_class lines of each class, for units
    that joined after the table was first drawn."""
    pool = candidates()
    taken = {(r["file"], r["old"]) for r in existing}
    drawn = []
    for unit in units:
        per_file = {}
        for row in existing:
            if row["unit"] == unit:
                per_file[row["file"]] = per_file.get(row["file"], 0) + 1
        for klass in PER_CLASS:
            keys = [f"{r['file']}:{r['line']}" for r in pool
                    if r["unit"] == unit and r["class"] == klass]
            by_key = {f"{r['file']}:{r['line']}": r for r in pool}
            count = sum(1 for r in existing if r["unit"] == unit and r["class"] == klass)
            for key in shuffled(keys):
                if count >= per_class:
                    break
                row = by_key[key]
                if (row["file"], row["old"]) in taken or per_file.get(row["file"], 0) >= FILE_CAP:
                    continue
                per_file[row["file"]] = per_file.get(row["file"], 0) + 1
                taken.add((row["file"], row["old"]))
                drawn.append(row)
                count += 1
            if count < per_class:
                sys.exit(f"draw.py: only {count} {klass} lines available in {unit}")
    if not drawn:
        print("draw.py: every named unit has its rows")
    return drawn


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", action="store_true", help="print every candidate and stop")
    parser.add_argument("--table", default=str(TABLE), help="table to use instead")
    parser.add_argument("--units", default="",
                        help="comma-separated units that joined later, drawn on their own")
    parser.add_argument("--per-class", type=int, default=1,
                        help="lines of each class drawn for each unit named by --units")
    args = parser.parse_args()
    set_table(pathlib.Path(args.table))

    if args.list:
        for row in candidates():
            print("\t".join(str(row[c]) for c in COLUMNS[1:]))
        return

    existing = read_table() if TABLE.exists() else []
    if args.units:
        drawn = draw_units(existing, args.units.split(","), args.per_class)
    else:
        drawn = draw(existing)
    if not drawn:
        print(f"{shown(TABLE)}: {len(existing)} rows, nothing to add")
        return

    last = max((int(r["id"][1:]) for r in existing), default=0)
    for index, row in enumerate(drawn, last + 1):
        row["id"] = f"m{index:02d}"

    if not TABLE.exists():
        TABLE.write_text(HEADER.format(seed=SEED, control=PER_CLASS["control"],
                                       data=PER_CLASS["data"], file_cap=FILE_CAP,
                                       unit_cap=UNIT_CAP) + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as table:
        for row in drawn:
            table.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    print(f"{shown(TABLE)}: appended {len(drawn)} rows, "
          f"{drawn[0]['id']} to {drawn[-1]['id']}")


if __name__ == "__main__":
    main()
