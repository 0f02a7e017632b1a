#!/usr/bin/env python3
"""Figures of one layout run, read from the flow's reports and metrics."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class MissingReport(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise MissingReport(f"no report {path}")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        raise MissingReport(f"no {key} in {path}")
    return metrics[key]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: figures.py REPORTS_DIR LOGS_DIR")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])

    # Size after the final report. Fill cells are not counted by the flow, tap cells by us.
    final_json = logs / "6_report.json"
    final = json.loads(read_text(final_json))
    cells = metric(final, final_json, "finish__design__instance__count__stdcell")
    taps = metric(final, final_json, "finish__design__instance__count__class:tap_cell")
    utilization = metric(final, final_json, "finish__design__instance__utilization")
    figures = {
        "cells": cells - taps,
        "area_um2": round(metric(final, final_json, "finish__design__instance__area__stdcell"), 1),
        "utilization_pct": round(100 * utilization, 1),
    }

    # Worst slack per corner, after extraction
    signoff_path = reports / "6_signoff.rpt"
    signoff = read_text(signoff_path)
    for corner in CORNERS:
        match = re.search(
            rf"^corner {corner} setup_ws (\S+) hold_ws (\S+)$", signoff, re.MULTILINE
        )
        if not match:
            raise MissingReport(f"no corner {corner} in {signoff_path}")
        figures[f"setup_ws_{corner}_ps"] = float(match.group(1))
        figures[f"hold_ws_{corner}_ps"] = float(match.group(2))
    match = re.search(r"^unrouted_nets (\d+)$", signoff, re.MULTILINE)
    if not match:
        raise MissingReport(f"no unrouted_nets in {signoff_path}")
    figures["unrouted_nets"] = int(match.group(1))

    # Router DRC violations, counted in its final report and checked against its metric
    drc_path = reports / "5_route_drc.rpt"
    drc_count = len(re.findall(r"^violation type:", read_text(drc_path), re.MULTILINE))
    route_json = logs / "5_2_route.json"
    route = json.loads(read_text(route_json))
    route_count = metric(route, route_json, "detailedroute__route__drc_errors")
    if route_count != drc_count:
        raise MissingReport(
            f"{drc_path} lists {drc_count} violations, {route_json} counts {route_count}"
        )
    figures["drc_violations"] = drc_count

    for key, value in figures.items():
        print(f"{key} {value}")

    misses = [key for key in figures if key.startswith(("setup_ws", "hold_ws")) and figures[key] < 0]
    misses += [key for key in ("unrouted_nets", "drc_violations") if figures[key] > 0]
    if misses:
        print("not met: " + " ".join(misses))
        return 1
    print("met: every net routed, no DRC violation, no negative slack")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (MissingReport, ValueError) as error:
        print(f"figures.py: {error}", file=sys.stderr)
        sys.exit(2)
