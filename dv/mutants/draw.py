#!/usr/bin/env python3

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = [
    "# Deliberate one-line test bugs: each row plants a fault in a copy of the RTL to show that",
    "# the named test catches it. The shipped RTL never contains them.",
]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

# A line is control when it sits inside an always_ff or always_comb block and names a signal
# whose name holds one of these words. Every other candidate line is data. Statistics steps
# (count_steps) are data, as they never steer the flow.
CONTROL_NAMES = re.compile(
    r"\w*(state|pointer|ptr|count|credit|occupancy|phase|slot|valid|ready)\w*", re.IGNORECASE)
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|input|output|inout|typedef|import|"
    r"module|endmodule|package|endpackage|function|endfunction|task|endtask|genvar|`)\b")
# An array of a package or local type, such as "partial_t stage_nxt[STAGES];", is a declaration
# too. A changed bound there gives an unused entry, not a fault.
TYPED_ARRAY = re.compile(
    r"^\s*(?!(return|assign|else|begin|end)\b)[A-Za-z_]\w*(::[A-Za-z_]\w*)?\s+"
    r"(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)+(/\*.*?\*/\s*)?;")
IDENTIFIER_INDEX = re.compile(r"\[([A-Za-z_][A-Za-z0-9_.]*)\]")


def negate_condition(code):
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for position in range(start + 3, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                condition = code[start + 4:position]
                return code[:start] + "if (!(" + condition + "))" + code[position + 1:]
    return None


def replace_first(old, new):
    def apply(code):
        return code.replace(old, new, 1) if old in code else None
    return apply


def flip_bit(code):
    match = re.search(r"1'b[01]", code)
    if not match:
        return None
    flipped = "1'b1" if match.group(0) == "1'b0" else "1'b0"
    return code[:match.start()] + flipped + code[match.end():]


def index_off_by_one(code):
    match = IDENTIFIER_INDEX.search(code)
    if not match:
        return None
    return code[:match.start()] + "[" + match.group(1) + " + 1]" + code[match.end():]


# Fixed list of operators, in the order they are offered to the draw.
OPERATORS = [
    ("eq_to_ne", replace_first(" == ", " != ")),
    ("ne_to_eq", replace_first(" != ", " == ")),
    ("add_to_sub", replace_first(" + ", " - ")),
    ("sub_to_add", replace_first(" - ", " + ")),
    ("and_to_or", replace_first(" & ", " | ")),
    ("or_to_and", replace_first(" | ", " & ")),
    ("land_to_lor", replace_first(" && ", " || ")),
    ("lor_to_land", replace_first(" || ", " && ")),
    ("lt_to_le", replace_first(" < ", " <= ")),
    ("gt_to_ge", replace_first(" > ", " >= ")),
    ("ge_to_gt", replace_first(" >= ", " > ")),
    ("bit_flip", flip_bit),
    ("fill_flip", replace_first("'0", "'1")),
    ("negate_condition", negate_condition),
    ("index_off_by_one", index_off_by_one),
]


# Candidates: unit and common RTL of the chosen folders, without packages, the top level and the
# SRAM simulation model. Comments, declarations and assertion sections are skipped as well.
def rtl_files(folders):
    files = []
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        if path.parent.name not in folders:
            continue
        if path.name.endswith("_pkg.sv") or path.name == "fv_sram_model.sv":
            continue
        files.append(path)
    return files


def candidates(path):
    """Yield (line number, text, class, applicable operators) for each mutable line."""
    in_assertions = False
    always_depth = None
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//", 1)[0]
        stripped = code.strip()

        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            continue

        starts_block = re.search(r"\balways_(ff|comb)\b", code) is not None
        if starts_block:
            always_depth = 0
        inside = always_depth is not None
        if always_depth is not None:
            always_depth += len(re.findall(r"\bbegin\b", code))
            always_depth -= len(re.findall(r"\bend\b", code))
            if always_depth <= 0 and (not starts_block or stripped.endswith(";")):
                always_depth = None

        if not stripped or DECLARATION.match(code) or TYPED_ARRAY.match(code) or starts_block:
            continue
        applicable = [name for name, apply in OPERATORS if apply(code) is not None]
        if not applicable:
            continue
        control = inside and CONTROL_NAMES.search(code.replace("count_steps", "")) is not None
        yield number, text, "control" if control else "data", applicable


def random_source(tag, directory):
    """A file of bytes that depends on the tag alone, for shuf --random-source."""
    path = pathlib.Path(directory) / ("random-" + hashlib.sha256(tag.encode()).hexdigest()[:12])
    with open(path, "wb") as handle:
        for block in range(16384):
            handle.write(hashlib.sha256(f"{tag}/{block}".encode()).digest())
    return path


def shuffle(items, tag, directory, count=None):
    source = random_source(tag, directory)
    command = ["shuf", "--random-source", str(source)]
    if count is not None:
        command += ["-n", str(count)]
    result = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def test_for(path, unit, default_test):
    relative = str(path.relative_to(ROOT))
    lists = sorted((ROOT / "dv" / "unit" / unit).glob("tb_*.f"))
    lists += sorted(p for p in (ROOT / "dv" / "unit").glob("*/tb_*.f") if p not in lists)
    for file_list in lists:
        if relative in file_list.read_text().split():
            return f"unit/{file_list.parent.name}/{file_list.stem}/verilator"
    return default_test


def read_table(table):
    rows = []
    if table.exists():
        for line in table.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(
        description="Add rows of one-line RTL faults, drawn with shuf, to the mutant table.")
    parser.add_argument("--count", type=int, default=30, help="rows to add")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="table to extend")
    parser.add_argument("--seed", default="fairview-roc", help="names the random source")
    parser.add_argument("--folders", nargs="+", help="folders of rtl/ to draw from "
                        "(default: every folder but cluster, the readout chip's units)")
    parser.add_argument("--prefix", default="D", help="first letter of the row names")
    parser.add_argument("--default-test", default="-",
                        help="test for a line that no unit testbench reads")
    arguments = parser.parse_args()

    folders = arguments.folders or sorted(
        path.name for path in (ROOT / "rtl").iterdir() if path.is_dir() and path.name != "cluster")

    table = arguments.table.resolve()
    rows = read_table(table)
    drawn = {(row["file"], row["line"]) for row in rows}
    draw_number = len({row["id"].split("-")[0] for row in rows
                       if row["id"].startswith(arguments.prefix)}) + 1

    pool = {"control": [], "data": []}
    details = {}
    for path in rtl_files(folders):
        unit = path.parent.name
        for number, text, kind, applicable in candidates(path):
            relative = str(path.relative_to(ROOT))
            if (relative, str(number)) in drawn:
                continue
            key = f"{relative}:{number}"
            pool[kind].append(key)
            details[key] = (path, unit, relative, number, text, kind, applicable)

    wanted_control = arguments.count // 2
    with tempfile.TemporaryDirectory() as directory:
        # The readout chip's draws keep the tags they were drawn with.
        draw_name = "draw" if arguments.prefix == "D" else arguments.prefix + "draw"
        tag = f"{arguments.seed}/{draw_name}{draw_number}"
        control = shuffle(pool["control"], tag + "/control", directory, wanted_control)
        data = shuffle(pool["data"], tag + "/data", directory, arguments.count - len(control))
        if len(control) < wanted_control:
            print(f"only {len(control)} control lines to draw from", file=sys.stderr)

        added = []
        for index, key in enumerate(control + data, start=1):
            path, unit, relative, number, text, kind, applicable = details[key]
            operator = shuffle(applicable, f"{tag}/{key}", directory, 1)[0]
            apply = dict(OPERATORS)[operator]
            code, _, comment = text.partition("//")
            new_text = apply(code) + ("//" + comment if comment else "")
            added.append({
                "id": f"{arguments.prefix}{draw_number}-{index:02d}",
                "unit": unit,
                "file": relative,
                "line": str(number),
                "class": kind,
                "operator": operator,
                "old": text,
                "new": new_text,
                "test": test_for(path, unit, arguments.default_test),
                "waiver": "-",
            })

    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows + added]
    table.write_text("\n".join(lines) + "\n")
    print(f"added {len(added)} rows to {table}")


if __name__ == "__main__":
    main()
