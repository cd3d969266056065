#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# summary.py : collect synthesis and layout figures of one unit
# -----------------------------------------------------------------------------

import argparse
import glob
import json
import os
import re
import sys


def read_pairs(path):
    pairs = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 2:
                    pairs[fields[0]] = fields[1]
    return pairs


def synth_figures(reports):
    text = open(os.path.join(reports, "synth_stat.txt"), encoding="utf-8").read()
    cells = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", text, re.MULTILINE)
    area = re.search(r"Chip area for (?:top )?module '\\\S+': ([0-9.]+)", text)
    if not cells or not area:
        sys.exit("summary: synth_stat.txt has no cell count or area")
    # buffers that the mapping places for fanout, which global placement
    # removes and replaces by its own
    buffers = sum(float(value) for value in
                  re.findall(r"^\s+\d+\s+(\S+)\s+sg13g2_buf_\d+$", text, re.MULTILINE))
    # SRAM macros, which the area budgets leave out
    macros = sum(float(value) for value in
                 re.findall(r"^\s+\d+\s+(\S+)\s+RM_IHPSG13\S*$", text, re.MULTILINE))
    return {"synth_cells": cells[-1], "synth_area_um2": f"{float(area.group(1)):.0f}",
            "synth_buffer_area_um2": f"{buffers:.0f}", "synth_macro_area_um2": f"{macros:.0f}"}


def layout_figures(logs, reports):
    metrics = {}
    for name in sorted(glob.glob(os.path.join(logs, "*.json"))):
        with open(name, encoding="utf-8") as handle:
            try:
                metrics.update(json.load(handle))
            except json.JSONDecodeError:
                pass

    figures = {}
    wanted = {
        "layout_cells": "finish__design__instance__count__stdcell",
        "layout_area_um2": "finish__design__instance__area__stdcell",
        "layout_core_util": "finish__design__instance__utilization",
        "layout_drc_errors": "detailedroute__route__drc_errors",
        "layout_wirelength_um": "detailedroute__route__wirelength",
    }
    for key, metric in wanted.items():
        if metric in metrics:
            figures[key] = str(metrics[metric])

    # the router's own count wins over the metrics when both exist
    drc_report = os.path.join(reports, "5_route_drc.rpt")
    if os.path.exists(drc_report):
        text = open(drc_report, encoding="utf-8").read()
        figures["layout_drc_errors"] = str(len(re.findall(r"violation type", text)))
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stage", choices=["synth", "pnr"])
    parser.add_argument("--flow-dir", required=True)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs")
    args = parser.parse_args()

    summary = os.path.join(args.flow_dir, "summary.txt")
    figures = read_pairs(summary)
    figures.update(synth_figures(args.reports))
    figures.update(read_pairs(os.path.join(args.flow_dir, "synth_summary.txt")))
    failures = []
    if args.stage == "pnr":
        figures.update(layout_figures(args.logs, args.reports))
        figures.update(read_pairs(os.path.join(args.flow_dir, "layout_summary.txt")))
        checks = [
            ("layout_unrouted_nets", lambda v: int(v) == 0, "unrouted nets"),
            ("layout_drc_errors", lambda v: int(v) == 0, "router DRC violations"),
            ("layout_slow_setup_ws", lambda v: float(v) >= 0.0, "setup at the slow corner"),
            ("layout_fast_setup_ws", lambda v: float(v) >= 0.0, "setup at the fast corner"),
            ("layout_slow_hold_ws", lambda v: float(v) >= 0.0, "hold at the slow corner"),
            ("layout_fast_hold_ws", lambda v: float(v) >= 0.0, "hold at the fast corner"),
        ]
        for key, passes, label in checks:
            if key not in figures:
                failures.append(f"{label}: not measured")
            elif not passes(figures[key]):
                failures.append(f"{label}: {figures[key]}")

    with open(summary, "w", encoding="utf-8") as handle:
        for key in sorted(figures):
            handle.write(f"{key} {figures[key]}\n")
    for key in sorted(figures):
        print(f"{key:<24} {figures[key]}")
    for failure in failures:
        print(f"{args.stage}: FAIL {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
