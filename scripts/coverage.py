#!/usr/bin/env python3
"""Merge the coverage data of the last test run and check it against the targets."""
import argparse
import os
import pathlib
import re
import subprocess
import sys

import run_tests

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
COVER_FILE = ROOT / "dv/tb/abr_cover.sv"
COVER_RE = re.compile(r"`ABR_COVER(?:_RESET)?\((\w+),")


def listed_tests():
    return [test for bench in run_tests.benches() for test, _ in run_tests.list_tests(bench)]


def read_exclusions():
    """Excluded points as {(file, line, branch or None): reason}, and the list's errors.

    An entry names a line, which excludes the line and every branch on it, one
    branch of a line (file:line:else), or a whole file (file:all).
    """
    excluded, errors = {}, []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        where = re.fullmatch(r"(rtl/\S+\.sv):(\d+|all)(?::(\w+))?", fields[0])
        if len(fields) != 3 or not where or not fields[1] or not fields[2]:
            errors.append(f"exclusions line {number}: expected 'file:line | text | reason'")
            continue
        path, row, branch = where.group(1), where.group(2), where.group(3)
        source = (ROOT / path).read_text().splitlines() if (ROOT / path).exists() else []
        # The text pins the exclusion to its statement, so an edit that moves the
        # line makes the entry fail instead of excluding some other line.
        if row == "all":
            held = any(fields[1] in text for text in source)
        else:
            row = int(row)
            held = row <= len(source) and fields[1] in source[row - 1]
        if not held:
            errors.append(f"exclusions line {number}: {path}:{row} does not hold '{fields[1]}'")
            continue
        excluded[(path, row, branch)] = fields[2]
    return excluded, errors


def read_info(info):
    """Lines of the RTL as {file: {"lines": {row: n}, "branches": []}}."""
    files, current = {}, None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            path = line[3:]
            current = files.setdefault(path, {"lines": {}, "branches": []}) \
                if path.startswith("rtl/") else None
        elif current is not None and line.startswith("DA:"):
            row, count = line[3:].split(",")[:2]
            current["lines"][int(row)] = current["lines"].get(int(row), 0) + int(count)
    return files


def is_branch(kind, name):
    """One arm of a decision: either outcome of an if or a conditional, or a case item."""
    return kind == "branch" or (kind == "line" and name == "case")


def read_records(merged):
    """Every point of the merged data as (fields, count), fields a list of (key, value)."""
    records = []
    for line in merged.read_text(errors="surrogateescape").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if match:
            fields = [tuple(field.split("\x02", 1)) for field in match.group(1).split("\x01")[1:]
                      if "\x02" in field]
            records.append((fields, int(match.group(2))))
    return records


def merge_copies(records, unified):
    """Write the merged data with one point per source location, and return its points.

    Every instance of a module and every build variant of it (a parameter or
    a build option gives the module a name of its own) holds its own copy of
    each point. A point is kept once per file, line, column, type and
    comment, with the counts of all its copies added, so it is hit when any
    build hits it. The points come back as {(file, line, column, type,
    comment): count}.
    """
    points, fields_of, spans = {}, {}, {}
    for fields, count in records:
        keys = dict(fields)
        where = tuple(keys.get(k, "") for k in ("f", "l", "n", "t", "o"))
        points[where] = points.get(where, 0) + count
        # The lines a statement covers are kept from every copy
        span = spans.setdefault(where, set())
        for part in filter(None, keys.get("S", "").split(",")):
            first, _, last = part.partition("-")
            span.update(range(int(first), int(last or first) + 1))
        fields_of.setdefault(where, [field for field in fields if field[0] != "h"])
    body = []
    for where, count in points.items():
        text = ""
        for name, value in fields_of[where]:
            if name == "page":
                value = re.sub(r"__\w+$", "", value)
            elif name == "S":
                value = ",".join(str(row) for row in sorted(spans[where]))
            text += f"\x01{name}\x02{value}"
        body.append(f"C '{text}' {count}\n")
    unified.write_text("# SystemC::Coverage-3\n" + "".join(body), errors="surrogateescape")
    return points


def read_user_points(records):
    """Hit count of each cover point by name, summed over its instances."""
    points = {}
    for fields, count in records:
        keys = dict(fields)
        if keys.get("page", "").startswith("v_user/"):
            points[keys["o"]] = points.get(keys["o"], 0) + count
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    opt = ap.parse_args()
    out = ROOT / opt.build / "coverage"
    data_dir = out / "data"
    known = run_tests.known_failures()
    results = {}

    # DATA FILES
    tests = listed_tests()
    missing = [t for t in tests if not (data_dir / f"{t}.dat").is_file()]
    for test in missing:
        note = "  (a known failing test)" if test in known else ""
        print(f"{'NOTE' if test in known else 'FAIL'} coverage data: no file for {test}{note}")
    if missing:
        print(f"{len(missing)} of {len(tests)} listed tests have no data file")
    results["data_files"] = not [t for t in missing if t not in known]
    found = [data_dir / f"{t}.dat" for t in tests if t not in missing]
    if not found:
        print("FAIL coverage: no data file, run make test first")
        print("0 passed, 1 failed")
        return 1

    merged = out / "merged.dat"
    unified = out / "source.dat"
    info = out / "merged.info"
    for path in (merged, unified, info):
        path.unlink(missing_ok=True)
    steps = [["verilator_coverage", "--write", str(merged)] + [str(f) for f in found],
             ["verilator_coverage", "--write-info", str(info), str(unified)],
             ["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
              str(unified)]]
    for number, cmd in enumerate(steps):
        res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
        if res.returncode != 0:
            print(f"FAIL coverage: {cmd[0]} {cmd[1]} failed\n{res.stdout}{res.stderr}")
            print("0 passed, 1 failed")
            return 1
        if number == 0:
            records = read_records(merged)
            points = merge_copies(records, unified)

    # LINES AND BRANCHES
    excluded, errors = read_exclusions()
    files = read_info(info)
    for (path, row, _, kind, name), count in points.items():
        if path in files and is_branch(kind, name):
            files[path]["branches"].append((int(row), name, count))
    if not files or not any(f["lines"] for f in files.values()):
        errors.append(f"no RTL line in {os.path.relpath(info, ROOT)}")
    used = set()
    for path in run_tests.rtl_sources():
        if (path, "all", None) in excluded:
            used.add((path, "all", None))
        elif re.search(r"^module ", (ROOT / path).read_text(), re.M) and path not in files:
            errors.append(f"{path} is in no coverage data")
    hit_excluded = []
    totals = [0, 0, 0, 0, 0]
    rows = []
    for path in sorted(files):
        lines, branches = files[path]["lines"], files[path]["branches"]
        dropped = 0
        whole = (path, "all", None)
        for row, count in list(lines.items()):
            key = whole if whole in excluded else (path, row, None)
            if key in excluded:
                used.add(key)
                dropped += 1
                if count:
                    hit_excluded.append(f"{path}:{row}")
                del lines[row]
        kept = []
        for row, name, taken in branches:
            key = next((k for k in (whole, (path, row, None), (path, row, name))
                        if k in excluded), None)
            if key:
                used.add(key)
                dropped += 1
                if taken:
                    hit_excluded.append(f"{path}:{row} ({name})")
            else:
                kept.append((row, name, taken))
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for _, _, t in kept if t)
        rows.append((path, line_hit, len(lines), branch_hit, len(kept), dropped))
        for k, v in enumerate((line_hit, len(lines), branch_hit, len(kept), dropped)):
            totals[k] += v
    for key in sorted(set(excluded) - used):
        errors.append(f"exclusion {':'.join(str(k) for k in key if k)} matches no point")
    for point in hit_excluded:
        errors.append(f"excluded point {point} was reached, so it is not unreachable")

    print(f"{'File':34} {'Lines':>16} {'Branches':>16} {'Excluded':>9}")
    for path, lh, lt, bh, bt, dropped in rows + [("total",) + tuple(totals)]:
        print(f"{path:34} {lh:5}/{lt:<5} {percent(lh, lt):5.1f}% "
              f"{bh:5}/{bt:<5} {percent(bh, bt):5.1f}% {dropped:9}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    for error in errors:
        print(f"FAIL coverage: {error}")
    results["exclusions"] = not errors
    # A figure under the target is a known issue only when the README lists it
    for name, pct, total in (("line_coverage", line_pct, totals[1]),
                             ("branch_coverage", branch_pct, totals[3])):
        ok = pct >= TARGET and total > 0
        what = f"{name.replace('_', ' ')} {pct:.1f}% (target {TARGET:.0f}%)"
        if not ok and total > 0 and name in known:
            print(f"KNOWN-FAIL {what}  (in the README known-issues list)")
            continue
        results[name] = ok
        print(f"{'PASS' if ok else 'FAIL'} {what}")

    # COVER POINTS
    declared = COVER_RE.findall(COVER_FILE.read_text())
    user_points = read_user_points(records)
    for name in declared:
        count = user_points.get(name)
        ok = bool(count)
        if count is None:
            text = "not in the coverage data"
        else:
            text = f"hit {count} times" if count else "never hit"
        if not ok and name in known:
            print(f"KNOWN-FAIL {name} {text}  (in the README known-issues list)")
            continue
        results[name] = ok
        print(f"{'PASS' if ok else 'FAIL'} {name} {text}")
    if not declared:
        results["cover_points"] = False
        print(f"FAIL coverage: no cover point in {COVER_FILE.relative_to(ROOT)}")

    passed = sum(1 for ok in results.values() if ok)
    failed = len(results) - passed
    print(f"annotated sources: {os.path.relpath(out / 'annotated', ROOT)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
