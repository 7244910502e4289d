#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, run the table's mutants on copies, or prove
the equivalent ones, and the bench survivors listed beside the table, with eqy or
SymbiYosys."""
import argparse
import concurrent.futures as cf
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

import run_tests

ROOT = run_tests.ROOT
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "waiver"]
# Survivors of a bench's own mutant check, outside the table and its CI run, each
# with the proof that reads it
BENCH_TABLE = ROOT / "dv/mutants/bench_mutants.tsv"
BENCH_COLUMNS = ["id", "unit", "file", "line", "old", "new", "proof"]

# Files of each unit and the bench whose listed tests must catch its mutants
UNITS = {
    "engine": (["rtl/abr_march_engine.sv", "rtl/abr_ucode_rom.sv", "rtl/abr_ucode_store.sv"],
               "engine"),
    "analyzer": (["rtl/abr_local_analyzer.sv", "rtl/abr_analyzer_merge.sv",
                  "rtl/abr_analyzer_search.sv"], "analyzer"),
    "collect": (["rtl/abr_fail_collect.sv"], "analyzer"),
    "regs": (["rtl/abr_apb_regs.sv", "rtl/abr_reg_decode.sv", "rtl/abr_reg_cmd.sv",
              "rtl/abr_reg_settings.sv"], "regs"),
    "collar": (["rtl/abr_collar.sv", "rtl/abr_collar_steer.sv", "rtl/abr_collar_cmp.sv"],
               "collar"),
    "repair": (["rtl/abr_repair_bus.sv", "rtl/abr_group_repair.sv"], "collar"),
    "allocator": (["rtl/abr_group_allocator.sv"], "analyzer"),
    "fuse": (["rtl/abr_fuse_ctrl.sv"], "fuse"),
    "chain": (["rtl/abr_repair_chain.sv"], "chain"),
    "tap": (["rtl/abr_tap.sv", "rtl/abr_tap_bridge.sv"], "tap"),
    "ecclog": (["rtl/abr_ecc_log.sv", "rtl/abr_ecc_table.sv"], "ecclog"),
    "walk": (["rtl/abr_log_walk.sv"], "walk"),
    "lanelog": (["rtl/abr_lane_ctrl.sv", "rtl/abr_lane.sv"], "lane"),
    "eccseq": (["rtl/abr_ecc_seq.sv"], "eccseq"),
    "vmin": (["rtl/abr_vmin.sv"], "vmin"),
    "romcam": (["rtl/abr_romcam.sv", "rtl/abr_rom_collar.sv", "rtl/abr_cam_collar.sv"],
               "romcam"),
    # No unit bench for these, so one top-level test catches them
    "lane": (["rtl/abr_scheduler.sv", "rtl/abr_lane_ctrl.sv"], "opt_no_dump"),
    "selftest": (["rtl/abr_selftest.sv"], "selftest_strap_faults"),
    "dump": (["rtl/abr_dump.sv"], "dump_records"),
}

# Fixed operator list: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"- 1'b1", "- 1'b0"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|\?|&&|\|\||state|_st_|valid|busy|ready|req|gnt")
SKIP = re.compile(r"^\s*(//|$|import|module|endmodule|input|output|localparam|parameter|"
                  r"typedef|\)|\(|end|begin|else\s*begin|`|assert|cover|assume|\$)")


def checked_lines(path):
    """Lines of design logic: assertion sections, checker blocks and macros left out."""
    skip_depth = 0
    in_checks = in_define = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if in_define:
            in_define = stripped.endswith("\\")
            continue
        if stripped.startswith("`define"):
            in_define = stripped.endswith("\\")
            continue
        if re.match(r"`(ifndef SYNTHESIS|ifndef ABR_SYNTH|ifdef FORMAL|ifdef ABR_\w*CHECK)", stripped):
            skip_depth += 1
            continue
        if skip_depth and stripped.startswith("`if"):
            skip_depth += 1
            continue
        if skip_depth and stripped.startswith("`endif"):
            skip_depth -= 1
            continue
        if re.match(r"//\s*ASSERTIONS", stripped):
            in_checks = True
        if stripped.startswith("endmodule"):
            in_checks = False
        if not (skip_depth or in_checks):
            yield number, text


def random_source(seed):
    blob = b""
    block = seed.encode()
    while len(blob) < 1 << 16:
        block = hashlib.sha256(block).digest()
        blob += block
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(blob)
    handle.close()
    return handle.name


def shuf(items, seed):
    src = random_source(seed)
    out = subprocess.run(["shuf", f"--random-source={src}"], input="\n".join(items),
                         capture_output=True, text=True, check=True).stdout
    pathlib.Path(src).unlink()
    return out.splitlines()


def read_table(path=TABLE, columns=COLUMNS):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    return [dict(zip(columns, l.split("\t"))) for l in lines[1:] if l.strip()]


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    text = "\t".join(COLUMNS) + "\n"
    text += "".join("\t".join(r.get(c, "") for c in COLUMNS) + "\n" for r in rows)
    TABLE.write_text(text)


def draw(count, units):
    """Draw count lines over the units, half of them control lines."""
    rows = read_table()
    # Lines already drawn are found by their text, since earlier rows' lines move
    taken = set()
    for r in rows:
        number = locate((ROOT / r["file"]).read_text().splitlines(), r)
        taken.add((r["file"], str(number if number else r["line"])))
    pools = {"control": [], "data": []}
    for unit in units:
        files, _ = UNITS[unit]
        for path in files:
            for number, text in checked_lines(ROOT / path):
                if SKIP.match(text) or (path, str(number)) in taken:
                    continue
                if not any(re.search(p, text.split("//")[0]) for p, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                pools[kind].append(f"{unit}:{path}:{number}")
    seed = f"abr-mutants-{len(rows)}"
    picked = shuf(pools["control"], seed + "c")[: (count + 1) // 2]
    picked += shuf(pools["data"], seed + "d")[: count - len(picked)]
    for entry in picked:
        unit, path, number = entry.split(":")
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        usable = [(p, n) for p, n in OPERATORS if re.search(p, code)]
        pattern, repl = usable[int(shuf([str(i) for i in range(len(usable))], entry)[0])]
        new = code.replace(re.search(pattern, code).group(0), repl, 1) + text[len(code):]
        rows.append({"id": str(max((int(r["id"]) for r in rows), default=0) + 1),
                     "unit": unit, "file": path, "line": number,
                     "old": text.strip(), "new": new.strip(), "test": UNITS[unit][1],
                     "waiver": ""})
    write_table(rows)
    print(f"{len(picked)} mutants drawn, table has {len(rows)}")


def locate(lines, row):
    """Line of the mutant's old text: its recorded line, or the one line that holds it now.

    A text that moved and now stands on several lines counts as gone until the row's
    line is brought up to date, because the nearest of them need not be the line drawn.
    """
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def gone(path, row):
    """Verdict for a row whose line cannot be located."""
    count = sum(1 for text in path.read_text().splitlines() if text.strip() == row["old"])
    return f"line moved, its text is on {count} lines" if count else "line gone"


def mutated_text(path, row):
    """Text of path with the mutant's line replaced, or None when its line is gone."""
    lines = path.read_text().splitlines()
    number = locate(lines, row)
    if number is None:
        return None
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    return "\n".join(lines) + "\n"


def check_file(root, row):
    """Formal check in dv/mutants that the row names as its test, if it names one."""
    path = root / "dv/mutants" / f"{row['test']}.sby"
    return path if path.exists() else None


def run_check(root, sby, work):
    """Prove task of a check on the RTL under root: pass, fail with a trace, or neither."""
    cmd = ["sby", "-f", "--prefix", str(work), str(sby.relative_to(root)), "prove"]
    try:
        res = subprocess.run(cmd, cwd=root, capture_output=True, text=True, timeout=3600)
        text, rc = res.stdout + res.stderr, res.returncode
    except subprocess.TimeoutExpired:
        text, rc = "wall-clock time-out\n", -1
    work.with_name(work.name + ".log").write_text(text)
    if rc == 0 and "DONE (PASS" in text:
        return "pass"
    if rc == 2 and "DONE (FAIL" in text and "failed assertion" in text:
        return "fail"
    return "unfinished"


def check_one(row, copy, build_root):
    """A check kills its mutant only when it fails on the copy and passes on the clean RTL."""
    if shutil.which("sby") is None:
        return "sby not found"
    name = row["test"]
    if run_check(ROOT, check_file(ROOT, row), build_root / f"{name}_clean_{row['id']}") != "pass":
        return f"{name} does not pass on the clean design"
    verdict = run_check(copy, check_file(copy, row), copy / name)
    if verdict == "fail":
        return f"killed by {name}"
    if verdict == "pass":
        return "survived"
    return f"{name} did not finish, see {copy / name}.log"


def run_one(row, build_root):
    copy = build_root / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        (copy / name).parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, copy / name)
    target = copy / row["file"]
    text = mutated_text(target, row)
    if text is None:
        return row, gone(target, row)
    target.write_text(text)
    if check_file(copy, row):
        return row, check_one(row, copy, build_root)
    # A top-level test is built with its family alone, which compiles sooner
    for bench in run_tests.family_benches(copy) + run_tests.benches(copy):
        listed = run_tests.list_tests(bench)
        if row["test"] == bench[0]:
            tests = listed
            break
        if row["test"] in dict(listed):
            tests = [(row["test"], dict(listed)[row["test"]])]
            break
    else:
        return row, "test not listed"
    # With ccache on, a bench that the test stage builds keeps its counters, so
    # the cache serves every generated file the mutant leaves unchanged
    staged = bool(os.environ.get("OBJCACHE")) and \
        bench[0] in {b[0] for b in run_tests.benches(copy)}
    ok, binary, _ = run_tests.build(bench, copy / "build", 2, root=copy, coverage=staged)
    if not ok:
        return row, "does not build"
    for test, args in tests:
        log = copy / f"{test}.log"
        if not run_tests.run(binary, test, args, log, 900, root=copy):
            if "wall-clock time-out" in log.read_text():
                return row, f"time-out in {test}, no kill"
            return row, f"killed by {test}"
    return row, "survived"


def proof_file(row):
    """Proof that a mutant no input sequence can observe changes nothing, if it has one: an
    eqy miter of the clean and mutated RTL, or a SymbiYosys proof that reads them."""
    stem = row.get("proof") or f"mutant_{row['id']}"
    for suffix in ("eqy", "sby"):
        path = ROOT / "dv/mutants" / f"{stem}.{suffix}"
        if path.exists():
            return path
    return None


def prove_one(row, build_root, jobs):
    """Run the mutant's proof beside the clean RTL in rtl/ and the mutated file in mutant/."""
    proof = proof_file(row)
    tool = "eqy" if proof.suffix == ".eqy" else "sby"
    if shutil.which(tool) is None:
        return f"{tool} not found"
    work = build_root / f"proof_{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv/mutants", work / "dv/mutants")
    text = mutated_text(ROOT / row["file"], row)
    if text is None:
        return gone(ROOT / row["file"], row)
    target = work / "mutant" / row["file"]
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(text)
    log = work / f"{tool}.log"
    if tool == "eqy":
        cmd = ["eqy", "-j", str(jobs), "-d", "eqy", str(proof)]
    else:
        cmd = ["sby", "-f", "--prefix", "sby", str(proof.relative_to(ROOT))]
    try:
        res = subprocess.run(cmd, cwd=work, capture_output=True, text=True, timeout=3600)
        text, rc = res.stdout + res.stderr, res.returncode
    except subprocess.TimeoutExpired:
        text, rc = "wall-clock time-out\n", -1
    log.write_text(text)
    # Every task of a SymbiYosys proof must pass
    if rc == 0 and "DONE (PASS" in text and not re.search(r"DONE \((FAIL|UNKNOWN|ERROR)", text):
        return "proved equivalent"
    return f"proof not finished, see {log}"


def prove(build, jobs):
    rows = [r for r in read_table() if proof_file(r)]
    bench = read_table(BENCH_TABLE, BENCH_COLUMNS)
    missing = [r["id"] for r in bench if not proof_file(r)]
    if missing:
        print(f"FAIL no proof file for bench mutants {', '.join(missing)}")
        return 1
    if not rows + bench:
        print("no equivalence proofs in the table")
        return 0
    build_root = ROOT / build / "mutants"
    build_root.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    for row in rows + bench:
        verdict = prove_one(row, build_root, jobs)
        name = f"bench_{row['id']}" if row.get("proof") else f"mutant_{row['id']}"
        where = f"{row['unit']} {row['file']}:{row['line']} {verdict}"
        if verdict == "proved equivalent":
            passed += 1
            print(f"PASS {name} {where}")
        else:
            failed += 1
            print(f"FAIL {name} {where}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def run_row(row, build_root):
    """Verdict of one row, and whether a survivor's equivalence proof finished."""
    _, verdict = run_one(row, build_root)
    # A mutant that survives its tests passes on a finished equivalence proof.
    proved = False
    if verdict == "survived" and proof_file(row):
        proof = prove_one(row, build_root, 2)
        proved = proof == "proved equivalent"
        verdict = f"survived, {proof}"
        if proved:
            verdict += f" by {proof_file(row).relative_to(ROOT)}"
    return verdict, proved


def expected_cost(row, units):
    """Order of a row's run time: a top-level build first, then a row expected to
    survive (a proof or a waiver), which runs every test of its bench."""
    top = check_file(ROOT, row) is None and row["test"] not in units
    return top, bool(proof_file(row) or row.get("waiver"))


def run(build, jobs, ids=None):
    rows = [r for r in read_table() if not ids or r["id"] in ids]
    if not rows:
        print("no mutants in the table")
        print("0 passed, 1 failed")
        return 1
    build_root = ROOT / build / "mutants"
    build_root.mkdir(parents=True, exist_ok=True)
    known = run_tests.known_failures()
    passed = failed = listed = 0
    units = {bench[0] for bench in run_tests.benches() if bench[1] != "abr_tb"}
    # Rows start longest first and report in table order
    with cf.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        futures = {r["id"]: pool.submit(run_tests.timed, run_row, r, build_root)
                   for r in sorted(rows, key=lambda r: expected_cost(r, units), reverse=True)}
        for row in rows:
            (verdict, proved), seconds = futures[row["id"]].result()
            waived = verdict == "survived" and row.get("waiver")
            ok = verdict.startswith("killed") or bool(waived) or proved
            name = f"mutant_{row['id']}"
            where = f"{row['unit']} {row['file']}:{row['line']} {verdict} ({seconds:.0f} s)"
            if ok:
                passed += 1
                note = f" (waived: {row['waiver']})" if waived else ""
                print(f"PASS {name} {where}{note}")
            elif verdict.startswith("survived") and name in known:
                listed += 1
                print(f"KNOWN-FAIL {name} {where} (in the README known-issues list)")
            else:
                failed += 1
                print(f"FAIL {name} {where}")
    if listed:
        print(f"{listed} surviving mutants are in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--units", required=True)
    r = sub.add_parser("run")
    r.add_argument("--build", default="build")
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--ids", help="comma-separated rows to run instead of the whole table")
    p = sub.add_parser("prove")
    p.add_argument("--build", default="build")
    p.add_argument("--jobs", type=int, default=2)
    opt = ap.parse_args()
    if opt.cmd == "draw":
        draw(opt.count, opt.units.split())
        return 0
    if opt.cmd == "prove":
        return prove(opt.build, opt.jobs)
    return run(opt.build, opt.jobs, opt.ids.split(",") if opt.ids else None)


if __name__ == "__main__":
    sys.exit(main())
