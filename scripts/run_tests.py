#!/usr/bin/env python3
"""Build every testbench, run every listed test and print the tally."""
import argparse
import concurrent.futures as cf
import pathlib
import re
import subprocess
import sys
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_RE = re.compile(r"^TEST PASSED (\S+)", re.M)
FAIL_RE = re.compile(r"^TEST FAILED (\S+)", re.M)
# Array models of the testbench, the same list as SIM_MODEL in the Makefile
SIM_MODELS = ["dv/tb/abr_pin_watch_pkg.sv", "dv/tb/abr_array_model.sv", "dv/tb/abr_rom_model.sv",
              "dv/tb/abr_cam_model.sv"]


def rtl_sources(root=ROOT):
    """Source files of the file list, without its options (the include folder)."""
    return [w for w in (root / "rtl/abr.f").read_text().split() if not w.startswith("+")]


def split_line(line):
    """Test name, run arguments and -G build parameters of one list line."""
    words = line.split("#", 1)[0].split()
    if not words:
        return None
    params = tuple(w for w in words[1:] if w.startswith("-G"))
    return words[0], [w for w in words[1:] if not w.startswith("-G")], params


def build_name(words, params):
    """Name of a build: its bench words, then each -G parameter without its sign."""
    return "_".join(words + [p[2:].replace("=", "") for p in params])


def top_lists(root=ROOT):
    """Each -G parameter set of the top-level lists with the families that use it."""
    sets = {}
    for lst in sorted(root.glob("dv/tests/top/*.list")):
        for line in lst.read_text().splitlines():
            entry = split_line(line)
            if entry:
                sets.setdefault(entry[2], [])
                if lst not in sets[entry[2]]:
                    sets[entry[2]].append(lst)
    return sets


def top_bench(root, params, lists):
    """A top-level build for the families of lists under one -G parameter set.

    A build of several families asks each from a process of its own. A build
    of one family calls only that family's dispatch, which is smaller to
    compile.
    """
    binds = [str(p.relative_to(root)) for p in sorted(root.glob("dv/formal/*_sva.sv"))]
    binds += ["dv/tb/abr_cover.sv"]
    words = ["top"] + ([lists[0].stem] if len(lists) == 1 else [])
    name = build_name(words, params)
    defines = [f"+define+ABR_TB_FAMILY_DISPATCH={lists[0].stem}_dispatch"] \
        if len(lists) == 1 else []
    return (name, "abr_tb", ["dv/tb/abr_tb.sv"] + binds, lists, params, defines)


def family_benches(root=ROOT):
    """One build of each family alone, for a quick local run of that family."""
    found = []
    for params, lists in top_lists(root).items():
        found += [top_bench(root, params, [lst]) for lst in lists]
    return found


def benches(root=ROOT):
    """Each bench: (name, top module, sources, list files, -G parameters, defines).

    The top-level families share one build of the default design (top), and
    each distinct set of -G parameters on list lines is a further build of the
    families that use it. A unit bench is built once with its defaults, and
    once more for each set of -G parameters on its own list lines.
    """
    # Cover points are bound into every bench, so unit tests count towards them too
    cover = ["dv/tb/abr_cover.sv"]
    found = [top_bench(root, params, lists) for params, lists in top_lists(root).items()]
    for folder in sorted(root.glob("dv/tests/*/*/tests.list")) + \
            sorted(root.glob("dv/tests/rate/tests.list")):
        folder = folder.parent
        tops = sorted(folder.glob("*_tb.sv"))
        if len(tops) != 1:
            sys.exit(f"{folder.relative_to(root)}: expected one *_tb.sv, found {len(tops)}")
        lst = folder / "tests.list"
        sets = {()} | {entry[2] for entry in map(split_line, lst.read_text().splitlines())
                       if entry}
        for params in sorted(sets):
            found.append((build_name([folder.name], params), tops[0].stem,
                          [str(tops[0].relative_to(root))] + cover, [lst], params, []))
    return found


def model_checks(root=ROOT):
    """The C model's own checks: each dv/model/check/abr_<name>_check.c is one
    test, model_<name>, built with every model source."""
    return [(f"model_{f.stem[len('abr_'):-len('_check')]}", f)
            for f in sorted(root.glob("dv/model/check/abr_*_check.c"))]


def run_model_check(test, source, build_dir, log, root=ROOT):
    out = build_dir / "model"
    out.mkdir(parents=True, exist_ok=True)
    vltstd = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                            text=True).stdout.strip() + "/include/vltstd"
    binary = out / test
    cmd = ["cc", "-std=c11", "-O2", "-Wall", "-Idv/model", "-I" + vltstd, "-o", str(binary),
           str(source.relative_to(root))]
    cmd += [str(p.relative_to(root)) for p in sorted(root.glob("dv/model/*.c"))]
    res = subprocess.run(cmd, cwd=root, capture_output=True, text=True)
    text = res.stdout + res.stderr
    if res.returncode == 0:
        res = subprocess.run([str(binary)], cwd=root, capture_output=True, text=True)
        text += res.stdout + res.stderr
    log.write_text(text)
    return res.returncode == 0 and test in PASS_RE.findall(text) and not FAIL_RE.search(text)


def list_tests(bench):
    tests = []
    for lst in bench[3]:
        for line in lst.read_text().splitlines():
            entry = split_line(line)
            if entry and entry[2] == bench[4]:
                tests.append(entry[:2])
    return tests


def random_tests(bench):
    """Tests of the bench's random families (lists named *rand), which run longest."""
    return {entry[0] for lst in bench[3] if lst.stem.endswith("rand")
            for entry in map(split_line, lst.read_text().splitlines()) if entry}


def known_failures():
    """Tests named in the README's known-issues list."""
    text = (ROOT / "README.md").read_text()
    section = text.split("## Known issues", 1)
    if len(section) < 2:
        return set()
    body = section[1].split("\n## ", 1)[0]
    return set(re.findall(r"^- `([A-Za-z0-9_]+)`", body, re.M))


# A generated file this large holds a test process, which GCC takes many
# minutes to optimize, so it alone is compiled without optimization. The
# precompiled header is built with optimization and GCC refuses it then, so
# that file includes the plain header.
PROCESS_FILE_BYTES = 4_000_000

# The slow files hold code that runs once (construction, initial values and
# the registration of every coverage point), so they are compiled without
# optimization. The registration is one function that GCC took over ten
# minutes to optimize.
OPT_SLOW = "-O0"


def build(bench, build_dir, jobs, root=ROOT, coverage=False):
    name, top, srcs, _, params, defines = bench
    out = build_dir / "tb" / name
    out.mkdir(parents=True, exist_ok=True)
    cover = ["--coverage-line", "--coverage-user", "dv/coverage/abr_coverage.vlt"] \
        if coverage else []
    # Verilator's gate pass spent 820 of 870 s on the ecc family's build alone,
    # whose dispatch is one process. A build of one family carries few tests, so
    # it skips that pass and compiles up to 15% more C++ instead.
    gate = ["-fno-gate"] if defines else []
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
           "-Wno-lint", "-Wno-style"] + cover + gate + ["--top-module", top, "-Mdir", str(out),
           "+incdir+rtl", "+incdir+dv/tb", "+incdir+dv/tests/top",
           "+incdir+" + str(pathlib.Path(srcs[0]).parent), "-Idv/model",
           "-CFLAGS", "-I" + str(root / "dv/model")] + list(params) + defines
    cmd += rtl_sources(root) + SIM_MODELS + srcs
    cmd += [str(p.relative_to(root)) for p in sorted(root.glob("dv/model/*.c"))]
    # The shared build carries most tests, so it keeps the cores first and the
    # other builds fill what it leaves idle
    prio = [] if name == "top" else ["nice", "-n", "5"]
    log = out / "build.log"
    with open(log, "w") as fh:
        rc = subprocess.run(prio + cmd, cwd=root, stdout=fh,
                            stderr=subprocess.STDOUT).returncode
        if rc == 0:
            rules = "".join(f"{f.stem}.o: override OPT_FAST = -O0\n"
                            f"{f.stem}.o: override VK_PCH_I_FAST = -include V{top}__pch.h\n"
                            for f in sorted(out.glob(f"V{top}*.cpp"))
                            if f.stat().st_size > PROCESS_FILE_BYTES)
            (out / "process_files.mk").write_text(rules)
            fh.write(rules)
            fh.flush()
            rc = subprocess.run(prio + ["make", "-C", str(out), "-f", f"V{top}.mk", "-f",
                                 "process_files.mk", "-j", str(jobs), "OPT_FAST=-O1",
                                 f"OPT_SLOW={OPT_SLOW}", f"V{top}"],
                                stdout=fh, stderr=subprocess.STDOUT).returncode
    return rc == 0, out / f"V{top}", log


def timed(func, *args, **kwargs):
    start = time.monotonic()
    return func(*args, **kwargs), time.monotonic() - start


def run(binary, test, args, log, timeout, root=ROOT, cover_file=None):
    seed = zlib.crc32(test.encode()) % 100000 + 1
    cmd = [str(binary), f"+TEST={test}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}"] + args
    # A stale data file must not stand in for a run that wrote none
    if cover_file:
        cover_file.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{cover_file}")
    try:
        res = subprocess.run(cmd, cwd=root, capture_output=True, text=True, timeout=timeout)
        text, rc = res.stdout + res.stderr, res.returncode
    except subprocess.TimeoutExpired as exc:
        text, rc = (exc.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n", -1
    log.write_text(text)
    ok = rc == 0 and test in PASS_RE.findall(text) and not FAIL_RE.search(text)
    return ok


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--only", help="run only tests whose name contains this")
    ap.add_argument("--bench", help="build and run only the benches whose name starts with "
                    "this; top_<family> names the family's build alone")
    ap.add_argument("--coverage", action="store_true",
                    help="build with line and cover-point counters, one data file per test")
    opt = ap.parse_args()
    build_dir = ROOT / opt.build
    known = known_failures()

    results = {}
    times = {}
    jobs = []
    all_benches = benches()
    # A family named alone, or a selection of tests, gets a build of each
    # family it reaches, which compiles sooner than the shared build
    if opt.only or (opt.bench and opt.bench.startswith("top_")):
        all_benches = family_benches() + [b for b in all_benches if b[1] != "abr_tb"]
    # The top-level builds are the largest, so they come first. The build
    # shared by several families compiles with every job, the others with two.
    # A bench none of whose tests is selected is not built.
    def wanted(bench):
        tests = list_tests(bench)
        if opt.bench and not bench[0].startswith(opt.bench):
            return False
        return not tests or not opt.only or any(opt.only in t for t, _ in tests)
    logdir = build_dir / "logs"
    logdir.mkdir(parents=True, exist_ok=True)
    cover_dir = build_dir / "coverage" / "data"
    if opt.coverage:
        cover_dir.mkdir(parents=True, exist_ok=True)
    seen = set()
    # Tests of a bench start as soon as its own build ends
    with cf.ThreadPoolExecutor(max_workers=opt.jobs) as pool:
        def make_jobs(bench):
            if bench[0].startswith("top"):
                return 2 if bench[5] else max(2, opt.jobs)
            return 1
        built = {pool.submit(timed, build, b, build_dir, make_jobs(b), coverage=opt.coverage): b
                 for b in all_benches if wanted(b)}
        for done in cf.as_completed(built):
            bench = built[done]
            (ok, binary, log), seconds = done.result()
            print(f"BUILD {bench[0]} {seconds:.0f} s", flush=True)
            tests = list_tests(bench)
            if not tests:
                print(f"FAIL {bench[0]}: no tests listed")
                results[f"{bench[0]}_listed"] = False
                continue
            if not ok:
                print(f"FAIL {bench[0]}: build failed, see {log}")
                for test, _ in tests:
                    results[test] = False
                continue
            # The random families go first, so that no long run is left for the end
            longest = random_tests(bench)
            for test, args in sorted(tests, key=lambda entry: entry[0] not in longest):
                if test in seen:
                    print(f"FAIL {test}: listed twice")
                    results[test + "_listed_twice"] = False
                    continue
                seen.add(test)
                if opt.only and opt.only not in test:
                    continue
                cover_file = cover_dir / f"{test}.dat" if opt.coverage else None
                jobs.append((test, pool.submit(timed, run, binary, test, args,
                                               logdir / f"{test}.log", opt.timeout,
                                               cover_file=cover_file)))
        if not opt.bench or opt.bench.startswith("model"):
            for test, source in model_checks():
                if opt.only and opt.only not in test:
                    continue
                jobs.append((test, pool.submit(timed, run_model_check, test, source, build_dir,
                                               logdir / f"{test}.log")))
        for test, fut in jobs:
            results[test], times[test] = fut.result()

    passed = failed = 0
    for test in sorted(results):
        ok = results[test]
        took = f" ({times[test]:.0f} s)" if test in times else ""
        if ok:
            passed += 1
            note = "  (listed as a known issue but passes)" if test in known else ""
            print(f"PASS {test}{took}{note}")
        elif test in known:
            print(f"KNOWN-FAIL {test}  (in the README known-issues list)")
        else:
            failed += 1
            print(f"FAIL {test}  (log: {opt.build}/logs/{test}.log)")
    expected_fail = sum(1 for t, ok in results.items() if not ok and t in known)
    if expected_fail:
        print(f"{expected_fail} known failing tests ran and failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
