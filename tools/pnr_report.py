#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : figures of one layout, strict parse
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# =============================================================================
# Readers
# =============================================================================

def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: unparsed ({error})")


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no metric {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: metric {key} is '{value}'")
    return value


def parse_corners(path):
    """Worst slack of each corner and check from the corner report."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    sections = re.split(r"^== corner (\w+) (\w+)\s*$", path.read_text(), flags=re.M)
    slacks = {}
    for corner, check, body in zip(sections[1::3], sections[2::3], sections[3::3]):
        # One worst path for each path group, each with its slack
        found = re.findall(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)\s*$", body, re.M)
        starts = re.findall(r"^Startpoint: ", body, re.M)
        if not found or len(found) != len(starts):
            raise ReportError(f"{path}: corner {corner} {check}: "
                              f"{len(found)} slack lines for {len(starts)} paths")
        slacks[(corner, check)] = min(float(value) for value, _ in found)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no section for corner {corner} {check}")
    return slacks


# =============================================================================
# Summary
# =============================================================================

def summarize(flow, top, name):
    logs = flow / "logs" / "asap7" / top / "base"
    reports = flow / "reports" / "asap7" / top / "base"
    results = flow / "results" / "asap7" / top / "base"

    for product in ("6_final.odb", "6_final.v", "6_final.gds"):
        if not (results / product).is_file():
            raise ReportError(f"{results / product}: missing")

    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)

    stdcells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    taps = metric(finish, "finish__design__instance__count__class:tap_cell", finish_path)
    nets = metric(finish, "finish__design__nets", finish_path)
    routed = metric(route, "detailedroute__route__net", route_path)
    special = metric(route, "detailedroute__route__net__special", route_path)

    figures = {
        "layout": name,
        "top": top,
        "cells": stdcells - taps,
        "macros": metric(finish, "finish__design__instance__count__macros", finish_path),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "core_area": metric(finish, "finish__design__core__area", finish_path),
        "utilization": metric(finish, "finish__design__instance__utilization", finish_path),
        "nets": nets,
        "routed_nets": routed + special,
        "unrouted_nets": nets - routed - special,
        "drc_errors": metric(route, "detailedroute__route__drc_errors", route_path),
        "antenna_nets": metric(route, "detailedroute__antenna__violating__nets", route_path),
        "wirelength": metric(route, "detailedroute__route__wirelength", route_path),
    }

    slacks = parse_corners(reports / "6_corners.rpt")
    for (corner, check), slack in slacks.items():
        figures[f"{check}_{corner}"] = slack
    return figures


def main():
    parser = argparse.ArgumentParser(description="figures of one layout")
    parser.add_argument("flow", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--name", required=True)
    args = parser.parse_args()

    try:
        figures = summarize(args.flow, args.top, args.name)
    except ReportError as error:
        print(f"pnr report {args.name}: FAIL {error}")
        return 1

    print(f"layout {figures['layout']} ({figures['top']})")
    print(f"  cells, no taps or fill  {figures['cells']}")
    print(f"  macros                  {figures['macros']}")
    print(f"  area, um2               {figures['area']:.0f}")
    print(f"  core area, um2          {figures['core_area']:.0f}")
    print(f"  utilization             {figures['utilization']:.3f}")
    for corner in CORNERS:
        for check in CHECKS:
            print(f"  {check} slack {corner}, ps     {figures[f'{check}_{corner}']:.1f}")
    print(f"  nets                    {figures['nets']}")
    print(f"  routed nets             {figures['routed_nets']}")
    print(f"  unrouted nets           {figures['unrouted_nets']}")
    print(f"  router DRC errors       {figures['drc_errors']}")
    print(f"  antenna nets            {figures['antenna_nets']}")
    print(f"  wirelength, um          {figures['wirelength']}")
    (args.flow.parent / "summary.json").write_text(json.dumps(figures, indent=2) + "\n")

    failed = [f"{check} {corner}" for corner in CORNERS for check in CHECKS
              if figures[f"{check}_{corner}"] < 0]
    if figures["drc_errors"] or figures["unrouted_nets"] or figures["antenna_nets"]:
        failed.append("routing")
    if failed:
        print(f"pnr report {args.name}: FAIL {', '.join(failed)}")
        return 1
    print(f"pnr report {args.name}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
