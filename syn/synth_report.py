#!/usr/bin/env python3
import argparse
import os
import re
import sys

# Served arrays are costed at the bit density of the largest fakeram7 macro.
SERVED_BITS = 6_296_320
DENSE_MACRO_AREA = 3353.857  # fakeram7_2048x39, um2
DENSE_MACRO_BITS = 2048 * 39
AREA_TARGET = 0.04
MACRO_PREFIX = "fakeram7_"
CAM_MACRO = "abr_cam_macro"
# Modules that only wire units together, listed by their units in the area table
WRAPPERS = {"abr_memories", "abr_run_ctrl", "abr_test_lanes", "abr_tap_unit"}

# Budget lines of the ECC log option, um2. The copy path is measured as the
# collars' growth over the build without the option, and the log and its
# sequence as the rest of that build's difference.
COPY_PATH_BUDGET = 450.0
ECC_LOG_BUDGET = 250.0
# Budget line of the Vmin sweep, um2, measured as the option's difference
VMIN_BUDGET = 300.0
# Budget line of the ROM and CAM tests, um2, measured as the option's
# difference. The ROM and CAM arrays are in both builds.
ROMCAM_BUDGET = 430.0
ROMCAM_COLLARS = {"abr_rom_collar", "abr_cam_collar"}
# The collars are a few multiplexers each, so synthesis folds them into the
# memory side's glue when it does not keep them.
ROMCAM_COLLAR_PARENT = "abr_memories"

SECTION = re.compile(r"^=== (.+) ===$")
COUNT_LINE = re.compile(r"^\s+(\d+)\s+(-|[0-9.]+(?:[eE][-+]?[0-9]+)?)\s+(\S.*?)\s*$")
LIB_AREA = re.compile(r"^\s*area\s*:\s*([0-9.]+)\s*;")
CHIP_AREA = re.compile(r"^\s+Chip area for (top )?module '\\?(.+)': ([0-9.]+)$")
UNIT_LINE = re.compile(
    r"^unit (\S+) slack (-?[0-9.]+) failing (\d+) tns (-?[0-9.]+) levels (\d+) start (\S+) end (\S+)$")
PATH_LINE = re.compile(
    r"^path slack (-?[0-9.]+) levels (\d+) unit (\S+) start (\S+) end (\S+)$")
CROSSING_LINE = re.compile(
    r"^crossing (\S+) (\S+) endpoints (\d+) slack (-?[0-9.]+) start (\S+) end (\S+)$")


class ReportError(Exception):
    pass


def read(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}")


# AREA REPORT
def parse_stat(path):
    sections = {}
    name = None
    for line in read(path):
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    hierarchy = sections.pop("design hierarchy", None)
    if hierarchy is None or not sections:
        raise ReportError(f"{path}: no per-module statistics or design hierarchy section")

    modules = {}
    for name, lines in sections.items():
        modules[name] = parse_module(path, name, lines)

    top = None
    top_area = None
    for line in hierarchy:
        match = CHIP_AREA.match(line)
        if match and match.group(1):
            top, top_area = match.group(2), float(match.group(3))
    if top is None or top not in modules:
        raise ReportError(f"{path}: design hierarchy names no known top module")
    return modules, top, top_area


def parse_module(path, name, lines):
    module = {"cells": {}, "children": {}, "area": None}
    block = None
    for line in lines:
        chip = CHIP_AREA.match(line)
        if chip:
            module["area"] = float(chip.group(3))
            block = None
            continue
        match = COUNT_LINE.match(line)
        if not match:
            continue
        count, area, label = int(match.group(1)), match.group(2), match.group(3)
        if label == "- cells" or label == "cells":
            block = "cells"
        elif label in ("- submodules", "submodules"):
            block = "children"
        elif label.startswith("- "):
            block = None
        elif block == "cells":
            if area == "-":
                raise ReportError(f"{path}: cell {label} in {name} has no area")
            module["cells"][label] = (count, float(area))
        elif block == "children":
            module["children"][label.lstrip("- ").strip()] = count
    if module["area"] is None:
        raise ReportError(f"{path}: no chip area line for module {name}")
    return module


def is_macro(cell):
    return cell.startswith(MACRO_PREFIX) or cell == CAM_MACRO


def liberty_area(directories, cell):
    # The area report rounds large cells to three digits, so macros are
    # costed from their Liberty files.
    for directory in directories:
        path = os.path.join(directory, f"{cell}.lib")
        if not os.path.exists(path):
            continue
        for line in read(path):
            match = LIB_AREA.match(line)
            if match:
                return float(match.group(1))
        raise ReportError(f"no area in {path}")
    raise ReportError(f"no Liberty file of {cell} in {' '.join(directories)}")


def attach_macro_areas(modules, directories):
    areas = {}
    for module in modules.values():
        for cell, (count, _) in list(module["cells"].items()):
            if is_macro(cell):
                if cell not in areas:
                    areas[cell] = liberty_area(directories, cell)
                module["cells"][cell] = (count, count * areas[cell])


def macro_area(module):
    return sum(area for cell, (_, area) in module["cells"].items() if is_macro(cell))


def totals(modules, name, memo):
    # Standard-cell area and macro counts of one instance, submodules included
    if name in memo:
        return memo[name]
    module = modules.get(name)
    if module is None:
        raise ReportError(f"submodule {name} has no statistics section")
    std = module["area"] - macro_area(module)
    macros = {cell: count for cell, (count, _) in module["cells"].items() if is_macro(cell)}
    macro_um2 = {cell: area for cell, (_, area) in module["cells"].items() if is_macro(cell)}
    for child, count in module["children"].items():
        child_std, child_macros, child_um2 = totals(modules, child, memo)
        std += count * child_std
        for cell, number in child_macros.items():
            macros[cell] = macros.get(cell, 0) + count * number
            macro_um2[cell] = macro_um2.get(cell, 0.0) + count * child_um2[cell]
    memo[name] = (std, macros, macro_um2)
    return memo[name]


def module_base(name):
    # abr_collar$abr_top.g_tag[3].u_collar and $paramod$...\abr_collar\... both give abr_collar
    name = name.lstrip("\\")
    if name.startswith("$paramod"):
        parts = name.split("\\")
        return parts[1] if len(parts) > 1 else name
    return name.partition("$")[0]


def unit_area(modules, name, bases, memo, count=1):
    # Standard-cell area of every instance of the named modules at or below name
    if module_base(name) in bases:
        return count * totals(modules, name, memo)[0]
    return sum(unit_area(modules, child, bases, memo, count * number)
               for child, number in modules[name]["children"].items())


def glue_area(modules, name, base, count=1):
    # Own standard-cell area of every instance of one module, without its
    # kept submodules
    own = 0.0
    if module_base(name) == base:
        module = modules[name]
        own = count * (module["area"] - macro_area(module))
    return own + sum(glue_area(modules, child, base, count * number)
                     for child, number in modules[name]["children"].items())


def readable(name):
    # The slang front end names each instance's module after its path
    # (abr_collar$abr_top.g_tag[3].u_collar), which is folded over generate
    # indices so that every instance of a unit lands in one row.
    name = name.lstrip("\\")
    base, _, path = name.partition("$")
    if not path or base.startswith("paramod"):
        return name
    path = re.sub(r"\[[0-9]+\]", "", path.split(".", 1)[-1])
    return f"{path} ({base})"


# TIMING REPORT
def parse_timing(path):
    values = {}
    units = []
    paths = []
    crossings = []
    for line in read(path):
        match = CROSSING_LINE.match(line)
        if match:
            crossings.append({
                "from": match.group(1), "to": match.group(2), "endpoints": int(match.group(3)),
                "slack": float(match.group(4)), "start": match.group(5), "end": match.group(6)})
            continue
        match = PATH_LINE.match(line)
        if match:
            paths.append({
                "slack": float(match.group(1)), "levels": int(match.group(2)),
                "unit": match.group(3), "start": match.group(4), "end": match.group(5)})
            continue
        match = UNIT_LINE.match(line)
        if match:
            units.append({
                "unit": match.group(1), "slack": float(match.group(2)),
                "failing": int(match.group(3)), "tns": float(match.group(4)),
                "levels": int(match.group(5)), "start": match.group(6), "end": match.group(7)})
            continue
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("corner", "worst", "wns", "tns", "endpoints"):
            values[fields[0]] = fields[1]
        elif fields[:3] == ["clock", "core_clk", "period"] and len(fields) == 4:
            values["period"] = fields[3]
        elif line.strip():
            raise ReportError(f"{path}: line does not parse: {line}")
    for key in ("corner", "period", "worst", "wns", "tns", "endpoints"):
        if key not in values:
            raise ReportError(f"{path}: no {key} line")
    if not units:
        raise ReportError(f"{path}: no worst path per unit")
    if not paths:
        raise ReportError(f"{path}: no worst paths")
    try:
        numbers = {key: float(values[key]) for key in ("period", "worst", "wns", "tns", "endpoints")}
    except ValueError as error:
        raise ReportError(f"{path}: {error}")
    if sorted((item["from"], item["to"]) for item in crossings) != [("core_clk", "tck"),
                                                                       ("tck", "core_clk")]:
        raise ReportError(f"{path}: no timed crossing between the core clock and TCK")
    return values["corner"], numbers, units, paths, crossings


def option_build(path, macro_libs, module, std):
    # Standard-cell area of a build without one option, with its memo
    modules, top, area = parse_stat(path)
    attach_macro_areas(modules, macro_libs)
    memo = {}
    std_without, _, macro_um2 = totals(modules, top, memo)
    if abs(std_without + sum(macro_um2.values()) - area) > 0.001 * area:
        raise ReportError(f"{path}: module areas do not add up to the top's {area:.1f} um2")
    if unit_area(modules, top, {module}, memo) > 0:
        raise ReportError(f"{path}: the build without the option holds {module}")
    if std_without >= std:
        raise ReportError(f"{path}: the build without the option is not smaller "
                          f"({std_without:.1f} against {std:.1f} um2)")
    return modules, top, memo, std_without


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--area", required=True, help="synth_stat.txt of the flow")
    parser.add_argument("--area-without-ecc-log", required=True,
                        help="synth_stat.txt of the build with HasEccLog=0")
    parser.add_argument("--area-without-vmin", required=True,
                        help="synth_stat.txt of the build with HasVmin=0")
    parser.add_argument("--area-without-romcam", required=True,
                        help="synth_stat.txt of the build with HasRomCam=0")
    parser.add_argument("--timing", required=True, help="report written by sta.tcl")
    parser.add_argument("--macro-libs", required=True, nargs="+",
                        help="folders of the fakeram7 and CAM Liberty files")
    parser.add_argument("--served-macros", required=True,
                        help="macros that hold the SRAM arrays, separated by spaces")
    args = parser.parse_args()
    served_macros = set(args.served_macros.split())

    try:
        modules, top, top_area = parse_stat(args.area)
        attach_macro_areas(modules, args.macro_libs)
        std, macros, macro_um2 = totals(modules, top, {})
        corner, timing, units, paths, crossings = parse_timing(args.timing)
        without, without_top, memo_without, std_without = option_build(
            args.area_without_ecc_log, args.macro_libs, "abr_ecc_log", std)
        _, _, _, std_without_vmin = option_build(
            args.area_without_vmin, args.macro_libs, "abr_vmin", std)
        without_rc, without_rc_top, memo_without_rc, std_without_romcam = option_build(
            args.area_without_romcam, args.macro_libs, "abr_romcam", std)
        memo_option = {}
        collars = unit_area(modules, top, {"abr_collar"}, memo_option)
        collars_without = unit_area(without, without_top, {"abr_collar"}, memo_without)
        log_alone = unit_area(modules, top, {"abr_ecc_log"}, memo_option)
        vmin_alone = unit_area(modules, top, {"abr_vmin"}, memo_option)
        romcam_alone = unit_area(modules, top, {"abr_romcam"}, memo_option)
        rc_collars = unit_area(modules, top, ROMCAM_COLLARS, memo_option)
        rc_collars_without = unit_area(without_rc, without_rc_top, ROMCAM_COLLARS, memo_without_rc)
        rc_glue = glue_area(modules, top, ROMCAM_COLLAR_PARENT)
        rc_glue_without = glue_area(without_rc, without_rc_top, ROMCAM_COLLAR_PARENT)
        if collars == 0 or collars_without == 0:
            raise ReportError("no abr_collar instance in one of the two builds")
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    every_macro = sum(macro_um2.values())
    if abs(std + every_macro - top_area) > 0.001 * top_area:
        print(f"synth_report: module areas add up to {std + every_macro:.1f} um2, "
              f"top reports {top_area:.1f} um2", file=sys.stderr)
        return 1
    tiled = sum(area for cell, area in macro_um2.items() if cell in served_macros)
    unserved = every_macro - tiled
    if tiled == 0:
        print("synth_report: no SRAM macro in the netlist", file=sys.stderr)
        return 1

    served = SERVED_BITS * DENSE_MACRO_AREA / DENSE_MACRO_BITS
    ratio = std / served
    verdict = "met" if ratio < AREA_TARGET else "MISSED"

    # AREA
    print("Area (um2)")
    print(f"  standard cells, macros excluded    {std:12.1f}")
    print(f"  served arrays at 2048x39 density   {served:12.1f}  ({SERVED_BITS} bits)")
    print(f"  ratio                              {100 * ratio:12.2f} %  "
          f"(target under {100 * AREA_TARGET:.0f} %: {verdict})")
    print(f"  SRAM macros tiled                  {tiled:12.1f}")
    print(f"  ratio to tiled SRAM macros         {100 * std / tiled:12.2f} %")
    for cell in sorted(macros):
        if cell in served_macros:
            print(f"    {cell:<20} {macros[cell]:5d}  {macro_um2[cell]:10.1f}")
    # The ROM macros and the CAM black box serve no SRAM array, so they are
    # left out of the served area and of both ratios.
    print(f"  ROM and CAM macros, outside ratios {unserved:12.1f}")
    for cell in sorted(macros):
        if cell not in served_macros:
            print(f"    {cell:<20} {macros[cell]:5d}  {macro_um2[cell]:10.1f}")

    print("Standard-cell area by unit (um2), kept submodules indented")
    memo = {}
    areas = {}

    def add_units(name, count):
        # A wrapper's units are listed in its place, beside its own glue
        for child, number in modules[name]["children"].items():
            if module_base(child) in WRAPPERS:
                module = modules[child]
                glue = areas.setdefault(f"{readable(child)} glue", [0.0, 0, {}])
                glue[0] += count * number * (module["area"] - macro_area(module))
                glue[1] += count * number
                add_units(child, count * number)
                continue
            unit = areas.setdefault(readable(child), [0.0, 0, {}])
            unit[0] += count * number * totals(modules, child, memo)[0]
            unit[1] += count * number
            for grandchild, times in modules[child]["children"].items():
                part = unit[2].setdefault(readable(grandchild), 0.0)
                unit[2][readable(grandchild)] = part + count * number * times * totals(
                    modules, grandchild, memo)[0]

    top_module = modules[top]
    areas[f"{readable(top)} glue"] = [top_module["area"] - macro_area(top_module), 1, {}]
    add_units(top, 1)
    for name, (area, count, parts) in sorted(areas.items(), key=lambda item: -item[1][0]):
        print(f"  {area:10.1f}  {100 * area / std:5.1f} %  {count:3d} x {name}")
        for part, part_area in sorted(parts.items(), key=lambda item: -item[1]):
            print(f"    {part_area:10.1f}  {100 * part_area / std:5.1f} %        {part}")

    # ECC LOG OPTION
    added = std - std_without
    copy_path = collars - collars_without
    log_rest = added - copy_path
    print("ECC log option against its budget lines (um2)")
    print(f"  default build                         {std:12.1f}")
    print(f"  build without it (HasEccLog=0)        {std_without:12.1f}")
    print(f"  added by the option                   {added:12.1f}")
    # Hierarchical synthesis keeps constants from crossing into a collar, so
    # a copy path that the option only ties off stays in both builds.
    measured = abs(copy_path) >= 1.0
    for name, area, budget in (("collar copy path, every collar", copy_path, COPY_PATH_BUDGET),
                               ("ECC log and run-time repair sequence", log_rest, ECC_LOG_BUDGET)):
        verdict = "within" if area <= budget else "OVER"
        if not measured:
            verdict = "NOT MEASURED, the collars are alike in both builds"
        print(f"  {name:<37} {area:12.1f}  (budget {budget:.0f}: {verdict})")
    if log_alone > 0:
        print(f"    of which abr_ecc_log                {log_alone:12.1f}")
    else:
        print("    abr_ecc_log is not kept as a module of its own")

    # VMIN SWEEP OPTION
    added_vmin = std - std_without_vmin
    verdict = "within" if added_vmin <= VMIN_BUDGET else "OVER"
    print("Vmin sweep option against its budget line (um2)")
    print(f"  default build                         {std:12.1f}")
    print(f"  build without it (HasVmin=0)          {std_without_vmin:12.1f}")
    print(f"  {'Vmin sweep sequencer and per-memory log':<37} {added_vmin:10.1f}  "
          f"(budget {VMIN_BUDGET:.0f}: {verdict})")
    if vmin_alone > 0:
        print(f"    of which abr_vmin                   {vmin_alone:12.1f}")
    else:
        print("    abr_vmin is not kept as a module of its own")

    # ROM AND CAM TEST OPTION
    # The difference of the two builds also holds the mapping noise of every
    # other unit, a few hundred um2. The line is also measured on its own
    # modules: abr_romcam and the collars' growth over the build without the
    # option, the collars taken from the memory side's glue where synthesis
    # folded them into it. The larger of the two figures is judged.
    added_romcam = std - std_without_romcam
    if rc_collars > 0:
        collar_growth, collar_source = rc_collars - rc_collars_without, "collars"
    else:
        collar_growth, collar_source = rc_glue - rc_glue_without, f"{ROMCAM_COLLAR_PARENT} glue"
    own_romcam = romcam_alone + collar_growth
    judged = max(added_romcam, own_romcam)
    verdict = "within" if judged <= ROMCAM_BUDGET else "OVER"
    print("ROM and CAM test option against its budget line (um2)")
    print(f"  default build                         {std:12.1f}")
    print(f"  build without it (HasRomCam=0)        {std_without_romcam:12.1f}")
    print(f"  ROM and CAM sequencer, MISR, checker and six collars, "
          f"{judged:.1f} (budget {ROMCAM_BUDGET:.0f}: {verdict})")
    print(f"    difference of the two builds        {added_romcam:12.1f}")
    print(f"    its own modules                     {own_romcam:12.1f}")
    print(f"      abr_romcam                        {romcam_alone:12.1f}")
    print(f"      growth of the {collar_source:<19} {collar_growth:12.1f}")
    if romcam_alone == 0:
        print("    abr_romcam is not kept as a module of its own")

    # TIMING
    period = timing["period"]
    print(f"Setup at the {corner} corner, core clock {period:.0f} ps")
    print(f"  worst slack {timing['worst']:.1f} ps, WNS {timing['wns']:.1f} ps, TNS {timing['tns']:.1f} ps, "
          f"{sum(unit['failing'] for unit in units)} of {timing['endpoints']:.0f} endpoints failing")
    print("Worst path by unit (endpoint unit, slack ps, failing endpoints, levels)")
    for unit in sorted(units, key=lambda item: item["slack"]):
        print(f"  {unit['unit']:<28} {unit['slack']:9.1f} {unit['failing']:6d} {unit['levels']:4d}  "
              f"{unit['start']} -> {unit['end']}")
    print("Clock crossing, bounded by the constraint (endpoints, worst slack ps)")
    for cross in crossings:
        print(f"  {cross['from']} to {cross['to']:<9} {cross['endpoints']:6d} {cross['slack']:9.1f}  "
              f"{cross['start']} -> {cross['end']}")
    print("Worst paths (slack ps, levels, endpoint unit)")
    for path in paths:
        print(f"  {path['slack']:9.1f} {path['levels']:4d}  {path['unit']:<28} "
              f"{path['start']} -> {path['end']}")
    if not measured:
        print("synth_report: the copy path could not be measured", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
