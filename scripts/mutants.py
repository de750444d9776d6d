#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import random
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
COUNT = 30
COPY = ["rtl", "dv", "sw", "scripts"]

# unit: (rtl file glob, bench folder whose tests must catch its mutants)
UNITS = {
    "in": ("mcd_in*.v", "dv/unit/in"),
    "ddc": ("mcd_ddc*.v", "dv/unit/ddc"),
    "sched": ("mcd_sched*.v", "dv/unit/sched"),
    "chflt": ("mcd_chflt*.v", "dv/unit/chflt"),
    "tim": ("mcd_tim*.v", "dv/unit/tim"),
    "mf": ("mcd_mf*.v", "dv/unit/mf"),
    "eq": ("mcd_eq*.v", "dv/unit/eq"),
    "car": ("mcd_car*.v", "dv/unit/car"),
    "demap": ("mcd_demap*.v", "dv/unit/demap"),
    "out": ("mcd_out*.v", "dv/unit/out"),
    "ctl": ("mcd_ctl*.v", "dv/unit/ctl"),
}

# fault operators, tried in this order of preference after a seeded shuffle
OPERATORS = [
    ("&&", "||"),
    ("||", "&&"),
    (" == ", " != "),
    (" != ", " == "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"vld|valid|tok|flush|restart|ontime|epoch|state|count|cnt|gate|grant|busy|"
    r"full|empty|ptr|sel|hold|elig|lock|track|pend|drop|ready|commit|admit|load_vld"
)
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|module|endmodule|wire\s|reg\s|integer|genvar|for\s*\()")
BRANCH = re.compile(r"^\s*(if|else if|end else if|case|assign\s+\w*(vld|valid|ready))\b|rst_n")


def candidates():
    rows = []
    for unit, (pattern, _) in UNITS.items():
        for path in sorted((ROOT / "rtl").glob(pattern)):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text):
                    continue
                code = text.split("//", 1)[0]
                ops = [(a, b) for a, b in OPERATORS if a in code and not (a == "!" and "!=" in code)]
                if not ops:
                    continue
                kind = "control" if (CONTROL_WORDS.search(code) or BRANCH.search(code)) else "datapath"
                rows.append((unit, path.relative_to(ROOT).as_posix(), number, kind, code))
    return rows


def shuf(lines, seed):
    source = f"mcd-mutants-{seed}"
    with tempfile.NamedTemporaryFile("w", delete=False) as fh:
        fh.write(source * 4096)
        name = fh.name
    out = subprocess.run(["shuf", f"--random-source={name}"], input="\n".join(lines),
                         capture_output=True, text=True, check=True).stdout
    os.unlink(name)
    return out.splitlines()


def draw(args):
    existing = read_table()
    if existing and not args.add:
        sys.exit(f"{TABLE} exists; draws only add rows (use --add)")
    rows = candidates()
    taken = {(r["file"], int(r["line"])) for r in existing}
    rng = random.Random(args.seed)
    new = []
    for kind in ("control", "datapath"):
        pool = [f"{u}\t{f}\t{n}" for u, f, n, k, _ in rows if k == kind and (f, n) not in taken]
        for entry in shuf(pool, f"{args.seed}-{kind}")[: args.count // 2]:
            unit, file, number = entry.split("\t")
            code = (ROOT / file).read_text().splitlines()[int(number) - 1]
            ops = [(a, b) for a, b in OPERATORS if a in code.split("//", 1)[0]
                   and not (a == "!" and "!=" in code)]
            old, repl = rng.choice(ops)
            new_text = code.replace(old, repl, 1)
            new.append({"id": "", "unit": unit, "file": file, "line": number, "kind": kind,
                        "old": code.strip(), "new": new_text.strip(), "bench": UNITS[unit][1]})
    # rows keep their ids, new rows continue from the highest
    last = max((int(r["id"][1:]) for r in existing), default=0)
    for i, row in enumerate(new, last + 1):
        row["id"] = f"M{i:02d}"
    write_table(existing + new)
    print(f"{len(new)} rows added to {TABLE.relative_to(ROOT)}")


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as fh:
        lines = [l for l in fh if not l.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "bench"]


def write_table(rows):
    with open(TABLE, "w") as fh:
        fh.write("# deliberate test bugs: each row is applied to a copy of the tree, never to the product\n")
        writer = csv.DictWriter(fh, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({k: row[k] for k in FIELDS})


def bench_tests(bench):
    tests = {}
    for line in (ROOT / bench / "tests.txt").read_text().splitlines():
        line = line.split("#", 1)[0].split()
        if line:
            tests[line[0]] = line[1:] or ["small"]
    return tests


def mutate(row, workdir):
    """Copy what a build needs and apply the row; return the copy or why not."""
    tree = workdir / row["id"]
    for folder in COPY:
        shutil.copytree(ROOT / folder, tree / folder, ignore=shutil.ignore_patterns("__pycache__"))
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        same = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(same) != 1:
            return None
        number = same[0]
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return tree


def run_one(row, workdir, cores, timeout):
    """Run a row against its test, or against its whole bench when it names none."""
    bench, _, test = row["bench"].partition(":")
    tree = mutate(row, workdir)
    if tree is None:
        return "line gone", []
    tests = bench_tests(bench)
    if test and test not in tests:
        return f"test {test} is not in {bench}/tests.txt", []
    builds = tests[test] if test else ["small"]
    cmd = [sys.executable, "scripts/run_tests.py", "--bench", bench,
           "--build", "small" if "small" in builds else builds[0],
           "--out", str(tree / "build"), "--timeout", str(timeout),
           "-j", str(cores), "--build-jobs", str(cores)]
    if test:
        cmd += ["--test", test, "--quick-build"]
    proc = subprocess.run(cmd, cwd=tree, capture_output=True, text=True)
    shutil.rmtree(tree, ignore_errors=True)
    out = proc.stdout
    if "build failed" in out:
        return "does not build", []
    # a wall-clock time-out is no kill, the cycle watchdog of a testbench is one
    failed = {line.split(" ", 1)[0].rsplit("/", 1)[-1] for line in out.splitlines()
              if ": FAIL" in line and "wall-clock time-out" not in line}
    killers = [name for name in tests if name in failed]
    if killers:
        return "killed by " + killers[0], killers
    if "wall-clock time-out" in out:
        return "survived (time-out)", []
    if not re.search(r"^\d+ passed, \d+ failed$", out, re.M):
        return "run did not finish: " + (proc.stderr.strip().splitlines() or ["no output"])[-1], []
    return "survived", []


def run_rows(rows, args):
    """Run rows in parallel, each with its own share of the cores."""
    total = args.j or os.cpu_count() or 2
    share = min(total, max(1, args.row_jobs))
    workdir = pathlib.Path(tempfile.mkdtemp(prefix="mcd_mut_"))
    # the top-level bench takes longest, so its rows start first
    order = sorted(rows, key=lambda row: not row["bench"].startswith("dv/top"))
    try:
        with concurrent.futures.ThreadPoolExecutor(max(1, total // share)) as pool:
            futures = {pool.submit(run_one, row, workdir, share, args.timeout): row for row in order}
            results = {}
            for future in concurrent.futures.as_completed(futures):
                row = futures[future]
                results[row["id"]] = future.result()
                print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
                      f"{row['bench']} {results[row['id']][0]}", flush=True)
    finally:
        shutil.rmtree(workdir, ignore_errors=True)
    return [(row, *results[row["id"]]) for row in rows]


def run(args):
    rows = read_table()
    if not rows:
        print("no mutant table")
        print("0 passed, 1 failed")
        return 1
    units = None
    if args.ci:
        if not CI_UNITS.exists():
            print(f"{CI_UNITS.relative_to(ROOT)} is missing")
            print("0 passed, 1 failed")
            return 1
        units = set(CI_UNITS.read_text().split())
    rows = [r for r in rows if (units is None or r["unit"] in units)
            and (not args.id or r["id"] in args.id)]
    if not rows:
        print("mutants: no unit has joined CI yet")
        return 0
    waived = read_waivers()
    failures = 0
    for row, outcome, _ in run_rows(rows, args):
        # a row whose line is gone or that does not build is no kill: it leaves
        # the table, and a later draw adds its replacement
        excused = outcome == "survived" and row["id"] in waived
        if not outcome.startswith("killed") and not excused:
            failures += 1
    print(f"mutants: {len(rows) - failures} killed or waived, {failures} survived or failed to run")
    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


def find(args):
    """Run rows against their whole bench and record the test that kills each."""
    rows = read_table()
    chosen = [dict(row, bench=row["bench"].partition(":")[0]) for row in rows
              if not args.id or row["id"] in args.id]
    found = {}
    for row, outcome, killers in run_rows(chosen, args):
        if killers:
            found[row["id"]] = f"{row['bench']}:{killers[0]}"
        if len(killers) > 1:
            print(f"{row['id']} also killed by {' '.join(killers[1:])}")
    for row in rows:
        row["bench"] = found.get(row["id"], row["bench"])
    write_table(rows)
    print(f"{len(found)} of {len(chosen)} rows name the test that kills them")
    return 0 if len(found) == len(chosen) else 1


def read_waivers():
    path = ROOT / "dv" / "mutants" / "waivers.txt"
    out = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, why = line.partition(" ")
                out[key] = why.strip()
    return out


def apply(args):
    rows = {r["id"]: r for r in read_table()}
    if args.id not in rows:
        sys.exit(f"{args.id} is not in {TABLE.relative_to(ROOT)}")
    row = rows[args.id]
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    same = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(same) != 1:
        sys.exit(f"{args.id}: line gone")
    lines[same[0]] = lines[same[0]].replace(row["old"], row["new"], 1)
    text = "".join(lines)
    if args.rename:
        module = pathlib.Path(row["file"]).stem
        text = re.sub(rf"^module {module}\b", f"module {args.rename}", text, count=1, flags=re.M)
    pathlib.Path(args.to).write_text(text)
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", default="1")
    d.add_argument("--count", type=int, default=COUNT)
    d.add_argument("--add", action="store_true")
    for name in ("run", "find"):
        r = sub.add_parser(name)
        r.add_argument("id", nargs="*")
        r.add_argument("--ci", action="store_true")
        r.add_argument("-j", type=int, default=0)
        r.add_argument("--row-jobs", type=int, default=2)
        r.add_argument("--timeout", type=int, default=900)
    a = sub.add_parser("apply")
    a.add_argument("id")
    a.add_argument("--to", required=True)
    a.add_argument("--rename", default="")
    args = parser.parse_args()
    if args.cmd == "draw":
        return draw(args)
    if args.cmd == "apply":
        return apply(args)
    if args.cmd == "find":
        return find(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
