#!/usr/bin/env python3
import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

NUMBER = r"(-?[0-9.]+(?:[eE][-+]?[0-9]+)?)"
UNIT_LINE = re.compile(r"^unit (\S+)$")
NETS_LINE = re.compile(r"^nets (\d+) routed (\d+)$")
CELLS_LINE = re.compile(
    rf"^cells (\d+) macros (\d+) cell_area {NUMBER} macro_area {NUMBER} core_area {NUMBER}$")
CORNER_LINE = re.compile(rf"^corner (\S+) (setup|hold) worst {NUMBER} tns {NUMBER}$")
PATH_LINE = re.compile(
    rf"^path (\S+) (setup|hold) slack {NUMBER} levels (\d+) start (\S+) end (\S+)$")
CROSSING_LINE = re.compile(
    rf"^crossing (\S+) (\S+) (\S+) endpoints (\d+) slack {NUMBER} start (\S+) end (\S+)$")
MACRO_RESET_LINE = re.compile(
    rf"^macro_reset (\S+) (setup|hold) endpoints (\d+) slack {NUMBER} end (\S+)$")
DRC_LINE = re.compile(r"^\s*violation type:")


class ReportError(Exception):
    pass


def read(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}")


# TIMING, ROUTING AND CELLS (syn/pnr_sta.tcl)
def parse_unit(path, unit):
    result = {"corners": {}, "paths": [], "crossings": [], "macro_reset": []}
    for line in read(path):
        if match := UNIT_LINE.match(line):
            result["unit"] = match.group(1)
        elif match := NETS_LINE.match(line):
            result["nets"], result["routed"] = int(match.group(1)), int(match.group(2))
        elif match := CELLS_LINE.match(line):
            result["cells"], result["macros"] = int(match.group(1)), int(match.group(2))
            cell_area, macro_area, core_area = (float(match.group(i)) for i in (3, 4, 5))
            if core_area <= 0:
                raise ReportError(f"{path}: core area is zero")
            result["util"] = 100 * (cell_area + macro_area) / core_area
        elif match := CORNER_LINE.match(line):
            result["corners"][(match.group(1), match.group(2))] = (
                float(match.group(3)), float(match.group(4)))
        elif match := PATH_LINE.match(line):
            result["paths"].append({
                "corner": match.group(1), "check": match.group(2),
                "slack": float(match.group(3)), "levels": int(match.group(4)),
                "start": match.group(5), "end": match.group(6)})
        elif match := MACRO_RESET_LINE.match(line):
            result["macro_reset"].append({
                "corner": match.group(1), "check": match.group(2),
                "endpoints": int(match.group(3)), "slack": float(match.group(4)),
                "end": match.group(5)})
        elif match := CROSSING_LINE.match(line):
            result["crossings"].append({
                "corner": match.group(1), "from": match.group(2), "to": match.group(3),
                "endpoints": int(match.group(4)), "slack": float(match.group(5)),
                "start": match.group(6), "end": match.group(7)})
        elif line.strip():
            raise ReportError(f"{path}: line does not parse: {line}")
    for key in ("unit", "nets", "cells"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    if result["unit"] != unit:
        raise ReportError(f"{path}: report is for unit {result['unit']}, not {unit}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in result["corners"]:
                raise ReportError(f"{path}: no {check} figures at {corner}")
    return result


# ROUTER DRC
def parse_drc(path):
    return sum(1 for line in read(path) if DRC_LINE.match(line))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="WORK_HOME of the layout runs")
    parser.add_argument("--units", required=True, help="units, separated by spaces")
    parser.add_argument("--paths", action="store_true", help="also list the worst paths")
    args = parser.parse_args()

    rows = []
    errors = []
    for unit in args.units.split():
        reports = os.path.join(args.work, "reports", "asap7", unit, "base")
        try:
            result = parse_unit(os.path.join(reports, "abr_pnr.rpt"), unit)
            result["drc"] = parse_drc(os.path.join(reports, "5_route_drc.rpt"))
        except ReportError as error:
            errors.append(f"{unit}: {error}")
            continue
        rows.append(result)

    print(f"{'unit':<12} {'corner':<6} {'routed':>13} {'DRC':>5} {'setup WNS':>10} "
          f"{'setup TNS':>10} {'hold WNS':>9} {'hold TNS':>9} {'cells':>7} {'macros':>6} "
          f"{'util':>6}  verdict")
    missed = []
    for row in rows:
        for corner in CORNERS:
            setup, setup_tns = row["corners"][(corner, "setup")]
            hold, hold_tns = row["corners"][(corner, "hold")]
            faults = []
            if row["routed"] != row["nets"]:
                faults.append(f"{row['nets'] - row['routed']} nets unrouted")
            if row["drc"]:
                faults.append(f"{row['drc']} DRC")
            if setup < 0:
                faults.append("setup")
            if hold < 0:
                faults.append("hold")
            if faults:
                missed.append(f"{row['unit']} {corner}: {', '.join(faults)}")
            print(f"{row['unit']:<12} {corner:<6} {row['routed']:>6}/{row['nets']:<6} "
                  f"{row['drc']:>5} {setup:>10.1f} {setup_tns:>10.1f} {hold:>9.1f} "
                  f"{hold_tns:>9.1f} {row['cells']:>7} {row['macros']:>6} {row['util']:>5.1f}%  "
                  f"{'MISSED' if faults else 'met'}")
        for item in row["macro_reset"]:
            if item["slack"] < 0:
                missed.append(f"{row['unit']} {item['corner']}: macro reset {item['check']}")
            print(f"    macro reset {item['corner']} {item['check']}: {item['endpoints']} macro pins, "
                  f"worst slack {item['slack']:.1f} ps")
        for cross in row["crossings"]:
            if cross["slack"] < 0:
                missed.append(f"{row['unit']} {cross['corner']}: {cross['from']} to {cross['to']}")
            print(f"    crossing {cross['corner']} {cross['from']} to {cross['to']}: "
                  f"{cross['endpoints']} endpoints, worst slack {cross['slack']:.1f} ps")
        if args.paths:
            for path in row["paths"]:
                print(f"    {path['corner']} {path['check']:<5} {path['slack']:9.1f} ps "
                      f"{path['levels']:3d} levels  {path['start']} -> {path['end']}")

    for error in errors:
        print(f"pnr_report: {error}", file=sys.stderr)
    for miss in missed:
        print(f"pnr_report: missed {miss}", file=sys.stderr)
    return 1 if errors or missed else 0


if __name__ == "__main__":
    sys.exit(main())
