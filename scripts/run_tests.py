#!/usr/bin/env python3
"""Build and run the Verilator testbenches and the model tests under dv/."""

import argparse
import concurrent.futures
import heapq
import itertools
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILDS = {"small": (8, 1), "large": (32, 2)}
MODEL = ROOT / "dv" / "model"
TOP = ROOT / "dv" / "top"
# Every split file loads the precompiled header, which is over 100 MB at the
# top level, so the several hundred files of the large build are compiled in
# 24 groups. Verilator leaves the smaller builds ungrouped.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--top-module", "tb", "-O2",
    "--output-split", "4000", "--output-split-cfuncs", "1000", "--output-groups", "24",
    "-CFLAGS", "-std=gnu11 -Wno-unused-result",
    "-I" + str(ROOT / "rtl" / "include"), "-I" + str(ROOT / "sw"),
]
# Constant functions called from generate blocks fold only when their loops
# unroll, and packed_index of mcd_ctl_regs loops up to 224 times. Left as
# loops they ran on every evaluation and took most of the run time of every
# top-level test.
TOP_FLAGS = ["--unroll-count", "256"]
# The top-level tests run for minutes, and -O2 runs them a third faster
# than -O1 for a tenth more compile time. The unit tests run for seconds,
# and -O2 doubles the compile time of the ctl bench, so units stay at -O1.
# Slow code runs once at start-up, and coverage puts one insert per point
# into a single slow function that gcc takes minutes over above -O0.
CXX_OPT = {"OPT_FAST": "-O1", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O1"}
CXX_OPT_TOP = dict(CXX_OPT, OPT_FAST="-O2", OPT_GLOBAL="-O2")
# one short unit test, as a mutant runs, is cheapest at -O0
CXX_OPT_QUICK = dict(CXX_OPT, OPT_FAST="-O0", OPT_GLOBAL="-O0")
BUILD_TIMEOUT = 1800

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"


class Cores:
    """Hands out cores to builds and runs, best priority first."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.waiting = []
        self.order = itertools.count()
        self.cond = threading.Condition()

    def take(self, want, priority, least=1):
        """Wait for the turn and least free cores, then take up to want."""
        least = min(least, self.count)
        with self.cond:
            ticket = (priority, next(self.order))
            heapq.heappush(self.waiting, ticket)
            while self.waiting[0] != ticket or self.free < least:
                self.cond.wait()
            heapq.heappop(self.waiting)
            held = min(want, self.free)
            self.free -= held
            self.cond.notify_all()
        return held

    def give(self, count):
        with self.cond:
            self.free += count
            self.cond.notify_all()


def execute(cmd, log, timeout, cwd=ROOT, mode="w"):
    """Run cmd into log; return exit code, wall and CPU seconds, and whether it timed out."""
    start = time.time()
    expired = threading.Event()
    with open(log, mode) as fh:
        try:
            proc = subprocess.Popen(cmd, cwd=cwd, stdout=fh, stderr=subprocess.STDOUT,
                                    start_new_session=True)
        except OSError as error:
            fh.write(f"{cmd[0]}: {error}\n")
            return 127, 0.0, 0.0, False

    def kill():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, kill)
    timer.start()
    # wait4 reports the CPU time of the process and of every child it reaped
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    return (proc.returncode, time.time() - start, usage.ru_utime + usage.ru_stime,
            expired.is_set())


def find_benches():
    benches = []
    for cfg in sorted(ROOT.glob("dv/**/tests.txt")):
        bench = cfg.parent
        tests = []
        for line in cfg.read_text().splitlines():
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            # seeds=1-4 runs the test at those seeds besides the one asked for
            seeds = set()
            for word in [w for w in line[1:] if w.startswith("seeds=")]:
                first, _, last = word[6:].partition("-")
                seeds.update(range(int(first), int(last or first) + 1))
                line.remove(word)
            name, builds = line[0], line[1:] or ["small"]
            for build in builds:
                if build not in BUILDS:
                    sys.exit(f"{cfg}: unknown build {build}")
            tests.append((name, builds, seeds))
        benches.append((bench, tests))
    return benches


def read_known():
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith(("#", "-")):
                parts = line.split(None, 2)
                known[(parts[0], parts[1])] = parts[2] if len(parts) > 2 else ""
    return known


def build_dir(outdir, bench, build_name):
    if bench == MODEL:
        return outdir / "model"
    return outdir / build_name / bench.relative_to(ROOT).as_posix().replace("/", "_")


def build(bench, build_name, outdir, coverage, cores, jobs, priority, quick=False):
    """Verilate on one core, then compile the C++ on up to jobs cores."""
    mdir = build_dir(outdir, bench, build_name)
    mdir.mkdir(parents=True, exist_ok=True)
    log = mdir / "build.log"
    log.write_text("")
    if bench == MODEL:
        steps = [(1, ["make", "-C", str(MODEL), f"OUT={mdir}"])]
    else:
        channels, lanes = BUILDS[build_name]
        opt = CXX_OPT_TOP if bench == TOP else CXX_OPT_QUICK if quick else CXX_OPT
        steps = [
            (1, ["verilator", *VERILATOR_FLAGS, *(TOP_FLAGS if bench == TOP else []),
                 *(COVERAGE_FLAGS if coverage else []),
                 "--Mdir", str(mdir), f"-DMCD_NUM_CHANNELS={channels}",
                 f"-DMCD_NUM_LANES={lanes}", "-f", str(bench / "files.f")]),
            (jobs, ["make", "-C", str(mdir), "-f", "Vtb.mk", "-j", "JOBS",
                    *(f"{key}={value}" for key, value in opt.items())]),
        ]
    rc, wall, cpu = 0, 0.0, 0.0
    for want, cmd in steps:
        # A compile waits for its whole share, because one that starts on the
        # single core left beside the unit builds keeps make -j1 to the end.
        held = cores.take(want, priority, want)
        try:
            cmd = [str(held) if word == "JOBS" else word for word in cmd]
            rc, step_wall, step_cpu, expired = execute(cmd, log, BUILD_TIMEOUT, mode="a")
        finally:
            cores.give(held)
        wall += step_wall
        cpu += step_cpu
        if expired:
            with open(log, "a") as fh:
                fh.write(f"build time-out after {BUILD_TIMEOUT} s\n")
            rc = rc or 1
        if rc != 0:
            break
    return rc, mdir, log, wall, cpu


def run(bench, mdir, name, seed, timeout, coverage):
    log = mdir / f"{name}.seed{seed}.log"
    if bench == MODEL:
        cmd = [str(mdir / "model_test"), str(seed), name]
        marker, failure = "MODEL TEST PASSED", "MODEL TEST FAILED"
    else:
        cmd = [str(mdir / "Vtb"), f"+test={name}", f"+seed={seed}",
               f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        marker, failure = "TEST PASSED", "TEST FAILED"
        if coverage:
            data = coverage_file(mdir, name, seed)
            data.unlink(missing_ok=True)
            cmd.append(f"+verilator+coverage+file+{data}")
    rc, wall, cpu, expired = execute(cmd, log, timeout)
    if expired:
        return False, f"wall-clock time-out after {timeout} s", log, wall, cpu
    text = log.read_text(errors="replace")
    passed = rc == 0 and marker in text and failure not in text
    why = ""
    if not passed:
        bad = [l for l in text.splitlines() if "FAIL" in l or "Error" in l or "Assertion" in l]
        why = bad[0] if bad else f"exit code {rc}, no {marker} line"
    return passed, why, log, wall, cpu


def coverage_file(mdir, name, seed):
    return mdir / f"{name}.seed{seed}.dat"


def blank_comments(text):
    """Replace comments by spaces, keeping every newline where it was."""
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))
    return re.sub(r"//[^\n]*|/\*.*?\*/", blank, text, flags=re.S)


def read_exclusions(rtl):
    """Map each exclusion, a function of an RTL file, to the lines it spans."""
    if not EXCLUSIONS.exists():
        return {}, [f"{EXCLUSIONS.relative_to(ROOT)} is missing"]
    excluded, errors = {}, []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        where = f"{EXCLUSIONS.name}:{number}"
        parts = line.split(None, 2)
        if len(parts) < 3:
            errors.append(f"{where}: expected file, function and reason")
            continue
        key = tuple(parts[:2])
        if key in excluded:
            errors.append(f"{where}: {key[1]} of {key[0]} is excluded twice")
            continue
        if key[0] not in rtl:
            errors.append(f"{where}: {key[0]} is not a file of rtl/mcd.f")
            continue

        # A declaration may be wrapped over several lines, so the whole file
        # is searched with its comments blanked.
        text = blank_comments((ROOT / key[0]).read_text())
        found = re.search(rf"\bfunction\b[^;]*?\b{re.escape(key[1])}\s*[(;]", text)
        close = found and re.compile(r"\bendfunction\b").search(text, found.end())
        if not close:
            errors.append(f"{where}: no function {key[1]} in {key[0]}")
            continue
        first = text.count("\n", 0, found.start()) + 1
        last = text.count("\n", 0, close.start()) + 1
        excluded[key] = set(range(first, last + 1))
    return excluded, errors


def read_points(path):
    points = {}
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        if fields.get("t") != "covergroup":
            fields.pop("h", None)
        point = tuple(sorted(fields.items()))
        points[point] = points.get(point, 0) + int(count)
    return [(dict(point), count) for point, count in points.items()]


def span(fields):
    numbers = set()
    for part in fields.get("S", fields.get("l", "0")).split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def unit_of(path, units):
    stem = pathlib.PurePath(path).stem
    for unit in units:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def merge(data, merged, annotated=None):
    """Merge data files with the tool; return the points, or the error."""
    cmds = [["verilator_coverage", "--write", str(merged), *map(str, data)]]
    if annotated:
        cmds.append(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                     str(merged)])
    for cmd in cmds:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
        if proc.returncode != 0 or not pathlib.Path(cmd[2]).exists():
            return None, f"{' '.join(cmd[:2])} failed: {proc.stderr.strip()[:300]}"
    return read_points(merged), None


def measure(points, rtl, owner):
    """Count lines, branches and cover points, leaving out excluded lines."""
    # Instances and benches are merged by dropping the hierarchy, so a point
    # counts as hit when any instance in any test reached it. Case items are
    # line points in Verilator and are counted as branches here as well.
    used, reached, skipped = set(), set(), set()
    lines, branches, covers = {}, {}, {}
    for fields, count in points:
        kind = fields.get("t")
        if kind == "user":
            label = f"{fields['f']}:{fields['l']} {fields.get('o', '')}"
            covers[label] = covers.get(label, 0) + count
            continue
        if kind == "covergroup":
            label = f"{fields['f']}:{fields['l']} {fields.get('h', '')}"
            covers[label] = covers.get(label, 0) + count
            continue
        source = fields.get("f", "")
        if source not in rtl or kind not in ("line", "branch"):
            continue
        numbers = span(fields)
        for number in numbers:
            if (source, number) not in owner:
                lines[(source, number)] = lines.get((source, number), 0) + count
        if kind == "branch" or fields.get("o") == "case":
            number = int(fields.get("l", 0))
            numbers.add(number)
            if (source, number) not in owner:
                key = (source, number, fields.get("n"), fields.get("o"))
                branches[key] = branches.get(key, 0) + count
        for number in numbers:
            if (source, number) in owner:
                skipped.add((source, number))
                used.add(owner[(source, number)])
                if count:
                    reached.add(owner[(source, number)])
    return lines, branches, covers, used, reached, skipped


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cells(hit, total):
    figure = f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"
    return f"{hit:>7}/{total:<7} {figure}"


def totals(lines, branches, covers):
    return [sum(c > 0 for c in lines.values()), len(lines),
            sum(c > 0 for c in branches.values()), len(branches),
            sum(c > 0 for c in covers.values()), len(covers)]


def coverage_report(results, outdir, known):
    failures = []
    data, no_data = {}, []
    for (bench, name, b, seed), ok, why, log, *_ in results:
        if bench == MODEL:
            continue
        path = coverage_file(log.parent, name, seed)
        if path.exists() and path.stat().st_size > 0:
            data.setdefault(b, []).append(path)
        elif not ok and (name, b) in known:
            no_data.append(f"{name} {b}")
        else:
            failures.append(f"no coverage data from {name} ({path})")
    rtl = [f for f in (ROOT / "rtl" / "mcd.f").read_text().split() if f.endswith(".v")]
    excluded, errors = read_exclusions(rtl)
    failures += errors
    if not data:
        failures.append("no coverage data at all")
        return failures
    owner = {(key[0], number): key for key, numbers in excluded.items() for number in numbers}

    # each build alone, then every build merged
    summary = []
    for b in sorted(data, reverse=True):
        points, error = merge(data[b], outdir / f"{b}.dat")
        if error:
            failures.append(error)
            return failures
        summary.append((f"{b} build", totals(*measure(points, rtl, owner)[:3])))
    files = [path for b in data for path in data[b]]
    annotated = outdir / "annotated"
    points, error = merge(files, outdir / "merged.dat", annotated)
    if error:
        failures.append(error)
        return failures
    lines, branches, covers, used, reached, skipped = measure(points, rtl, owner)
    label = " and ".join(sorted(data, reverse=True))
    label += " builds merged" if len(data) > 1 else " build"
    summary.append((label, totals(lines, branches, covers)))

    # an exclusion must cover points, and only points that were never reached
    sources = {fields.get("f") for fields, _ in points}
    for key in sorted(excluded):
        if key in reached:
            failures.append(f"exclusion {key[0]} {key[1]} covers a point that was hit")
        elif key[0] not in sources:
            failures.append(f"exclusion {key[0]} {key[1]} not checked, its file has no data")
        elif key not in used:
            failures.append(f"exclusion {key[0]} {key[1]} covers no coverage point")

    # per unit
    units = sorted((p.stem for p in (ROOT / "doc" / "units").glob("mcd_*.rst")),
                   key=len, reverse=True)
    table = {unit_of(source, units): [0, 0, 0, 0] for source in rtl}
    for column, counts in ((0, lines), (2, branches)):
        for key, count in counts.items():
            row = table[unit_of(key[0], units)]
            row[column] += count > 0
            row[column + 1] += 1
    print(f"\ncoverage of the {label}, {len(files)} data files, {len(skipped)} lines "
          f"of {len(used)} functions excluded ({EXCLUSIONS.relative_to(ROOT)})")
    print(f"{'unit':<16} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for unit, row in sorted(table.items()):
        print(f"{unit:<16} {cells(row[0], row[1])} {cells(row[2], row[3])}")
    total = summary[-1][1]
    print(f"{'design':<16} {cells(*total[0:2])} {cells(*total[2:4])}")
    print(f"annotated sources in {annotated}")
    if no_data:
        print("no data from known-issue tests that stopped: " + ", ".join(sorted(no_data)))

    # cover points
    print(f"\ncover points: {total[4]} of {total[5]} hit")
    for name, count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'} {count:>10}  {name}")
        if not count:
            failures.append(f"cover point missed: {name}")
    if not covers:
        failures.append("no cover point in the coverage data")

    width = max(len(name) for name, _ in summary)
    print(f"\n{'data':<{width}} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} "
          f"{'cover points':>15}")
    for name, row in summary:
        print(f"{name:<{width}} {cells(*row[0:2])} {cells(*row[2:4])} {row[4]:>7}/{row[5]:<7}")
    for name, hit, count in (("line", *total[0:2]), ("branch", *total[2:4])):
        if percent(hit, count) < COVERAGE_TARGET or not count:
            failures.append(f"{name} coverage {percent(hit, count):.1f}% is below "
                            f"{COVERAGE_TARGET:.0f}%")
    return failures


def previous_times(path):
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            parts = line.split()
            if len(parts) == 5 and parts[0] == "run":
                times[(parts[1], parts[2])] = float(parts[3])
    return times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="")
    parser.add_argument("--test", default="")
    parser.add_argument("--bench", default="")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, default=4)
    parser.add_argument("--quick-build", action="store_true")
    args = parser.parse_args()

    known = read_known()
    jobs = []
    for bench, tests in find_benches():
        if args.bench and bench != (ROOT / args.bench).resolve():
            continue
        for name, builds, seeds in tests:
            if args.test and name != args.test:
                continue
            for b in builds:
                if args.build and b != args.build:
                    continue
                for seed in sorted(seeds | {args.seed}):
                    jobs.append((bench, name, b, seed))
    if not jobs:
        print(f"no test matches TEST={args.test} BUILD={args.build} {args.bench}")
        print("0 passed, 1 failed")
        return 1

    outdir = pathlib.Path(args.out or ROOT / "build" / ("cov" if args.coverage else "sim")).resolve()
    outdir.mkdir(parents=True, exist_ok=True)
    times_file = outdir / "times.txt"
    expected = previous_times(times_file)
    cores = Cores(max(1, args.j))

    # One build per bench and build, and the model once. The top level and
    # its tests go first because they run longest.
    def build_key(bench, b):
        return (bench, "model" if bench == MODEL else b)

    def top(bench):
        return 0 if bench == TOP else 2

    need = sorted({build_key(bench, b) for bench, _, b, _ in jobs},
                  key=lambda key: (top(key[0]), str(key[0]), key[1]))
    results = []
    lock = threading.Lock()
    with concurrent.futures.ThreadPoolExecutor(len(need) + len(jobs)) as pool:
        built = {key: pool.submit(build, *key, outdir, args.coverage, cores, args.build_jobs,
                                  (top(key[0]), rank), args.quick_build)
                 for rank, key in enumerate(need)}

        def one(index, job):
            bench, name, b, seed = job
            rc, mdir, log, _, _ = built[build_key(bench, b)].result()
            if rc != 0:
                result = (job, False, f"build failed, see {log}", log, 0.0, 0.0)
            else:
                rel = bench.relative_to(ROOT).as_posix()
                expect = expected.get((f"{rel}/{name}", b), 0.0)
                held = cores.take(1, (top(bench) + 1, -expect, index))
                try:
                    result = (job, *run(bench, mdir, name, seed, args.timeout, args.coverage))
                finally:
                    cores.give(held)
            with lock:
                results.append(result)
                print(line_of(result, known), flush=True)
            return result

        list(pool.map(one, range(len(jobs)), jobs))
        builds = {key: fut.result() for key, fut in built.items()}

    passed = failed = known_failed = 0
    for result in results:
        if result[1]:
            passed += 1
        elif listed(result, known):
            known_failed += 1
        else:
            failed += 1

    # timing table, slowest first
    rows = [("build", f"{key[0].relative_to(ROOT).as_posix()}", key[1], wall, cpu)
            for key, (_, _, _, wall, cpu) in builds.items()]
    rows += [("run", f"{job[0].relative_to(ROOT).as_posix()}/{job[1]}", job[2], wall, cpu)
             for job, _, _, _, wall, cpu in results]
    rows.sort(key=lambda row: (row[0], -row[4]))
    kept = {}
    if times_file.exists():
        kept = {tuple(line.split()[:3]): line for line in times_file.read_text().splitlines()}
    for row in rows:
        kept[row[:3]] = f"{row[0]} {row[1]} {row[2]} {row[3]:.1f} {row[4]:.1f}"
    times_file.write_text("".join(line + "\n" for line in kept.values()))
    for kind, title in (("build", "builds"), ("run", "slowest tests")):
        chosen = [row for row in rows if row[0] == kind]
        wall = sum(row[3] for row in chosen)
        cpu = sum(row[4] for row in chosen)
        print(f"\n{title}: {len(chosen)} take {wall:.0f} s wall and {cpu:.0f} s CPU in all")
        print(f"  {'wall s':>8} {'CPU s':>8}")
        for row in chosen[:10] if kind == "run" else chosen:
            print(f"  {row[3]:8.1f} {row[4]:8.1f}  {row[1]} {row[2]}")
    print(f"all times in {times_file}\n")

    if known_failed:
        print(f"known issues: {known_failed} failed as listed in dv/known_issues.txt")
    if args.coverage:
        problems = coverage_report(results, outdir, known)
        for problem in problems:
            print(f"COVERAGE FAIL: {problem}")
        if not problems:
            print("coverage targets met")
        failed += len(problems)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def listed(result, known):
    """A listed test counts as a known failure only when it ran and failed its own check."""
    (_, name, b, _), ok, _, log, *_ = result
    if ok or (name, b) not in known or not log.is_file():
        return False
    return "TEST FAILED" in log.read_text(errors="replace")


def line_of(result, known):
    (bench, name, b, seed), ok, why, log, wall, _ = result
    rel = bench.relative_to(ROOT)
    if ok:
        tag = "PASS"
        if (name, b) in known:
            tag = "PASS (listed as known issue, now passes)"
    elif listed(result, known):
        tag = f"KNOWN ({known[(name, b)]}): {why}"
    else:
        tag = f"FAIL: {why} [{log}]"
    return f"{rel}/{name} {b} seed={seed}: {tag} ({wall:.0f} s)"


if __name__ == "__main__":
    sys.exit(main())
