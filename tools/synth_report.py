#!/usr/bin/env python3
# =============================================================================
# synth_report.py : summary of one gatesyn run, strict parse
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


# =============================================================================
# Readers
# =============================================================================

def read_text(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path}: empty")
    return text


def parse_results(text):
    patterns = {
        "cells":      r"^cells\s+(\d+)\s*$",
        "registers":  r"^registers\s+(\d+)\s*$",
        "area":       r"^area\s+([-\d.]+)\s*$",
        "wns":        r"^worst slack\s+([-\d.]+|none)\s*$",
        "tns":        r"^total negative slack\s+([-\d.]+)\s*$",
    }
    results = {}
    for key, pattern in patterns.items():
        match = re.search(pattern, text, re.M)
        if not match:
            raise ReportError(f"results: no '{key}' line")
        value = match.group(1)
        if key == "wns" and value == "none":
            raise ReportError("results: no timed path")
        results[key] = int(value) if key in ("cells", "registers") else float(value)
    results["worst"] = results["wns"]
    results["wns"] = min(results["wns"], 0.0)
    return results


def parse_estimate(log):
    match = re.search(r"\[FLOW-040\].*?the clock of (\d+) ps is "
                      r"(met with (\d+) ps to spare|missed by (\d+) ps)", log)
    if not match:
        raise ReportError("log: no layout estimate (FLOW-040) of the clock")
    if match.group(3) is not None:
        return float(match.group(3))
    return -float(match.group(4))


def parse_cells(text):
    """Own cell count, area, sequential area, macros and kept submodules of
    every module section."""
    modules = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name, _, body = block.partition(" ===")
        total = re.search(r"^\s*(\d+)\s+([\d.]+)\s+cells\s*$", body, re.M)
        if not total:
            raise ReportError(f"cells: no total for module {name}")
        macros = {}
        for count, area, cell in re.findall(
                r"^\s*(\d+)\s+([\d.]+)\s+(fake\w+)\s*$", body, re.M):
            macros[cell] = {"count": int(count), "area": float(area)}
        children = {}
        lines = body.splitlines()
        for index, line in enumerate(lines):
            if re.match(r"^\s*\d+\s+-\s+submodules\s*$", line):
                for child in lines[index + 1:]:
                    match = re.match(r"^\s*(\d+)\s+-\s+(\S+)\s*$", child)
                    if not match:
                        break
                    children[match.group(2)] = int(match.group(1))
        sequential = re.search(r"used for sequential elements: ([\d.]+)", body)
        area = float(total.group(2))
        modules[name] = {
            "cells": int(total.group(1)),
            "area": area,
            "logic_area": area - sum(macro["area"] for macro in macros.values()),
            "sequential_area": float(sequential.group(1)) if sequential else None,
            "macros": macros,
            "children": children,
        }
    if "design hierarchy" not in modules:
        raise ReportError("cells: no design hierarchy section")
    return modules


def module_totals(modules, name, seen=()):
    """Cells, area and macros of a module with its kept submodules."""
    if name not in modules:
        raise ReportError(f"cells: no section for module {name}")
    if name in seen:
        raise ReportError(f"cells: module {name} contains itself")
    own = modules[name]
    totals = {
        "cells": own["cells"],
        "area": own["area"],
        "logic_area": own["logic_area"],
        "macros": {kind: dict(macro) for kind, macro in own["macros"].items()},
    }
    for child, count in own["children"].items():
        inner = module_totals(modules, child, seen + (name,))
        totals["cells"] += count * inner["cells"]
        totals["area"] += count * inner["area"]
        totals["logic_area"] += count * inner["logic_area"]
        for kind, macro in inner["macros"].items():
            entry = totals["macros"].setdefault(kind, {"count": 0, "area": 0.0})
            entry["count"] += count * macro["count"]
            entry["area"] += count * macro["area"]
    return totals


def parse_registers(text):
    """Register count of the design and of each named instance."""
    counts = {}
    for line in text.splitlines():
        match = re.match(r"^(\S+) (\d+)$", line.strip())
        if not match:
            raise ReportError(f"registers: unparsed line '{line}'")
        counts[match.group(1)] = int(match.group(2))
    if "all" not in counts:
        raise ReportError("registers: no 'all' line")
    return counts


def parse_hold(text):
    """Worst and total hold slack and failing endpoints from the timer."""
    patterns = {
        "worst": r"^worst slack min ([-\d.]+)\s*$",
        "total": r"^tns min ([-\d.]+)\s*$",
        "failing": r"^failing endpoints min (\d+)\s*$",
    }
    hold = {}
    for key, pattern in patterns.items():
        match = re.search(pattern, text, re.M)
        if not match:
            raise ReportError(f"hold: no '{key}' line")
        hold[key] = int(match.group(1)) if key == "failing" else float(match.group(1))
    return hold


def parse_timer_paths(text, name):
    """Start point, end point and slack of each path of a timer report."""
    paths = []
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.M):
        if not block.startswith("Startpoint: "):
            continue
        start = re.match(r"Startpoint: (\S+)", block)
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        slack = re.search(r"^\s*([-\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not start or not end or not slack:
            raise ReportError(f"{name}: unparsed path '{block.splitlines()[0]}'")
        paths.append({"start": start.group(1), "end": end.group(1),
                      "slack": float(slack.group(1))})
    if not paths:
        raise ReportError(f"{name}: no path")
    return sorted(paths, key=lambda path: path["slack"])


def parse_paths(text):
    """Endpoint, start point, slack and logic depth of each full path."""
    paths = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.M):
        if not block.startswith("Endpoint "):
            continue
        head = re.match(r"Endpoint (\S+), slack ([-\d.]+)", block)
        start = re.search(r"^Startpoint (\S+), (rising|falling) edge of (\S+)", block, re.M)
        if not head or not start:
            raise ReportError(f"paths: unparsed path '{block.splitlines()[0]}'")
        instances = []
        for pin in re.findall(r"^\s*[-\d.]+\s+[-\d.]+\s+[v^]?\s*\d+\s+[-\d.]+\s+[-\d.]+\s+(\S+) -> ",
                              block, re.M):
            instance = pin.rsplit("/", 1)[0]
            if not instances or instances[-1] != instance:
                instances.append(instance)
        if not instances:
            raise ReportError(f"paths: no cells on the path to {head.group(1)}")
        start_point = start.group(1)
        if start_point.endswith(("/CLK", "/CK")):
            start_point = start_point.rsplit("/", 1)[0]
        paths.append({
            "end": head.group(1),
            "slack": float(head.group(2)),
            "start": start_point,
            "clock": start.group(3),
            "depth": len(instances) - 1,
        })
    return paths


def parse_estimate_paths(text):
    """Register and port paths of the layout estimate, with cell depth."""
    paths = []
    for block in re.split(r"^(?=Path from )", text, flags=re.M):
        if not block.startswith("Path from "):
            continue
        head = re.match(r"Path from (\S+) to (\S+): .*slack ([-\d.]+)", block)
        if not head:
            raise ReportError(f"estimate: unparsed path '{block.splitlines()[0]}'")
        body = block.split("\n\n", 1)[0]
        rows = re.findall(r"^\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+", body, re.M)
        start = head.group(1)
        if start.endswith(("/QN", "/Q")):
            start = start.rsplit("/", 1)[0]
        paths.append({
            "start": start,
            "end": head.group(2),
            "slack": float(head.group(3)),
            "depth": max(len(rows) - 1, 0),
        })
    if not paths:
        raise ReportError("estimate: no path")
    return paths


# =============================================================================
# Summary
# =============================================================================

def summarize(folder, build, units, parts, crossing):
    log = read_text(folder, "synth.log")
    if not (folder / "netlist.v").is_file():
        raise ReportError(f"{folder / 'netlist.v'}: missing")
    refused = re.findall(r"^.*\[SDC-\d+\].*$", log, re.M)
    if refused:
        raise ReportError(f"log: constraint not applied: {refused[0].strip()}")
    summary = {"build": build, "folder": str(folder)}
    summary["results"] = parse_results(read_text(folder, "results.rpt"))
    summary["results"]["estimate_slack"] = parse_estimate(log)
    summary["estimate_paths"] = parse_estimate_paths(read_text(folder, "estimate.rpt"))

    modules = parse_cells(read_text(folder, "cells.rpt"))
    registers = parse_registers(read_text(folder, "registers.rpt"))
    summary["units"] = []
    for pair in units:
        instance, _, module = pair.partition(":")
        if module not in modules:
            raise ReportError(f"cells: no section for {instance} ({module})")
        if instance not in registers:
            raise ReportError(f"registers: no line for {instance}")
        entry = {"instance": instance, "module": module, "registers": registers[instance]}
        entry.update(module_totals(modules, module))
        summary["units"].append(entry)
    summary["parts"] = []
    for pair in parts:
        instance, _, module = pair.partition(":")
        if module not in modules:
            raise ReportError(f"cells: no section for {instance} ({module})")
        if instance not in registers:
            raise ReportError(f"registers: no line for {instance}")
        if modules[module]["sequential_area"] is None:
            raise ReportError(f"cells: no sequential area for {instance} ({module})")
        entry = {"instance": instance, "module": module, "registers": registers[instance],
                 "sequential_area": modules[module]["sequential_area"]}
        entry.update(module_totals(modules, module))
        summary["parts"].append(entry)
    summary["macros"] = modules["design hierarchy"]["macros"]
    if not summary["macros"]:
        raise ReportError("cells: no macro in the design hierarchy")

    paths = parse_paths(read_text(folder, "paths.rpt"))
    if not paths:
        raise ReportError("paths: no path")
    summary["paths"] = paths[:20]

    summary["unit_paths"] = {}
    for pair in units:
        instance = pair.partition(":")[0]
        unit_paths = parse_paths(read_text(folder, f"paths_{instance}.rpt"))
        if not unit_paths:
            raise ReportError(f"paths_{instance}: no path")
        for path in unit_paths:
            if not path["end"].startswith(instance + "/"):
                raise ReportError(f"paths_{instance}: endpoint {path['end']} lies outside the unit")
        summary["unit_paths"][instance] = unit_paths

    reset_paths = parse_paths(read_text(folder, "paths_resets.rpt"))
    if not reset_paths:
        raise ReportError("paths_resets: no path from a reset input")
    summary["reset_paths"] = sorted(reset_paths, key=lambda path: path["slack"])

    hold = parse_hold(read_text(folder, "hold.rpt"))
    for group in ("paths", "registers", "macros", "inputs", "outputs", "resets"):
        paths = parse_timer_paths(read_text(folder, f"hold_{group}.rpt"), f"hold_{group}")
        hold[group] = paths[:20]
    summary["hold"] = hold

    if crossing:
        crossings = parse_paths(read_text(folder, "crossings.rpt"))
        if not crossings:
            raise ReportError("crossings: no path between the clocks")
        summary["crossings"] = crossings
    return summary


def short(name, width=60):
    return name if len(name) <= width else "..." + name[-(width - 3):]


def print_summary(summary):
    results = summary["results"]
    print(f"== {summary['build']} ==")
    print(f"  cells                {results['cells']}")
    print(f"  registers            {results['registers']}")
    print(f"  area (um2)           {results['area']:.1f}")
    print(f"  worst netlist (ps)   {results['worst']:.1f}")
    print(f"  WNS netlist (ps)     {results['wns']:.1f}")
    print(f"  TNS netlist (ps)     {results['tns']:.1f}")
    print(f"  slack estimate (ps)  {results['estimate_slack']:.1f}")
    print()
    hold = summary["hold"]
    print("  hold, fast corner, ideal clocks")
    print(f"  WHS netlist (ps)     {hold['worst']:.1f}")
    print(f"  THS netlist (ps)     {hold['total']:.1f}")
    print(f"  failing endpoints    {hold['failing']}")
    for group in ("registers", "macros", "inputs", "outputs", "resets"):
        path = hold[group][0]
        print(f"  worst {group:<10} {path['slack']:>9.1f}  "
              f"{short(path['start'], 40)} -> {short(path['end'], 40)}")
    print()
    print(f"  {'unit':<10} {'module':<16} {'cells':>8} {'registers':>9} {'area um2':>10} "
          f"{'logic um2':>10} {'macros':>6} {'worst ps':>9} {'depth':>5}")
    for unit in summary["units"]:
        worst = summary["unit_paths"][unit["instance"]][0]
        macros = sum(macro["count"] for macro in unit["macros"].values())
        print(f"  {unit['instance']:<10} {unit['module']:<16} {unit['cells']:>8} "
              f"{unit['registers']:>9} {unit['area']:>10.1f} {unit['logic_area']:>10.1f} "
              f"{macros:>6} {worst['slack']:>9.1f} {worst['depth']:>5}")
    print()
    if summary["parts"]:
        print(f"  {'part':<16} {'module':<16} {'cells':>8} {'registers':>9} {'area um2':>10} "
              f"{'register um2':>12}")
        for part in summary["parts"]:
            print(f"  {part['instance']:<16} {part['module']:<16} {part['cells']:>8} "
                  f"{part['registers']:>9} {part['area']:>10.1f} {part['sequential_area']:>12.1f}")
        print()
    print(f"  {'macro':<22} {'count':>6} {'area um2':>12}")
    for kind, macro in sorted(summary["macros"].items()):
        print(f"  {kind:<22} {macro['count']:>6} {macro['area']:>12.1f}")
    print()
    print(f"  {'estimate':<10} {'slack ps':>9} {'depth':>5}  start -> end")
    for path in summary["estimate_paths"]:
        print(f"  {'':<10} {path['slack']:>9.1f} {path['depth']:>5}  "
              f"{short(path['start'])} -> {short(path['end'])}")
    print()
    print(f"  {'#':>2} {'slack ps':>9} {'depth':>5}  start -> end")
    for rank, path in enumerate(summary["paths"], 1):
        print(f"  {rank:>2} {path['slack']:>9.1f} {path['depth']:>5}  "
              f"{short(path['start'])} -> {short(path['end'])}")
    print()
    print(f"  {'reset':<10} {'slack ps':>9} {'depth':>5}  start -> end")
    for path in summary["reset_paths"]:
        print(f"  {'':<10} {path['slack']:>9.1f} {path['depth']:>5}  "
              f"{short(path['start'])} -> {short(path['end'])}")
    print()
    print(f"  {'unit':<10} {'slack ps':>9} {'depth':>5}  start -> end")
    for instance, paths in summary["unit_paths"].items():
        for path in paths:
            print(f"  {instance:<10} {path['slack']:>9.1f} {path['depth']:>5}  "
                  f"{short(path['start'])} -> {short(path['end'])}")
    print()
    print(f"  {'hold':<10} {'slack ps':>9}  start -> end")
    for path in summary["hold"]["paths"]:
        print(f"  {'':<10} {path['slack']:>9.1f}  {short(path['start'])} -> {short(path['end'])}")
    print()
    for path in summary.get("crossings", []):
        print(f"  crossing {path['slack']:>9.1f} {path['depth']:>5}  "
              f"{short(path['start'])} -> {short(path['end'])}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path)
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", nargs="+", required=True, metavar="INSTANCE:MODULE")
    parser.add_argument("--parts", nargs="*", default=[], metavar="INSTANCE:MODULE")
    parser.add_argument("--crossing", action="store_true")
    args = parser.parse_args()
    try:
        summary = summarize(args.folder, args.build, args.units, args.parts, args.crossing)
    except ReportError as error:
        print(f"synthesis report {args.build}: {error}", file=sys.stderr)
        return 1
    (args.folder / "summary.json").write_text(json.dumps(summary, indent=2) + "\n")
    print_summary(summary)
    return 0


if __name__ == "__main__":
    sys.exit(main())
