#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


def flow_folder(unit_dir, kind):
    folders = sorted((unit_dir / "flow" / kind / "ihp-sg13g2").glob("*/base"))
    if len(folders) != 1:
        raise ValueError(f"expected one {kind} folder under {unit_dir / 'flow'}")
    return folders[0]


def read_json(path):
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    return json.loads(path.read_text())


def read_unit_checks(path):
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or words[0] == "unrouted":
            continue
        if words[0] == "slack" and len(words) == 4:
            values[("slack", words[1], words[2])] = float(words[3])
        elif words[0] == "nets" and len(words) == 3:
            values[("nets", words[1])] = int(words[2])
        elif words[0] == "die" and len(words) == 3:
            values["die"] = (float(words[1]), float(words[2]))
        else:
            raise ValueError(f"{path}: unparsed line: {line}")
    return values


def count_drc(path):
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    return len(re.findall(r"^\s*violation type:", path.read_text(), re.M))


def check_unit(unit_dir):
    unit = unit_dir.name
    logs = flow_folder(unit_dir, "logs")
    reports = flow_folder(unit_dir, "reports")
    route = read_json(logs / "5_2_route.json")
    finish = read_json(logs / "6_report.json")
    checks = read_unit_checks(reports / "6_unit_checks.rpt")
    wall = (unit_dir / "wall.txt").read_text().split()[1] if (unit_dir / "wall.txt").is_file() else "?"

    row = {"unit": unit, "wall_s": wall}
    misses = []

    for key in ("detailedroute__route__drc_errors", "finish__design__instance__count__stdcell"):
        if key not in route and key not in finish:
            raise ValueError(f"{unit}: metric {key} missing")
    row["cells"] = finish["finish__design__instance__count__stdcell"]
    row["macros"] = finish.get("finish__design__instance__count__macros", 0)
    if "die" not in checks:
        raise ValueError(f"{unit}: die size missing")
    row["die"] = "{:.0f} x {:.0f}".format(*checks["die"])

    drc = route["detailedroute__route__drc_errors"]
    drc_listed = count_drc(reports / "5_route_drc.rpt")
    row["drc"] = max(drc, drc_listed)
    if row["drc"] != 0:
        misses.append(f"{row['drc']} router DRC violations")

    for key in (("nets", "signal"), ("nets", "unrouted")):
        if key not in checks:
            raise ValueError(f"{unit}: {' '.join(key)} missing")
    row["unrouted"] = checks[("nets", "unrouted")]
    if checks[("nets", "signal")] == 0:
        misses.append("no signal nets")
    if row["unrouted"] != 0:
        misses.append(f"{row['unrouted']} unrouted nets")

    drv_keys = ("finish__timing__drv__max_slew", "finish__timing__drv__max_cap",
                "finish__timing__drv__max_fanout")
    for key in drv_keys:
        if key not in finish:
            raise ValueError(f"{unit}: metric {key} missing")
    row["drv"] = sum(finish[key] for key in drv_keys)
    if row["drv"] != 0:
        misses.append(f"{row['drv']} slew, capacitance or fanout violations")

    equivalence = unit_dir / "equivalence.txt"
    if not equivalence.is_file():
        raise ValueError(f"missing report {equivalence}")
    row["equivalent"] = "yes" if equivalence.read_text().strip() == "equivalent" else "no"
    if row["equivalent"] != "yes":
        misses.append("routed netlist not proved equal to the RTL")

    for corner in CORNERS:
        for check in ("setup", "hold"):
            key = ("slack", corner, check)
            if key not in checks:
                raise ValueError(f"{unit}: {check} slack at {corner} missing")
            slack = checks[key]
            row[f"{check}_{corner}"] = f"{slack:.3f}"
            if slack < 0:
                misses.append(f"{check} slack {slack:.3f} ns at {corner}")
    return row, misses


def main():
    if len(sys.argv) < 2:
        print("usage: check_layout.py UNIT_DIR..", file=sys.stderr)
        return 2
    columns = ("unit", "cells", "macros", "die", "unrouted", "drc", "drv", "setup_slow", "hold_slow",
               "setup_fast", "hold_fast", "equivalent", "wall_s")
    print(" ".join(f"{name:>12}" for name in columns))
    failed = 0
    for name in sys.argv[1:]:
        unit_dir = Path(name)
        try:
            row, misses = check_unit(unit_dir)
        except (ValueError, OSError, KeyError, json.JSONDecodeError) as error:
            print(f"FAIL {unit_dir.name}: {error}")
            failed += 1
            continue
        print(" ".join(f"{str(row[name]):>12}" for name in columns))
        if misses:
            print(f"FAIL {row['unit']}: " + ", ".join(misses))
            failed += 1
    passed = len(sys.argv) - 1 - failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
