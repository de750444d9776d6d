#!/usr/bin/env python3
"""Build and run the Verilator testbenches under dv/."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILDS = {"small": (8, 1), "large": (32, 2)}
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--top-module", "tb",
    "-O2", "-CFLAGS", "-O1", "-CFLAGS", "-std=gnu11 -Wno-unused-result",
    "-I" + str(ROOT / "rtl" / "include"), "-I" + str(ROOT / "sw"),
]

# Coverage puts one insert per point into a single slow function that gcc
# takes over ten minutes to compile at -O1, so slow code is built at -O0.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user",
                  "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_FAST=-O1"]
COVERAGE_TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"


def find_benches():
    benches = []
    for cfg in sorted(ROOT.glob("dv/**/tests.txt")):
        bench = cfg.parent
        tests = []
        for line in cfg.read_text().splitlines():
            line = line.split("#", 1)[0].split()
            if not line:
                continue
            name, builds = line[0], line[1:] or ["small"]
            for build in builds:
                if build not in BUILDS:
                    sys.exit(f"{cfg}: unknown build {build}")
            tests.append((name, builds))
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


def build(bench, build_name, outdir, coverage):
    channels, lanes = BUILDS[build_name]
    mdir = outdir / build_name / bench.relative_to(ROOT).as_posix().replace("/", "_")
    mdir.mkdir(parents=True, exist_ok=True)
    flags = VERILATOR_FLAGS
    if coverage:
        index = flags.index("-O1")
        flags = flags[:index - 1] + flags[index + 1:] + COVERAGE_FLAGS
    cmd = ["verilator", *flags, "--Mdir", str(mdir), "-j", "2",
           f"-DMCD_NUM_CHANNELS={channels}", f"-DMCD_NUM_LANES={lanes}",
           "-f", str(bench / "files.f")]
    log = mdir / "build.log"
    with open(log, "w") as fh:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    return rc, mdir, log


def run(mdir, name, seed, timeout, coverage):
    log = mdir / f"{name}.seed{seed}.log"
    cmd = [str(mdir / "Vtb"), f"+test={name}", f"+seed={seed}",
           f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if coverage:
        data = coverage_file(mdir, name, seed)
        data.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{data}")
    start = time.time()
    try:
        with open(log, "w") as fh:
            rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT,
                                 timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"wall-clock time-out after {timeout} s", log
    text = log.read_text(errors="replace")
    passed = rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    why = ""
    if not passed:
        bad = [l for l in text.splitlines() if "FAILED" in l or "Error" in l or "Assertion" in l]
        why = bad[0] if bad else f"exit code {rc}, no TEST PASSED line"
    return passed, why, log


def coverage_file(mdir, name, seed):
    return mdir / f"{name}.seed{seed}.dat"


def read_exclusions():
    if not EXCLUSIONS.exists():
        return None, [f"{EXCLUSIONS.relative_to(ROOT)} is missing"]
    excluded, errors = {}, []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        first, _, last = parts[1].partition("-") if len(parts) == 3 else ("", "", "")
        if not first.isdigit() or not (last or first).isdigit():
            errors.append(f"{EXCLUSIONS.name}:{number}: expected file, line or range, and reason")
            continue
        for source_line in range(int(first), int(last or first) + 1):
            excluded[(parts[0], source_line)] = parts[2]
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


def coverage_report(results, outdir, build_name, seed, known):
    failures = []
    data, no_data = [], []
    for (bench, name, b), ok, why, log in results:
        path = coverage_file(log.parent, name, seed)
        if path.exists() and path.stat().st_size > 0:
            data.append(path)
        elif not ok and (name, b) in known:
            no_data.append(name)
        else:
            failures.append(f"no coverage data from {name} ({path})")
    excluded, errors = read_exclusions()
    failures += errors
    if not data:
        failures.append("no coverage data at all")
        return failures

    # merge and annotate with the tool
    merged = outdir / build_name / "merged.dat"
    annotated = outdir / build_name / "annotated"
    for cmd in (["verilator_coverage", "--write", str(merged), *map(str, data)],
                ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                 str(merged)]):
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
        if proc.returncode != 0 or not pathlib.Path(cmd[2]).exists():
            failures.append(f"{' '.join(cmd[:2])} failed: {proc.stderr.strip()[:300]}")
            return failures
    points = read_points(merged)

    # Instances and benches are merged by dropping the hierarchy, so a point
    # counts as hit when any instance in any test reached it. Case items are
    # line points in Verilator and are counted as branches here as well.
    rtl = [f for f in (ROOT / "rtl" / "mcd.f").read_text().split() if f.endswith(".v")]
    units = sorted((p.stem for p in (ROOT / "doc" / "units").glob("mcd_*.rst")),
                   key=len, reverse=True)
    excluded = excluded or {}
    used, reached = set(), set()
    lines, branches = {}, {}
    for fields, count in points:
        source = fields.get("f", "")
        if source not in rtl or fields.get("t") not in ("line", "branch"):
            continue
        numbers = span(fields)
        for number in numbers:
            if (source, number) not in excluded:
                lines[(source, number)] = lines.get((source, number), 0) + count
        if fields["t"] == "branch" or fields.get("o") == "case":
            number = int(fields.get("l", 0))
            numbers.add(number)
            if (source, number) not in excluded:
                key = (source, number, fields.get("n"), fields.get("o"))
                branches[key] = branches.get(key, 0) + count
        for number in numbers:
            if (source, number) in excluded:
                used.add((source, number))
                if count:
                    reached.add((source, number))

    # an exclusion must land on points that were never reached
    for key in sorted(reached):
        failures.append(f"exclusion {key[0]} {key[1]} covers a point that was hit")
    unused = {key[0] for key in set(excluded) - used}
    for source in sorted(unused):
        if not any(key[0] == source for key in used):
            failures.append(f"exclusions of {source} match no coverage point")

    table = {unit_of(source, units): [0, 0, 0, 0] for source in rtl}
    for column, counts in ((0, lines), (2, branches)):
        for key, count in counts.items():
            row = table[unit_of(key[0], units)]
            row[column] += count > 0
            row[column + 1] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def cells(hit, total):
        figure = f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"
        return f"{hit:>7}/{total:<7} {figure}"

    print(f"\ncoverage of the {build_name} build, {len(data)} data files, "
          f"{len(used)} lines excluded ({EXCLUSIONS.relative_to(ROOT)})")
    print(f"{'unit':<16} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total = [0, 0, 0, 0]
    for unit, row in sorted(table.items()):
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:<16} {cells(row[0], row[1])} {cells(row[2], row[3])}")
    print(f"{'design':<16} {cells(total[0], total[1])} {cells(total[2], total[3])}")
    print(f"annotated sources in {annotated}")
    if no_data:
        print("no data from known-issue tests that stopped: " + ", ".join(sorted(no_data)))
    for name, hit, count in (("line", *total[:2]), ("branch", *total[2:])):
        if percent(hit, count) < COVERAGE_TARGET or not count:
            failures.append(f"{name} coverage {percent(hit, count):.1f}% is below "
                            f"{COVERAGE_TARGET:.0f}%")

    # cover points
    covers = {}
    for fields, count in points:
        if fields.get("t") == "user":
            label = f"{fields['f']}:{fields['l']} {fields.get('o', '')}"
        elif fields.get("t") == "covergroup":
            label = f"{fields['f']}:{fields['l']} {fields.get('h', '')}"
        else:
            continue
        covers[label] = covers.get(label, 0) + count
    print(f"\ncover points: {sum(c > 0 for c in covers.values())} of {len(covers)} hit")
    for label, count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'} {count:>10}  {label}")
        if not count:
            failures.append(f"cover point missed: {label}")
    if not covers:
        failures.append("no cover point in the coverage data")
    return failures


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
    args = parser.parse_args()

    known = read_known()
    jobs = []
    for bench, tests in find_benches():
        if args.bench and bench != (ROOT / args.bench).resolve():
            continue
        for name, builds in tests:
            if args.test and name != args.test:
                continue
            for b in builds:
                if args.build and b != args.build:
                    continue
                jobs.append((bench, name, b))
    if not jobs:
        print(f"no test matches TEST={args.test} BUILD={args.build} {args.bench}")
        print("0 passed, 1 failed")
        return 1

    outdir = pathlib.Path(args.out or ROOT / "build" / ("cov" if args.coverage else "sim"))
    need = sorted({(bench, b) for bench, _, b in jobs})
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.j // 2)) as pool:
        futs = {pool.submit(build, bench, b, outdir, args.coverage): (bench, b) for bench, b in need}
        for fut in concurrent.futures.as_completed(futs):
            built[futs[fut]] = fut.result()

    results = []

    def one(job):
        bench, name, b = job
        rc, mdir, log = built[(bench, b)]
        if rc != 0:
            return job, False, f"build failed, see {log}", log
        return (job, *run(mdir, name, args.seed, args.timeout, args.coverage))

    with concurrent.futures.ThreadPoolExecutor(args.j) as pool:
        for job, ok, why, log in pool.map(one, jobs):
            results.append((job, ok, why, log))

    passed = failed = known_failed = 0
    for (bench, name, b), ok, why, log in results:
        rel = bench.relative_to(ROOT)
        if ok:
            passed += 1
            tag = "PASS"
            if (name, b) in known:
                tag = "PASS (listed as known issue, now passes)"
        elif (name, b) in known:
            known_failed += 1
            tag = f"KNOWN ({known[(name, b)]}): {why}"
        else:
            failed += 1
            tag = f"FAIL: {why} [{log}]"
        print(f"{rel}/{name} {b} seed={args.seed}: {tag}")
    if known_failed:
        print(f"known issues: {known_failed} failed as listed in dv/known_issues.txt")
    print(f"{passed} passed, {failed} failed")
    if args.coverage:
        builds = sorted({b for _, _, b in jobs})
        problems = []
        for b in builds:
            problems += coverage_report([r for r in results if r[0][2] == b], outdir, b, args.seed, known)
        for problem in problems:
            print(f"COVERAGE FAIL: {problem}")
        if not problems:
            print("coverage targets met")
        failed += len(problems)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
