#!/usr/bin/env python3
"""Layout results of one or more units, as reStructuredText tables."""

import argparse
import json
import pathlib
import re
import sys


SUPPLY_NETS = ("VDD", "VSS")
# Worst static IR drop allowed at the slow corner, 5% of its 630 mV supply
DROP_CORNER = "WC"
DROP_LIMIT = 0.031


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


def count(value, key, path):
    if isinstance(value, bool) or not isinstance(value, (int, float)) or value != int(value) or value < 0:
        raise ReportError(f"{path}: {key} is not a count: {value!r}")
    return int(value)


def read_corners(path):
    """Worst setup, hold, recovery and removal slack per corner, and the count of open nets."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    corners = {}
    resets = {}
    open_nets = None
    pattern = re.compile(r"^corner (\S+) setup (\S+) hold (\S+)$")
    reset_pattern = re.compile(r"^corner (\S+) recovery (\S+) pins (\d+) removal (\S+) pins (\d+)$")
    reset_pins = None
    for line in path.read_text(errors="replace").splitlines():
        if line.startswith("corner "):
            match = pattern.match(line)
            reset_match = reset_pattern.match(line)
            try:
                if match:
                    corners[match.group(1)] = (float(match.group(2)), float(match.group(3)))
                elif reset_match:
                    resets[reset_match.group(1)] = (slack_or_none(reset_match.group(2)), int(reset_match.group(3)),
                                                    slack_or_none(reset_match.group(4)), int(reset_match.group(5)))
                else:
                    raise ReportError(f"{path}: line does not parse: {line!r}")
            except ValueError:
                raise ReportError(f"{path}: slack does not parse: {line!r}")
        elif line.startswith("reset pins "):
            try:
                reset_pins = int(line.split()[2])
            except (IndexError, ValueError):
                raise ReportError(f"{path}: line does not parse: {line!r}")
        elif line.startswith("open nets "):
            try:
                open_nets = int(line.split()[2])
            except (IndexError, ValueError):
                raise ReportError(f"{path}: line does not parse: {line!r}")
    for corner in ("WC", "BC"):
        if corner not in corners:
            raise ReportError(f"{path} has no slack for corner {corner}")
        if corner not in resets:
            raise ReportError(f"{path} has no recovery and removal slack for corner {corner}")
    if open_nets is None:
        raise ReportError(f"{path} has no count of open nets")
    if reset_pins is None:
        raise ReportError(f"{path} has no count of reset pins")
    return corners, resets, reset_pins, open_nets


def slack_or_none(text):
    """A slack, or None where no path of that check was found."""
    return None if text == "none" else float(text)


def read_drc(path):
    """Violations left in the router's DRC report."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    text = path.read_text(errors="replace")
    return len(re.findall(r"^\s*violation type", text, re.MULTILINE))


def read_power_grid(path, nets):
    """Whether the final report found every shape of each supply net connected."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    text = path.read_text(errors="replace")
    connected = {}
    for net in nets:
        if re.search(rf"^\[INFO PSM-0040\] All shapes on net {net} are connected\.$", text, re.MULTILINE):
            connected[net] = True
        elif re.search(rf"^\[(ERROR|WARNING) PSM-\d+\].*\b{net}\b", text, re.MULTILINE):
            connected[net] = False
        else:
            raise ReportError(f"{path} has no connection check of net {net}")
    return connected


def read_drop(path, nets, corner):
    """Worst static IR drop of each supply net from the final report's IR sections."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    sections = re.findall(r"^#+ IR report #+$(.*?)^#+$", path.read_text(errors="replace"),
                          re.MULTILINE | re.DOTALL)
    drops = {}
    for section in sections:
        fields = {}
        for line in section.strip().splitlines():
            name, colon, value = line.partition(":")
            if not colon:
                raise ReportError(f"{path}: IR report line does not parse: {line!r}")
            fields[name.strip()] = value.strip()
        try:
            net = fields["Net"]
            section_corner = fields["Corner"]
            drop_value, drop_unit = fields["Worstcase IR drop"].split()
            drop = float(drop_value)
        except (KeyError, ValueError) as error:
            raise ReportError(f"{path}: IR report does not parse: {error}")
        if drop_unit != "V":
            raise ReportError(f"{path}: IR drop of {net} is in {drop_unit}, not V")
        if section_corner == corner:
            drops[net] = drop
    for net in nets:
        if net not in drops:
            raise ReportError(f"{path} has no IR report of net {net} at corner {corner}")
    return drops


def unit_row(work, unit):
    base = work / unit / "flow"
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_metrics(finish_path)
    route = read_metrics(route_path)
    corners, resets, reset_pins, open_nets = read_corners(logs / "7_corners.log")
    drc = read_drc(reports / "5_route_drc.rpt")
    router_drc = metric(route, "detailedroute__route__drc_errors", route_path)
    fixed = metric(route, "detailedroute__route__drc_errors_not_counted", route_path)
    grid = read_power_grid(logs / "6_report.log", SUPPLY_NETS)
    drop = read_drop(logs / "6_report.log", SUPPLY_NETS, DROP_CORNER)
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
        "reset_pins": reset_pins,
        "recovery": worst([resets[corner][0] for corner in resets]),
        "removal": worst([resets[corner][2] for corner in resets]),
        "fixed": count(fixed, "detailedroute__route__drc_errors_not_counted", route_path),
        "grid": grid,
        "drop": drop,
    }
    misses = []
    if row["open"]:
        misses.append(f"{row['open']} open nets")
    if row["drc"]:
        misses.append(f"{row['drc']} violations")
    if row["fixed"]:
        misses.append(f"{row['fixed']} faults among fixed shapes")
    misses += [f"{net} grid broken" for net, good in grid.items() if not good]
    # A unit with reset pins has to show their recovery and removal checks
    if reset_pins and (row["recovery"] is None or row["removal"] is None):
        misses.append(f"{reset_pins} reset pins without a recovery or removal check")
    misses += [f"{name} {row[name]:+.0f} ps" for name in ("wc_setup", "wc_hold", "bc_setup", "bc_hold",
                                                          "recovery", "removal")
               if row[name] is not None and row[name] < 0]
    misses += [f"{net} IR drop {value * 1000:.1f} mV above {DROP_LIMIT * 1000:.0f} mV"
               for net, value in drop.items() if value > DROP_LIMIT]
    row["misses"] = misses
    row["pass"] = not misses
    return row


def worst(slacks):
    """The least slack, or None if a corner found no path of the check."""
    return None if None in slacks else min(slacks)


def reset_slack(row, name):
    if row[name] is None:
        return "no reset" if not row["reset_pins"] else "none"
    return f"{row[name]:+.0f} ps"


def target(row):
    return f"``make pnr PNR_UNIT={row['unit']}``"


def table(header, lines):
    widths = [max(len(header[i]), *(len(line[i]) for line in lines)) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    out = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    out += ["  ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip() for line in lines]
    out.append(rule)
    return "\n".join(out)


def result_table(rows):
    header = ["make target", "cells", "macros", "area (um2)", "open nets", "DRC",
              "WC setup", "WC hold", "BC setup", "BC hold", "recovery", "removal"]
    lines = []
    for row in rows:
        lines.append([target(row), f"{row['cells']:,}", str(row["macros"]),
                      f"{row['area']:,.0f}", str(row["open"]), str(row["drc"]),
                      f"{row['wc_setup']:+.0f} ps", f"{row['wc_hold']:+.0f} ps",
                      f"{row['bc_setup']:+.0f} ps", f"{row['bc_hold']:+.0f} ps",
                      reset_slack(row, "recovery"), reset_slack(row, "removal")])
    return table(header, lines)


def supply_table(rows):
    """Faults among fixed shapes, grid connection and worst static IR drop at WC."""
    header = ["make target", "fixed-shape faults"]
    for net in SUPPLY_NETS:
        header += [f"{net} grid", f"{net} worst drop"]
    lines = []
    for row in rows:
        line = [target(row), str(row["fixed"])]
        for net in SUPPLY_NETS:
            line += ["connected" if row["grid"][net] else "broken", f"{row['drop'][net] * 1000:.1f} mV"]
        lines.append(line)
    return table(header, lines)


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
            print(f"pnr_report: {unit} misses sign-off: {', '.join(row['misses'])}", file=sys.stderr)
            failed = True
    if rows:
        print(result_table(rows))
        print()
        print(supply_table(rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
