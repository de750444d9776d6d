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


def build(bench, build_name, outdir):
    channels, lanes = BUILDS[build_name]
    mdir = outdir / build_name / bench.relative_to(ROOT).as_posix().replace("/", "_")
    mdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--Mdir", str(mdir), "-j", "2",
           f"-DMCD_NUM_CHANNELS={channels}", f"-DMCD_NUM_LANES={lanes}",
           "-f", str(bench / "files.f")]
    log = mdir / "build.log"
    with open(log, "w") as fh:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    return rc, mdir, log


def run(mdir, name, seed, timeout):
    log = mdir / f"{name}.seed{seed}.log"
    cmd = [str(mdir / "Vtb"), f"+test={name}", f"+seed={seed}",
           f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="")
    parser.add_argument("--test", default="")
    parser.add_argument("--bench", default="")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=str(ROOT / "build" / "sim"))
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

    outdir = pathlib.Path(args.out)
    need = sorted({(bench, b) for bench, _, b in jobs})
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.j // 2)) as pool:
        futs = {pool.submit(build, bench, b, outdir): (bench, b) for bench, b in need}
        for fut in concurrent.futures.as_completed(futs):
            built[futs[fut]] = fut.result()

    results = []

    def one(job):
        bench, name, b = job
        rc, mdir, log = built[(bench, b)]
        if rc != 0:
            return job, False, f"build failed, see {log}", log
        return (job, *run(mdir, name, args.seed, args.timeout))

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
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
