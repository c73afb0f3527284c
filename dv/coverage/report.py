import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

# Arms of a decision as Verilator 5 records them with --coverage-line. An if without an else
# and a ?: give branch points, the implicit else included. The arms of an if with an else and the
# items of a case are line points named after the arm.
ARM_LINE_POINTS = {"if", "elsif", "else", "case"}
KEY = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


class Failure(Exception):
    pass


def read_sources(path):
    sources = []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//", "-", "+")):
            sources.append(line)
    return sources


# EXCLUSIONS
# One rule a line: file pattern | block TEXT, function NAME, statement TEXT or line TEXT | reason.
# A block runs from the line holding TEXT to its matching `endif, a function from its declaration
# to its endfunction, a statement from the line holding TEXT to the end that closes the first
# begin on or after that line. A line rule takes every line holding TEXT. File patterns are
# matched with fnmatch, whose * also matches folders.
WORD = re.compile(r"\b(begin|end)\b")


def read_exclusions(path, sources):
    excluded = defaultdict(set)
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not fields[2]:
            raise Failure(f"{path}:{number}: expected 'files | kind TEXT | reason'")
        pattern, what, reason = fields
        kind, _, text = what.partition(" ")
        if kind not in ("block", "function", "statement", "line") or not text:
            raise Failure(f"{path}:{number}: unknown exclusion '{what}'")
        matched = 0
        for source in sources:
            if not fnmatch.fnmatch(source, pattern):
                continue
            lines = Path(source).read_text().splitlines()
            for index, content in enumerate(lines):
                if kind == "function":
                    if not re.search(rf"\bfunction\b.*\b{re.escape(text)}\s*\(", content):
                        continue
                elif text not in content:
                    continue
                matched += 1
                if kind == "line":
                    excluded[source].add(index + 1)
                    continue
                depth = 0
                opened = False
                for end in range(index, len(lines)):
                    directive = lines[end].strip()
                    if kind == "statement":
                        for word in WORD.findall(directive.split("//")[0]):
                            if opened or word == "begin":
                                depth += 1 if word == "begin" else -1
                                opened = True
                        if opened and depth == 0:
                            break
                        continue
                    if kind == "function":
                        if directive.startswith("endfunction"):
                            break
                        continue
                    if directive.startswith(("`ifdef", "`ifndef")):
                        depth += 1
                    elif directive.startswith("`endif"):
                        depth -= 1
                    if depth == 0:
                        break
                else:
                    raise Failure(f"{path}:{number}: no end of the {kind} at {source}:{index + 1}")
                excluded[source].update(range(index + 1, end + 2))
        if matched == 0:
            raise Failure(f"{path}:{number}: rule matches nothing, so it is stale")
        rules.append(reason)
    return excluded, rules


# VERILATOR_COVERAGE OUTPUT
def read_info(path, sources, excluded):
    lines = {source: {} for source in sources}
    current = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if line.startswith("SF:"):
            current = line[3:]
        elif line.startswith("DA:"):
            line_number, count = line[3:].split(",")[:2]
            if current in lines and int(line_number) not in excluded[current]:
                counts = lines[current]
                counts[int(line_number)] = max(counts.get(int(line_number), 0), int(count))
        elif line.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "end_of_record")) or not line:
            continue
        else:
            raise Failure(f"{path}:{number}: unparsed line '{line}'")
    return lines


def read_data(path, sources, excluded):
    branches = {source: defaultdict(int) for source in sources}
    covers = defaultdict(int)
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line:
            continue
        match = POINT.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line")
        keys = dict(KEY.findall(match.group(1)))
        count = int(match.group(2))
        kind = keys.get("t")
        if kind == "user":
            module = keys.get("page", "").removeprefix("v_user/")
            covers[f"{module}.{keys.get('o')}"] += count
            continue
        source = keys.get("f")
        if source not in branches or int(keys.get("l", 0)) in excluded[source]:
            continue
        if kind == "branch" or (kind == "line" and keys.get("o") in ARM_LINE_POINTS):
            arm = (int(keys["l"]), keys.get("n"), keys.get("o"))
            branches[source][arm] += count
    return branches, covers


# EXPECTED COVER POINTS
# Every bind in the bind list names a cover module, and every labelled cover property of that
# module is a point the data must hold. Verilator skips a bind whose target is missing, so the
# targets are checked against the RTL and the points against the data.
BIND = re.compile(r"^\s*bind\s+(\w+)\s+(\w+)\s+\w+\s*\(", re.MULTILINE)
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)


def stripped(path):
    return COMMENT.sub("", Path(path).read_text())


def modules_of(paths):
    modules = {}
    for path in paths:
        text = stripped(path)
        for name in MODULE.findall(text):
            modules[name] = text
    return modules


def expected_points(cover_list, groups):
    sources = [source for _, files in groups for source in files]
    cover_files = read_sources(cover_list)
    for path in cover_files + sources:
        if not Path(path).exists():
            raise Failure(f"missing {path}")
    covers = modules_of(cover_files)
    owner = {}
    for name, files in groups:
        for module in modules_of(files):
            owner.setdefault(module, name)
    binds = [bind for path in cover_files for bind in BIND.findall(stripped(path))]
    if not binds:
        raise Failure(f"no bind in the files of {cover_list}")
    expected = {}
    bound = set()
    for target, module in binds:
        if target not in owner:
            raise Failure(f"bind target {target} is not a module of the RTL")
        if module not in covers:
            raise Failure(f"bound module {module} is not in {cover_list}")
        labels = LABEL.findall(covers[module])
        if not labels:
            raise Failure(f"bound module {module} has no cover property")
        bound.add(module)
        for label in labels:
            expected.setdefault(f"{module}.{label}", owner[target])
    unbound = sorted(name for name, text in covers.items()
                     if LABEL.search(text) and name not in bound)
    if unbound:
        raise Failure("cover modules never bound: " + ", ".join(unbound))
    return expected


# SOURCE GROUPS
# One group per top, NAME=LIST. A file already in an earlier group is measured there only, so
# the common units count once, with the top that came first.
def read_groups(arguments):
    groups = []
    seen = set()
    for argument in arguments:
        name, _, path = argument.rpartition("=")
        files = [source for source in read_sources(path) if source not in seen]
        if not files:
            raise Failure(f"no files of its own in {path}")
        seen.update(files)
        groups.append((name or path, files))
    return groups


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return [f"{low}" if low == high else f"{low}-{high}" for low, high in spans]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--sources", action="append", required=True, metavar="[TOP=]LIST")
    parser.add_argument("--covers", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--seconds", type=int, default=0)
    arguments = parser.parse_args()

    problems = []
    runs = Path(arguments.runs).read_text().splitlines() if Path(arguments.runs).exists() else []
    failed_runs = [run for run in runs if not run.startswith("PASS")]
    if not runs:
        problems.append("no run results")
    print(f"runs: {len(runs) - len(failed_runs)} passed, {len(failed_runs)} failed")
    for run in failed_runs:
        print(f"  {run}")
        problems.append(f"run failed: {run.split(' (')[0]}")

    try:
        for path in (arguments.data, arguments.info):
            if not Path(path).exists():
                raise Failure(f"missing {path}")
        groups = read_groups(arguments.sources)
        sources = [source for _, files in groups for source in files]
        expected = expected_points(arguments.covers, groups)
        excluded, rules = read_exclusions(arguments.exclusions, sources)
        lines = read_info(arguments.info, sources, excluded)
        branches, covers = read_data(arguments.data, sources, excluded)
    except Failure as failure:
        print(f"coverage: FAIL ({failure})")
        return 1

    # FIGURES
    print(f"\n{len(sources)} RTL files, {sum(len(numbers) for numbers in excluded.values())} "
          f"source lines excluded by {len(rules)} rules")
    print(f"{'top':16} {'files':>5}  {'lines':>22}  {'branches':>22}  {'cover points':>16}")
    rows = [(name, files) for name, files in groups]
    if len(groups) > 1:
        rows.append(("total", sources))
    for name, files in rows:
        line_total = sum(len(lines[source]) for source in files)
        line_hit = sum(1 for source in files for count in lines[source].values() if count)
        branch_total = sum(len(branches[source]) for source in files)
        branch_hit = sum(1 for source in files for count in branches[source].values() if count)
        points = [point for point, owner in expected.items() if name in (owner, "total")]
        point_hit = sum(1 for point in points if covers.get(point, 0))
        line_figure = percent(line_hit, line_total)
        branch_figure = percent(branch_hit, branch_total)
        print(f"{name:16} {len(files):5}  {line_figure:6.2f}% ({line_hit:5} of {line_total:5})  "
              f"{branch_figure:6.2f}% ({branch_hit:5} of {branch_total:5})  "
              f"{point_hit:5} of {len(points):5}")
        for kind, figure, total in (("lines", line_figure, line_total),
                                    ("branches", branch_figure, branch_total)):
            if total == 0:
                problems.append(f"{name}: no {kind} in the data")
            elif figure < arguments.target:
                problems.append(f"{name}: {kind} {figure:.2f}% below {arguments.target:g}%")
    print(f"Target {arguments.target:g}% of lines and of branches for each top. A branch is one "
          "arm of an if,\nelse if, else, case item or ?: operator, the implicit else of an if "
          "without one included,\ncounted once over all instances of its module. A file of "
          "several tops counts with the first.")

    # HOLES
    print("\nfile                                       lines missed  branches missed  "
          "missed lines")
    holes = []
    for source in sources:
        missed_lines = [number for number, count in lines[source].items() if not count]
        missed_arms = [arm for arm, count in branches[source].items() if not count]
        if missed_lines or missed_arms:
            holes.append((len(missed_lines) + len(missed_arms), source, missed_lines, missed_arms))
    for _, source, missed_lines, missed_arms in sorted(holes, reverse=True):
        spans = ranges(set(missed_lines) | {arm[0] for arm in missed_arms})
        shown = ", ".join(spans[:10]) + (", ..." if len(spans) > 10 else "")
        print(f"{source:44} {len(missed_lines):5} of {len(lines[source]):<5} "
              f"{len(missed_arms):4} of {len(branches[source]):<5}  {shown}")

    # COVER POINTS
    absent_points = sorted(expected.keys() - covers.keys())
    missed_points = sorted(name for name, count in covers.items() if not count)
    print(f"\ncover points: {len(covers) - len(missed_points)} of {len(covers)} hit, "
          f"{len(expected)} expected from the binds")
    if not covers:
        problems.append("no cover points in the data")
    for name in absent_points:
        print(f"  not in the data: {name}")
    if absent_points:
        problems.append(f"cover points missing from the data: {len(absent_points)}")
    for name in missed_points:
        print(f"  not hit: {name}")
    if missed_points:
        problems.append(f"cover points not hit: {len(missed_points)}")

    if arguments.seconds:
        print(f"\nwall time {arguments.seconds} s")
    if problems:
        print("coverage: FAIL (" + "; ".join(problems) + ")")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
