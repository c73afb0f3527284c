#!/usr/bin/env python3

import argparse
import collections
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import klayout.db as kdb

PLATFORM = "ihp-sg13g2"


class CheckError(Exception):
    pass


# KIT PATHS
def kit_paths():
    pdk_root = os.environ.get("PDK_ROOT")
    flow_home = os.environ.get("FLOW_HOME")
    if not pdk_root or not flow_home:
        raise CheckError("PDK_ROOT and FLOW_HOME must be set")
    kit = Path(pdk_root) / PLATFORM
    paths = {
        "klayout": kit / "libs.tech" / "klayout",
        "drc": kit / "libs.tech" / "klayout" / "tech" / "drc" / "run_drc.py",
        "lvs": kit / "libs.tech" / "klayout" / "tech" / "lvs" / "run_lvs.py",
        "filler": kit / "libs.tech" / "klayout" / "tech" / "scripts" / "filler.py",
        "cell_cdl": kit / "libs.ref" / "sg13g2_stdcell" / "cdl" / "sg13g2_stdcell.cdl",
        "sram": kit / "libs.ref" / "sg13g2_sram",
        "tech_lef": Path(flow_home) / "platforms" / PLATFORM / "lef" / "sg13g2_tech.lef",
        "cell_lef": Path(flow_home) / "platforms" / PLATFORM / "lef" / "sg13g2_stdcell.lef",
    }
    for name, path in paths.items():
        if not path.exists():
            raise CheckError(f"missing {name}: {path}")
    for tool in ("klayout", "openroad"):
        if shutil.which(tool) is None:
            raise CheckError(f"missing tool: {tool}")
    return paths


class Job:
    def __init__(self, command, log_path, env=None):
        self.log_path = log_path
        self.start = time.monotonic()
        self.end = None
        self.log = open(log_path, "w")
        self.process = subprocess.Popen(command, stdout=self.log, stderr=subprocess.STDOUT,
                                        env=env, start_new_session=True)
        self.watcher = threading.Thread(target=self.watch, daemon=True)
        self.watcher.start()

    def watch(self):
        self.process.wait()
        self.end = time.monotonic()

    def running(self):
        return self.end is None

    def wait(self, timeout):
        self.watcher.join(max(1.0, timeout - (time.monotonic() - self.start)))
        self.log.close()
        if self.end is None:
            self.stop()
            raise CheckError(f"time-out after {timeout} s, see {self.log_path}")
        return self.process.returncode, self.end - self.start

    def stop(self):
        if self.process.poll() is None:
            os.killpg(self.process.pid, signal.SIGTERM)
            self.process.wait()
        self.log.close()


def run_logged(command, log_path, timeout, env=None):
    return Job(command, log_path, env=env).wait(timeout)


# METAL FILL
EDGE_SEAL = (39, 0)
BOUNDARY = (189, 4)
FILL_INSET_UM = 1.0


def frame_layout(gds, framed, unit):
    # The kit's filler fills only the hole of a seal ring, which a unit does not have. A frame
    # on the seal ring layer is drawn around the die for the fill and taken out again after it.
    layout = kdb.Layout()
    layout.read(str(gds))
    top = layout.cell(unit)
    if top is None:
        raise CheckError(f"no cell {unit} in {gds}")
    boundary = layout.find_layer(*BOUNDARY)
    die = top.bbox_per_layer(boundary) if boundary is not None else top.bbox()
    if die.empty():
        die = top.bbox()
    seal = layout.find_layer(*EDGE_SEAL)
    if seal is not None and not top.bbox_per_layer(seal).empty():
        raise CheckError(f"{gds} holds seal ring shapes of its own")
    inset = int(round(FILL_INSET_UM / layout.dbu))
    outer = kdb.Region(die.enlarged(10 * inset, 10 * inset))
    frame = outer - kdb.Region(die.enlarged(-inset, -inset))
    top.shapes(layout.layer(*EDGE_SEAL)).insert(frame)
    layout.write(str(framed))


def unframe_layout(framed, filled, unit):
    layout = kdb.Layout()
    layout.read(str(framed))
    top = layout.cell(unit)
    top.shapes(layout.layer(*EDGE_SEAL)).clear()
    layout.write(str(filled))


def insert_fill(paths, gds, filled, unit, log_path, timeout):
    framed = filled.with_name(f"{unit}_framed.gds")
    framed_filled = filled.with_name(f"{unit}_framed_filled.gds")
    frame_layout(gds, framed, unit)
    env = dict(os.environ, KLAYOUT_PATH=str(paths["klayout"]), PDK=PLATFORM)
    status, seconds = run_logged(
        ["klayout", "-n", "sg13g2", "-zz", "-r", str(paths["filler"]),
         "-rd", f"output_file={framed_filled}", str(framed)], log_path, timeout, env=env)
    if status != 0 or not framed_filled.is_file():
        raise CheckError(f"metal fill failed (exit {status}), see {log_path}")
    unframe_layout(framed_filled, filled, unit)
    framed.unlink()
    framed_filled.unlink()
    return seconds


# DRC
def marker_location(item):
    value = item.find("values/value")
    if value is None or not value.text:
        return "?"
    numbers = re.findall(r"-?\d+(?:\.\d+)?", value.text.split(":", 1)[-1])
    if len(numbers) < 2:
        return "?"
    return f"({float(numbers[0]):.2f}, {float(numbers[1]):.2f})"


def read_drc_report(report):
    try:
        root = ElementTree.parse(report).getroot()
    except ElementTree.ParseError as error:
        raise CheckError(f"unreadable DRC report {report}: {error}")
    if root.find("categories") is None or root.find("items") is None:
        raise CheckError(f"DRC report {report} has no categories or items")
    markers = collections.defaultdict(set)
    where = {}
    for item in root.find("items"):
        category = item.findtext("category", "").strip().strip("'")
        if not category:
            raise CheckError(f"DRC report {report}: marker without a rule")
        values = tuple(value.text or "" for value in item.iterfind("values/value"))
        markers[category].add((item.findtext("cell", ""), values))
        where.setdefault(category, marker_location(item))
    return markers, where


# The deck runs as three single-thread jobs. Split by table, as the kit's runner does on several
# cores, every table would derive the layers again. The extra rules take longest, so they get a
# job of their own, which repeats the forbidden and pin tables of the main job. A marker found by
# two jobs is counted once.
DRC_RUNS = {
    "extra": (["--no_feol", "--no_beol", "--no_density", "--no_offgrid", "--no_angle"],
              ["main", "sg13g2_maximal"], "full"),
    "main": (["--no_density", "--disable_extra_rules"], ["main"], "main"),
    "density": (["--density_only"], ["density"], "density"),
}


def drc_command(paths, gds, unit, run_dir, options):
    return [sys.executable, str(paths["drc"]), f"--path={gds}", f"--topcell={unit}",
            f"--run_dir={run_dir}", "--mp=1", "--density_thr=1", *options]


def read_drc_run(name, job, gds, unit, run_dir, timeout):
    status, seconds = job.wait(timeout)
    text = job.log_path.read_text(errors="replace")
    if "Traceback" in text or "generated an exception" in text:
        raise CheckError(f"DRC run {name} crashed, see {job.log_path}")
    if status not in (0, 1):
        raise CheckError(f"DRC run {name} exit {status}, see {job.log_path}")
    _, tables, report_name = DRC_RUNS[name]
    prefix = f"{Path(gds).stem}_{unit}"
    missing = [table for table in tables if not (run_dir / f"{prefix}_{table}.log").is_file()]
    if missing:
        raise CheckError(f"DRC run {name} left no log for {' '.join(missing)}")
    report = run_dir / f"{prefix}_{report_name}.lyrdb"
    if not report.is_file():
        raise CheckError(f"DRC run {name} left no report {report}")
    markers, where = read_drc_report(report)
    if (status == 1) != bool(markers):
        raise CheckError(f"DRC run {name} exit {status} disagrees with {report}")
    return markers, where, seconds


# LVS NETLIST
CDL_TCL = """\
foreach lef $::env(PHYSICAL_LEFS) {{ read_lef $lef }}
read_def {def_file}
write_cdl -include_fillers -masters $::env(PHYSICAL_MASTERS) {cdl_file}
"""


def def_masters(def_file):
    masters = set()
    inside = False
    with open(def_file) as handle:
        for line in handle:
            if line.startswith("COMPONENTS"):
                inside = True
            elif line.startswith("END COMPONENTS"):
                break
            elif inside:
                match = re.match(r"\s*-\s+\S+\s+(\S+)", line)
                if match:
                    masters.add(match.group(1))
    if not masters:
        raise CheckError(f"no components in {def_file}")
    return masters


def verilog_instances(verilog):
    instances = {}
    pattern = re.compile(r"^\s*(sg13g2_\w+|RM_IHPSG13_\w+)\s+(\\\S+|\S+)\s*\(")
    with open(verilog) as handle:
        for line in handle:
            match = pattern.match(line)
            if match:
                instances[match.group(2).lstrip("\\")] = match.group(1)
    if not instances:
        raise CheckError(f"no cell instances in {verilog}")
    return instances


def unescape_cdl(text):
    # Escaped names become plain ones so that no reader splits or merges them. A plain name that
    # was already taken would join two nets, so that stops the check.
    tokens = set(re.findall(r"\S+", text))
    renamed = {token: token.replace("\\", "") for token in tokens if "\\" in token}
    clashes = sorted(name for name in renamed.values() if name in tokens)
    if clashes or len(set(renamed.values())) != len(renamed):
        raise CheckError(f"escaped names clash after renaming: {' '.join(clashes[:5])}")
    return text.replace("\\", "")


def write_netlist(paths, results, unit, out_dir):
    def_file = results / "6_final.def"
    verilog = results / "6_final.v"
    for path in (def_file, verilog):
        if not path.is_file():
            raise CheckError(f"missing {path}")
    macros = sorted(name for name in def_masters(def_file) if name.startswith("RM_IHPSG13_"))
    lefs = [paths["tech_lef"], paths["cell_lef"]]
    masters = [paths["cell_cdl"]]
    for macro in macros:
        lef = paths["sram"] / "lef" / f"{macro}.lef"
        cdl = paths["sram"] / "cdl" / f"{macro}.cdl"
        for path in (lef, cdl):
            if not path.is_file():
                raise CheckError(f"missing macro view {path}")
        lefs.append(lef)
        masters.append(cdl)

    raw = out_dir / f"{unit}_routed.cdl"
    script = out_dir / "write_cdl.tcl"
    script.write_text(CDL_TCL.format(def_file=def_file, cdl_file=raw))
    env = dict(os.environ, PHYSICAL_LEFS=" ".join(map(str, lefs)),
               PHYSICAL_MASTERS=" ".join(map(str, masters)))
    status, _ = run_logged(["openroad", "-no_init", "-no_splash", "-exit", str(script)],
                           out_dir / "write_cdl.log", 600, env=env)
    if status != 0 or not raw.is_file():
        raise CheckError(f"CDL not written (exit {status}), see {out_dir / 'write_cdl.log'}")
    text = unescape_cdl(raw.read_text())

    # The CDL comes from the routed DEF, so its logic cells must be those of the proved netlist.
    # The routed netlist leaves out fill, decap and antenna diode cells.
    routed = {}
    for card in text.replace("\n+", " ").splitlines():
        words = card.split()
        if words and words[0].startswith("X"):
            routed[words[0][1:]] = words[-1]
    logic = {name: master for name, master in routed.items()
             if not re.match(r"sg13g2_(fill_|decap_|antennanp$)", master)}
    expected = {name.replace("\\", ""): master
                for name, master in verilog_instances(verilog).items()}
    if logic != expected:
        extra = sorted(set(logic.items()) ^ set(expected.items()))
        raise CheckError(f"CDL and routed netlist differ in {len(extra)} cells, "
                         f"first {extra[0][0]} {extra[0][1]}")

    netlist = out_dir / f"{unit}.cdl"
    parts = [text] + [Path(master).read_text(errors="replace") for master in masters]
    netlist.write_text("\n".join(parts))
    return netlist, macros


# LVS
STATUS_NAMES = {
    kdb.NetlistCrossReference.NoMatch: "no match",
    kdb.NetlistCrossReference.Mismatch: "mismatch",
    kdb.NetlistCrossReference.Skipped: "skipped",
    kdb.NetlistCrossReference.None_: "not compared",
}


def read_lvs_report(lvsdb):
    database = kdb.LayoutVsSchematic()
    try:
        database.read(str(lvsdb))
    except RuntimeError as error:
        raise CheckError(f"unreadable LVS report {lvsdb}: {error}")
    xref = database.xref()
    if xref is None:
        raise CheckError(f"LVS report {lvsdb} holds no comparison")
    match = (kdb.NetlistCrossReference.Match, kdb.NetlistCrossReference.MatchWithWarning)
    misses = collections.Counter()
    examples = []
    circuits = 0
    for pair in xref.each_circuit_pair():
        circuits += 1
        layout, schematic = pair.first(), pair.second()
        name = (layout or schematic).name
        if pair.status() in match:
            continue
        misses["circuits"] += 1
        if layout is None or schematic is None:
            examples.append(f"circuit {name} only in {'schematic' if layout is None else 'layout'}")
            continue
        examples.append(f"circuit {name} {STATUS_NAMES.get(pair.status(), pair.status())}")
        for kind, walk in (("nets", xref.each_net_pair), ("devices", xref.each_device_pair),
                           ("pins", xref.each_pin_pair),
                           ("subcircuits", xref.each_subcircuit_pair)):
            shown = 0
            for item in walk(pair):
                if item.status() not in match:
                    misses[kind] += 1
                    if shown < 3:
                        shown += 1
                        side = item.second() or item.first()
                        label = side.expanded_name() if hasattr(side, "expanded_name") else side.name
                        examples.append(f"{kind[:-1]} {label} in {name}")
    if circuits == 0:
        raise CheckError(f"LVS report {lvsdb} compares no circuit")
    return misses, examples


def flatten_vias(gds, flat, unit):
    # The deck's net purge grows far faster than the number of via cell instances (27 minutes
    # on fv_config), so the via cells are flattened into the top cell of a copy first. The
    # geometry stays the same.
    layout = kdb.Layout()
    layout.read(str(gds))
    top = layout.cell(unit)
    if top is None:
        raise CheckError(f"no cell {unit} in {gds}")
    vias = [index for index in top.each_child_cell()
            if layout.cell(index).name.startswith("VIA_")]
    if not vias:
        raise CheckError(f"no via cells in {gds}")
    for layer in layout.layer_indexes():
        shapes = top.begin_shapes_rec(layer)
        shapes.unselect_all_cells()
        shapes.select_cells(vias)
        top.shapes(layer).insert(kdb.Region(shapes))
    layout.delete_cells(vias)
    layout.write(str(flat))


def start_lvs(paths, gds, netlist, unit, run_dir):
    return Job([sys.executable, str(paths["lvs"]), f"--layout={gds}", f"--netlist={netlist}",
                f"--topcell={unit}", f"--run_dir={run_dir}", "--run_mode=deep"],
               run_dir.parent / "lvs.log")


def finish_lvs(job, gds, run_dir, timeout):
    status, seconds = job.wait(timeout)
    layout_log = run_dir / f"{Path(gds).stem}.log"
    text = layout_log.read_text(errors="replace") if layout_log.is_file() else ""
    said_match = "Congratulations! Netlists match." in text
    said_mismatch = "Netlists don't match" in text
    if said_match == said_mismatch:
        raise CheckError(f"LVS gave no verdict (exit {status}), see {job.log_path}")
    reports = sorted(run_dir.glob("*.lvsdb"))
    if len(reports) != 1:
        raise CheckError(f"no LVS report in {run_dir}")
    misses, examples = read_lvs_report(reports[0])
    if said_match and (status != 0 or misses):
        raise CheckError(f"LVS said match but exit {status} and {sum(misses.values())} "
                         "mismatches in its report")
    if said_mismatch and not misses:
        raise CheckError(f"LVS said mismatch but its report lists none, see {layout_log}")
    return misses, examples, seconds


# ONE UNIT
def wait_for_slot(jobs, limit):
    while sum(job.running() for job in jobs) >= limit:
        time.sleep(2)


def check_unit(paths, unit_dir, args):
    unit = unit_dir.name
    results = unit_dir / "flow" / "results" / PLATFORM / unit / "base"
    gds = results / "6_final.gds"
    if not gds.is_file():
        raise CheckError(f"missing {gds}")
    out_dir = unit_dir / "physical"
    shutil.rmtree(out_dir, ignore_errors=True)
    out_dir.mkdir(parents=True)
    summary = {"unit": unit}

    # LVS starts first and the fill and DRC jobs follow, each on one thread.
    netlist, summary["macros"] = write_netlist(paths, results, unit, out_dir)
    lvs_dir = out_dir / "lvs"
    lvs_dir.mkdir()
    lvs_gds = out_dir / f"{unit}_flat_vias.gds"
    flatten_vias(gds, lvs_gds, unit)
    lvs_job = start_lvs(paths, lvs_gds, netlist, unit, lvs_dir)
    jobs = [lvs_job]
    try:
        # Units carry no metal fill, so the DRC runs on a filled copy.
        drc_gds = gds
        summary["fill_s"] = 0.0
        if args.fill:
            wait_for_slot(jobs, args.jobs)
            drc_gds = out_dir / f"{unit}_filled.gds"
            summary["fill_s"] = insert_fill(paths, gds, drc_gds, unit, out_dir / "fill.log",
                                            args.timeout)
        drc_jobs = {}
        for name, (options, _, _) in DRC_RUNS.items():
            wait_for_slot(jobs, args.jobs)
            run_dir = out_dir / "drc" / name
            run_dir.mkdir(parents=True)
            drc_jobs[name] = Job(drc_command(paths, drc_gds, unit, run_dir, options),
                                 out_dir / "drc" / f"{name}.log")
            jobs.append(drc_jobs[name])

        runs = {name: read_drc_run(name, job, drc_gds, unit, out_dir / "drc" / name, args.timeout)
                for name, job in drc_jobs.items()}
        markers = collections.defaultdict(set)
        where = {}
        for run_markers, run_where, _ in runs.values():
            for rule, found in run_markers.items():
                markers[rule] |= found
                where.setdefault(rule, run_where[rule])
        counts = collections.Counter({rule: len(found) for rule, found in markers.items()})
        drc_start = min(job.start for job in drc_jobs.values())
        drc_end = max(job.start + runs[name][2] for name, job in drc_jobs.items())
        summary["drc_s"] = summary["fill_s"] + drc_end - drc_start
        summary["drc"] = counts
        misses, examples, summary["lvs_s"] = finish_lvs(lvs_job, lvs_gds, lvs_dir, args.timeout)
        summary["lvs"] = misses
    finally:
        for job in jobs:
            job.stop()

    lines = [f"unit {unit}", f"fill {'yes' if args.fill else 'no'}",
             f"macros {' '.join(summary['macros']) or '-'}",
             f"fill_s {summary['fill_s']:.0f}", f"drc_s {summary['drc_s']:.0f}",
             f"lvs_s {summary['lvs_s']:.0f}"]
    lines += [f"drc {rule} {count} {where[rule]}" for rule, count in sorted(counts.items())]
    lines += [f"lvs {kind} {count}" for kind, count in sorted(misses.items())]
    lines += [f"lvs_example {example}" for example in examples]
    lines.append(f"lvs {'match' if not misses else 'mismatch'}")
    (out_dir / "summary.txt").write_text("\n".join(lines) + "\n")
    return summary


def main():
    parser = argparse.ArgumentParser(description="DRC and LVS of laid-out units")
    parser.add_argument("unit_dirs", nargs="+", type=Path)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--no-fill", dest="fill", action="store_false")
    parser.add_argument("--timeout", type=int, default=7200)
    args = parser.parse_args()

    try:
        paths = kit_paths()
    except CheckError as error:
        print(f"FAIL: {error}")
        return 1

    failed = 0
    for unit_dir in args.unit_dirs:
        unit = unit_dir.name
        try:
            summary = check_unit(paths, unit_dir, args)
        except (CheckError, OSError) as error:
            print(f"FAIL {unit}: {error}")
            failed += 1
            continue
        drc_total = sum(summary["drc"].values())
        rules = " ".join(f"{rule}:{count}" for rule, count in sorted(summary["drc"].items()))
        lvs = "match" if not summary["lvs"] else "mismatch " + " ".join(
            f"{kind}:{count}" for kind, count in sorted(summary["lvs"].items()))
        verdict = "PASS" if drc_total == 0 and not summary["lvs"] else "FAIL"
        print(f"{verdict} {unit}: drc {drc_total} ({rules or 'clean'}) in {summary['drc_s']:.0f} s,"
              f" lvs {lvs} in {summary['lvs_s']:.0f} s")
        if verdict == "FAIL":
            failed += 1
    print(f"{len(args.unit_dirs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
