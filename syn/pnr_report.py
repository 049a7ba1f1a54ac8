#!/usr/bin/env python3
"""Layout results of one or more units, as rows of a reStructuredText table."""

import argparse
import json
import pathlib
import re
import sys


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} does not parse: {error}")


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def read_corners(path):
    """Worst setup and hold slack per corner, and the count of open nets."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    corners = {}
    open_nets = None
    pattern = re.compile(r"^corner (\S+) setup (\S+) hold (\S+)$")
    for line in path.read_text(errors="replace").splitlines():
        if line.startswith("corner "):
            match = pattern.match(line)
            if not match:
                raise ReportError(f"{path}: line does not parse: {line!r}")
            try:
                corners[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            except ValueError:
                raise ReportError(f"{path}: slack does not parse: {line!r}")
        elif line.startswith("open nets "):
            try:
                open_nets = int(line.split()[2])
            except (IndexError, ValueError):
                raise ReportError(f"{path}: line does not parse: {line!r}")
    for corner in ("WC", "BC"):
        if corner not in corners:
            raise ReportError(f"{path} has no slack for corner {corner}")
    if open_nets is None:
        raise ReportError(f"{path} has no count of open nets")
    return corners, open_nets


def read_drc(path):
    """Violations left in the router's DRC report."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    text = path.read_text(errors="replace")
    return len(re.findall(r"^\s*violation type", text, re.MULTILINE))


def unit_row(work, unit):
    base = work / unit / "flow"
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_metrics(finish_path)
    route = read_metrics(route_path)
    corners, open_nets = read_corners(logs / "7_corners.log")
    drc = read_drc(reports / "5_route_drc.rpt")
    router_drc = metric(route, "detailedroute__route__drc_errors", route_path)
    cells = metric(finish, "finish__design__instance__count", finish_path)
    fill = metric(finish, "finish__design__instance__count__class:fill_cell", finish_path)
    taps = metric(finish, "finish__design__instance__count__class:tap_cell", finish_path)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path)
    area = metric(finish, "finish__design__instance__area", finish_path)
    row = {
        "unit": unit,
        "cells": int(cells) - int(fill) - int(taps),
        "macros": int(macros),
        "area": float(area),
        "open": open_nets,
        "drc": max(drc, int(router_drc)),
        "wc_setup": corners["WC"][0],
        "wc_hold": corners["WC"][1],
        "bc_setup": corners["BC"][0],
        "bc_hold": corners["BC"][1],
    }
    row["pass"] = (row["open"] == 0 and row["drc"] == 0
                   and min(row["wc_setup"], row["wc_hold"], row["bc_setup"], row["bc_hold"]) >= 0)
    return row


def table(rows):
    header = ["make target", "cells", "macros", "area (um2)", "open nets", "DRC",
              "WC setup", "WC hold", "BC setup", "BC hold"]
    lines = []
    for row in rows:
        lines.append([f"``make pnr PNR_UNIT={row['unit']}``", f"{row['cells']:,}", str(row["macros"]),
                      f"{row['area']:,.0f}", str(row["open"]), str(row["drc"]),
                      f"{row['wc_setup']:+.0f} ps", f"{row['wc_hold']:+.0f} ps",
                      f"{row['bc_setup']:+.0f} ps", f"{row['bc_hold']:+.0f} ps"])
    widths = [max(len(header[i]), *(len(line[i]) for line in lines)) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    out = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    out += ["  ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip() for line in lines]
    out.append(rule)
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/pnr", help="folder of the layout runs")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    failed = False
    for unit in args.units:
        print(f"pnr_report: reading {unit}", file=sys.stderr)
        try:
            row = unit_row(pathlib.Path(args.work), unit)
        except ReportError as error:
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
            failed = True
            continue
        rows.append(row)
        if not row["pass"]:
            print(f"pnr_report: {unit} misses sign-off", file=sys.stderr)
            failed = True
    if rows:
        print(table(rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
