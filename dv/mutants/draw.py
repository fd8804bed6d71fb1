#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the table
# =============================================================================

import argparse
import pathlib
import random
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# =============================================================================
# Draw settings
# =============================================================================

SEED      = 4711
PER_CLASS = {"control": 15, "data": 15}
FILE_CAP  = 2
UNIT_CAP  = 4

# packages, RAM wrappers and models, wiring-only top level
EXCLUDED = {"vtnr_pkg.sv", "vtnr_dma_pkg.sv", "vtnr_ram_sp.sv", "vtnr_ram_sp_model.sv",
            "vtnr_ram_1r1w.sv", "vtnr_ram_1r1w_model.sv", "vtnr_top.sv"}

# file name after vtnr_, unit (any other file is its own unit)
UNITS = {"dma": r"dma\w*", "median": "median", "cache": r"(ref_)?cache\w*", "seq": r"seq\w*",
         "regs": "regs", "input": r"input\w*", "warp": r"warp\w*", "fifo": r"fifo\w*",
         "coarse": r"coarse\w*", "fine": r"fine\w*|sad_array", "composer": r"composer\w*",
         "spatial": r"spatial\w*"}

TESTS = {"dma": "dma_random_s1", "median": "median_seed2", "cache": "cache_random_b8_s1",
         "seq": "seq_random_s31", "regs": "top_registers", "coarse": "coarse_random_s1",
         "fine": "fine_random_s1", "composer": "composer_basic8", "stats": "stats_s1",
         "spatial": "spatial_random_s1"}
TOP_TEST = "top_random_s11"

# A data word anywhere in a target name overrides the control words.
CONTROL_WORDS = set("""valid ready take issue grant req ack done fire push pop hold stall advance
    pending credit allow left remain state active busy start first last full empty flush found hit
    miss irq commit go stop skip en enable phase count cnt ptr rd wr idx index x y bx by col row
    line frame""".split())
DATA_WORDS = set("data pixel pix sum value word addr rsp info field slot".split())
AFFIXES = set("i o r nxt q d".split())

# =============================================================================
# Fault operators
# =============================================================================

BASES = {"b": 2, "d": 10, "h": 16}

def first_site(pattern, text, replace):
    for match in re.finditer(pattern, text):
        new = replace(match)
        if new is not None and new != match.group(0):
            return match.start(), match.end(), new
    return None

def step(value, rng):
    return 1 if value == 0 else value + rng.choice((-1, 1))

def swap(a, b):
    return lambda m: b if m.group(0) == a else a

def const_step(text, rng):
    def sized(m):
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        value = step(int(digits, BASES[base]), rng) % (1 << width)
        if base == "d":
            return f"{width}'d{value}"
        return f"{width}'{base}{value:0{len(digits)}{'b' if base == 'b' else 'x'}}"

    sites = [first_site(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text, sized),
             first_site(r"(?<=')\((\d+)\)", text, lambda m: f"({step(int(m.group(1)), rng)})"),
             first_site(r"(?<![\w'\[\.:<>$])(\d+)(?![\w'\]:])", text,
                        lambda m: str(step(int(m.group(1)), rng)))]
    sites = [s for s in sites if s is not None]
    return min(sites) if sites else None


# cond_invert and stuck change a whole condition or right-hand side
OPERATORS = {
    "eq_swap":      lambda t, r: first_site(r"(?<![=!<>])(==|!=)(?![=?])", t, swap("==", "!=")),
    "lt_swap":      lambda t, r: first_site(r"(?<![<>=!-])(<(?![<=\-])|>=)", t, swap("<", ">=")),
    "gt_swap":      lambda t, r: first_site(r"(?<![<>=!|-])(>(?![>=])|<=)", t, swap(">", "<=")),
    "logic_swap":   lambda t, r: first_site(r"&&|\|\|", t, swap("&&", "||")),
    "bitwise_swap": lambda t, r: first_site(r"(?<=[\w\)\]\}] )[&|](?![&|=>-])", t, swap("&", "|")),
    "add_to_sub":   lambda t, r: first_site(r"(?<![+'])\+(?![+:=])", t, lambda m: "-"),
    "const_step":   const_step,
    "index_step":   lambda t, r: first_site(r"\[(\d+)\]", t,
                                            lambda m: f"[{step(int(m.group(1)), r)}]"),
    "shift_step":   lambda t, r: first_site(r"(>>>|<<<|>>|<<)(\s*)(\d+)(?![\w'])", t,
                                            lambda m: m.group(1) + m.group(2)
                                            + str(step(int(m.group(3)), r))),
    "cond_invert":  None,
    "stuck":        None,
}

def literal(text):
    """Value of a constant, -1 for all ones, None for anything else."""
    if text in ("'0", "'1"):
        return -int(text[1])
    match = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", text)
    if not match:
        return int(text) if text.isdigit() else None
    width, value = int(match.group(1)), int(match.group(3).replace("_", ""), BASES[match.group(2)])
    return -1 if value == (1 << width) - 1 and width > 1 else value

def choose_fault(path, number, text, region, kind):
    """First operator that applies, in an order shuffled from the seed, file and line."""
    rng = random.Random(f"{SEED}:{path.name}:{number}")
    order = list(OPERATORS)
    rng.shuffle(order)
    start, end = region
    for name in order:
        if name == "cond_invert" and kind == "if":
            condition = text[start:end].strip()
            lead = start + len(text[start:end]) - len(text[start:end].lstrip())
            return name, text[:lead] + f"!({condition})" + text[lead + len(condition):]
        if name == "stuck" and kind == "assign_full":
            rhs = text[start:end].rstrip()
            value = literal(rhs.rstrip(";").strip())
            stuck = "'1" if value == 0 else "'0" if value in (1, -1) else rng.choice(("'0", "'1"))
            return f"stuck_{stuck[1]}", text[:start] + stuck + ";" + text[start + len(rhs):]
        site = OPERATORS[name] and OPERATORS[name](text[start:end], rng)
        if site:
            return name, text[:start + site[0]] + site[2] + text[start + site[1]:]
    return None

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

def is_control(lhs, rhs):
    name = re.sub(r"\[[^\]]*\]", "", lhs.strip()).replace(".", "_")
    parts = [p for p in name.lower().split("_") if p and p not in AFFIXES]
    parts += [p[:-1] for p in parts if len(p) > 3 and p.endswith("s")]
    if any(p in DATA_WORDS or p.endswith("data") for p in parts):
        control = False
    else:
        control = any(p in CONTROL_WORDS or p.endswith(("valid", "ready", "last")) for p in parts)
    base = re.sub(r"_(r|nxt)$", "", re.split(r"[\[\.\s]", lhs.strip())[0])
    self_ref = rf"\b{re.escape(base)}(_r|_nxt)?(\[[^\]]*\])*"
    return control or re.search(rf"{self_ref}\s+[+-]\s|\s[+-]\s+{self_ref}", rhs) is not None

def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index

def scan(path):
    comment = header = function = False
    guard = depth = 0
    head_control = None
    complete = True
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        body = raw.split("//", 1)[0].rstrip()
        code = body.strip()
        if comment:
            comment = "*/" not in raw
            continue
        if code.startswith("/*"):
            comment = "*/" not in code
            continue
        if not code:
            continue

        # assertion guards, nested ifdefs inside them
        if re.match(r"^`ifn?def\b", code):
            guard += 1 if guard or "SYNTHESIS" in code else 0
            continue
        if guard:
            guard -= 1 if re.match(r"^`endif\b", code) else 0
            continue

        # module and function headers
        header = header or re.match(r"^module\b", code) is not None
        if header:
            header = not (re.match(r"^\)\s*;$", code) or re.search(r"\)\s*;$", code) and "(" in code)
            continue
        if re.match(r"^function\b", code) or function:
            function = not code.endswith(";")
            continue

        starts = complete and depth == 0
        depth = max(0, depth + code.count("(") - code.count(")") + code.count("{") - code.count("}"))
        complete = depth == 0 and (code.endswith(";") or code.endswith("begin")
                                   or STRUCTURE.match(code) or re.search(r"\bend$", code)
                                   or CASE_HEAD.match(code)) is not None
        if STRUCTURE.match(code) or DECLARATION.match(code) or SKIPPED.match(code):
            head_control = None if starts else head_control
            continue
        if TYPED_DECLARATION.match(code) and "=" not in code:
            continue
        if not starts:
            if head_control is not None:
                yield number, raw, head_control, (len(raw) - len(raw.lstrip()), len(body)), "cont"
            continue

        # first line of a statement
        head_control = None
        offset = len(raw) - len(raw.lstrip())
        is_if, assign = re.search(r"\bif\s*\(", body), ASSIGNMENT.match(code)
        if is_if:
            open_index = body.index("(", is_if.start())
            close_index = closing_paren(body, open_index)
            region, kind = (open_index + 1, close_index), "if"
            if close_index is None:
                region, kind, head_control = (open_index + 1, len(body)), "cont", "control"
            if body[region[0]:region[1]].strip() not in ("!i_rst_n", "~i_rst_n"):
                yield number, raw, "control", region, kind
        elif assign:
            klass = "control" if is_control(assign.group("lhs"), assign.group("rhs")) else "data"
            full = code.endswith(";") and depth == 0
            head_control = None if full else klass
            yield number, raw, klass, (offset + assign.start("rhs"), len(body)), \
                "assign_full" if full else "assign"
        elif CASE_LABEL.match(code):
            label = CASE_LABEL.match(code).group("label")
            yield number, raw, "control", (offset, offset + len(label)), "label"
        elif code.startswith("return "):
            yield number, raw, "data", (body.index("return") + 6, len(body)), "return"

# =============================================================================
# Candidates and the draw
# =============================================================================

def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if path.name in EXCLUDED:
            continue
        stem = path.stem[len("vtnr_"):]
        unit = next((u for u, pattern in UNITS.items() if re.fullmatch(pattern, stem)), stem)
        for number, text, klass, region, kind in scan(path):
            fault = choose_fault(path, number, text, region, kind)
            if fault:
                rows.append({"unit": unit, "file": str(path.relative_to(ROOT)), "line": number,
                             "class": klass, "operator": fault[0], "old": text.strip(),
                             "new": fault[1].strip(), "test": TESTS.get(unit, TOP_TEST)})
    return rows

def shuffled(rows):
    keys = {f"{r['file']}:{r['line']}": r for r in rows}
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {SEED})"],
                            input="".join(k + "\n" for k in keys), capture_output=True,
                            text=True, check=False)
    order = result.stdout.split()
    if result.returncode != 0 or sorted(order) != sorted(keys):
        sys.exit(f"draw.py: shuf failed: {result.stderr.strip()}")
    return [keys[k] for k in order]

def pick(pool, held, klass, count, unit=None, unit_cap=UNIT_CAP, avoid=()):
    taken = {(r["file"], r["old"]) for r in [*held, *avoid]}
    drawn = []
    for row in shuffled([r for r in pool if r["class"] == klass and unit in (None, r["unit"])]):
        if len(drawn) >= count:
            break
        per_file = sum(r["file"] == row["file"] for r in held)
        per_unit = sum(r["unit"] == row["unit"] for r in held)
        if (row["file"], row["old"]) not in taken and per_file < FILE_CAP and per_unit < unit_cap:
            taken.add((row["file"], row["old"]))
            held.append(row)
            drawn.append(row)
    if len(drawn) < count:
        sys.exit(f"draw.py: only {len(drawn)} {klass} lines available" + (f" in {unit}" if unit else ""))
    return drawn

# =============================================================================
# Table
# =============================================================================

HEADER = f"""\
# =============================================================================
# mutants.tsv : one-line RTL faults and the test that catches each
# =============================================================================
#
# Every row is a deliberate test bug. It is applied only to a copy of rtl/
# under build/mutants/<id>/ and never to the design itself.
#
# Lines are drawn by dv/mutants/draw.py with shuf and a fixed random source
# (seed {SEED}), {PER_CLASS['control']} control and {PER_CLASS['data']} data lines, at most {FILE_CAP} per file
# and {UNIT_CAP} per unit. The fault of each line is the first operator of the
# script's list that applies, in an order shuffled from the same seed.
# Old and new text are the whole line without its indentation.
#
# This file is generated by draw.py and only grows. A row is removed only
# when its mutant does not build or its line is gone from the RTL, and the
# next draw appends a replacement of the same class.
#
"""

def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines() if TABLE.exists() else []:
        fields = line.split("\t")
        if not line.strip() or line.startswith("#") or fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS) or not fields[3].isdigit():
            sys.exit(f"{TABLE.name}: malformed row: {line}")
        rows.append(dict(zip(COLUMNS, fields), line=int(fields[3])))
    return rows

def located(row):
    """Line that holds the row's text now: its own, else the only other one, else None."""
    path = ROOT / row["file"]
    lines = [t.strip() for t in path.read_text().splitlines()] if path.exists() else []
    if row["line"] <= len(lines) and lines[row["line"] - 1] == row["old"]:
        return row["line"]
    hits = [n for n, text in enumerate(lines, 1) if text == row["old"]]
    return hits[0] if len(hits) == 1 else None

def edit_table(moved=None, removed=(), added=()):
    moved = moved or {}
    last = max((int(r["id"][1:]) for r in read_rows()), default=0)
    lines = TABLE.read_text().splitlines() if TABLE.exists() else \
        (HEADER + "\t".join(COLUMNS)).splitlines()
    kept = []
    for line in lines:
        fields = line.split("\t")
        if not line.startswith("#") and fields[0] in moved:
            fields[3] = str(moved[fields[0]])
        if line.startswith("#") or fields[0] not in removed:
            kept.append("\t".join(fields))
    for index, row in enumerate(added, last + 1):
        row["id"] = f"m{index:02d}"
        kept.append("\t".join(str(row[c]) for c in COLUMNS))
    TABLE.write_text("\n".join(kept) + "\n")
    for key in sorted(moved):
        print(f"relocate: {key} now at line {moved[key]}")
    if removed:
        print(f"prune: removed {', '.join(sorted(removed))}")
    if added:
        print(f"{TABLE.relative_to(ROOT)}: appended {len(added)} rows, "
              f"{added[0]['id']} to {added[-1]['id']}")

def replace(removed, rows, pool=None):
    """One line of the same unit and class for every removed row, never the removed line."""
    pool = pool or candidates()
    held = [r for r in rows if r["id"] not in {g["id"] for g in removed}]
    return [row for gone in removed
            for row in pick(pool, held, gone["class"], 1, gone["unit"], 99, removed)]

def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the table.")
    parser.add_argument("--units", default="", help="units that joined later, comma-separated")
    parser.add_argument("--prune", action="store_true",
                        help="move rows whose text moved, replace rows whose text is gone")
    parser.add_argument("--files", nargs="+", default=[], help="draw rows from these RTL files only")
    parser.add_argument("--lines", default="", help="FIRST:LAST, lines of --files to draw from")
    parser.add_argument("--count", type=int, default=1, help="rows of each class drawn from --files")
    parser.add_argument("--test", default="", help="test of the rows drawn from --files")
    parser.add_argument("--classes", default="control,data", help="classes drawn from --files")
    args = parser.parse_args()
    pool, rows, moved, gone, drawn = candidates(), read_rows(), {}, [], []
    if args.prune:
        for row in rows:
            line = located(row)
            if line is None:
                gone.append(row)
            elif line != row["line"]:
                moved[row["id"]] = row["line"] = line
        drawn = replace(gone, rows, pool)
    held = [r for r in rows if r not in gone] + drawn

    # Rows for changed RTL come from the named files alone, with the file cap
    # counted among the rows of this draw.
    if args.files:
        first, _, last = args.lines.partition(":")
        for name in args.files:
            if not (ROOT / name).is_file() or pathlib.Path(name).parent != pathlib.Path("rtl") \
                    or pathlib.Path(name).name in EXCLUDED:
                sys.exit(f"draw.py: {name} is not a drawable RTL file")
        subset = [r for r in pool if r["file"] in args.files
                  and int(first or 0) <= r["line"] <= int(last or 10**9)]
        fresh = []
        for klass in args.classes.split(","):
            drawn += pick(subset, fresh, klass, args.count, None, 99, held)
        for row in fresh:
            row["test"] = args.test or row["test"]

    # later units: one line of each class per unit, from its own files
    for unit in filter(None, args.units.split(",")):
        held_unit = [r for r in held if r["unit"] == unit]
        for klass in PER_CLASS:
            count = 1 - sum(r["class"] == klass for r in held_unit)
            drawn += pick(pool, held_unit, klass, max(0, count), unit, 99)
    if not args.units and not args.files:
        for klass, count in PER_CLASS.items():
            drawn += pick(pool, held, klass, max(0, count - sum(r["class"] == klass for r in held)))

    if moved or gone or drawn or not TABLE.exists():
        edit_table(moved, {r["id"] for r in gone}, drawn)
    else:
        print(f"{TABLE.relative_to(ROOT)}: {len(rows)} rows, nothing to add")

if __name__ == "__main__":
    main()
