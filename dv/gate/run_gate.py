#!/usr/bin/env python3
"""Run a top-level test with the synthesized netlist of one unit in place of its RTL."""

import argparse
import contextlib
import fcntl
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402

BUILD = "small"
CHANNELS, LANES = run_tests.BUILDS[BUILD]
CELL_DIR = pathlib.Path(os.environ.get("FLOW_HOME", "")) / "platforms/asap7/verilog/stdcell"
# a synthesis reads these besides the unit's own sources
SYNTH_INPUTS = ["rtl/include", "syn/config.mk", "syn/builds.mk"]
MIN_FREE_GB = 6

# Every tuner carries its channel number as a parameter, so each one has its
# own netlist.
VARIANTS = {"mcd_ddc": [{"CH": ch} for ch in range(CHANNELS)]}


def git(*args):
    return subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)


def wait_for_memory():
    def free_gb():
        for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
        return 0.0

    if free_gb() < MIN_FREE_GB:
        print(f"waiting for {MIN_FREE_GB} GB of free memory", flush=True)
        while free_gb() < MIN_FREE_GB:
            time.sleep(30)


@contextlib.contextmanager
def turn(step):
    """Holds one lock per step, so that runs started side by side synthesize and verilate one at a time."""
    path = ROOT / "build" / "gate" / f"{step}.lock"
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        wait_for_memory()
        yield


def variant_name(unit, params):
    return unit + "".join(f"_{key}{value}" for key, value in params.items())


def rtl_parameters(unit):
    """Parameters that the unit's RTL declares, with their defaults."""
    text = (ROOT / "rtl" / f"{unit}.v").read_text()
    header = re.search(rf"^module\s+{unit}\s*(#\s*\((.*?)\)\s*)?\(", text, re.S | re.M)
    if not header:
        sys.exit(f"rtl/{unit}.v declares no module {unit}")
    found = re.findall(r"parameter\s+integer\s+(\w+)\s*=\s*(-?\d+)", header.group(2) or "")
    return {name: int(value) for name, value in found}


class Netlist:
    def __init__(self, unit, params, work):
        self.unit = unit
        self.params = params
        self.name = variant_name(unit, params)
        self.work = work / self.name
        base = f"asap7/{unit}_{BUILD}/base"
        self.path = self.work / "results" / base / "1_2_yosys.v"
        self.stat = self.work / "reports" / base / "synth_stat.txt"
        self.stamp = self.work / "gate_commit.txt"

    def reusable(self):
        """The netlist stands when no source it was built from differs from its commit."""
        listed = self.work / "mcd_sources.txt"
        if not (self.path.is_file() and self.stamp.is_file() and listed.is_file()):
            return False
        sources = listed.read_text().split()
        paths = sources + SYNTH_INPUTS
        if git("status", "--porcelain", "--", *paths).stdout.strip():
            return False
        commit = self.stamp.read_text().strip()
        return git("diff", "--quiet", commit, "HEAD", "--", *paths).returncode == 0

    def synthesize(self, cores):
        # A netlist is stamped with its commit only when its inputs were clean.
        head = git("rev-parse", "HEAD").stdout.strip()
        clean = not git("status", "--porcelain", "--", "rtl", *SYNTH_INPUTS).stdout.strip()
        self.stamp.unlink(missing_ok=True)
        for folder in ("logs", "objects", "reports", "results"):
            shutil.rmtree(self.work / folder, ignore_errors=True)
        self.work.mkdir(parents=True, exist_ok=True)
        words = " ".join(f"{key}={value}" for key, value in self.params.items())
        cmd = ["make", "-C", str(ROOT / "syn"), "synth-netlist", f"BUILD={BUILD}",
               f"UNIT={self.unit}", f"UNIT_PARAMS={words}", f"NUM_CORES={cores}"]
        log = self.work / "gate_synth.log"
        rc, wall, _, expired = run_tests.execute(cmd, log, 3600)
        if rc != 0 or expired or not self.path.is_file():
            return False, wall, log
        if clean:
            self.stamp.write_text(head + "\n")
        return True, wall, log

    def cells(self):
        counts = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", self.stat.read_text(), re.M)
        return int(counts[-1]) if counts else None

    def module_text(self):
        """The netlist with every module renamed, so none meets an RTL module or another variant."""
        text = self.path.read_text()
        names = set(re.findall(r"^module\s+(\\\S+|\w+)", text, re.M))
        if self.unit not in names:
            raise ValueError(f"{self.path} has no module {self.unit}")

        def rename(match):
            old = match.group(2)
            if old not in names:
                return match.group(0)
            if old == self.unit:
                return match.group(1) + self.top
            return f"{match.group(1)}\\{self.name}.{old.lstrip(chr(92))}"

        return re.sub(r"^(module\s+|\s+)(\\\S+|\w+)(?=[\s(])", rename, text, flags=re.M)

    @property
    def top(self):
        return f"{self.name}_netlist"

    def ports(self, text):
        body = re.search(rf"^module\s+{self.top}\(.*?\);(.*?)^endmodule", text, re.S | re.M)
        return re.findall(r"^\s*(input|output|inout)\s+(\[\d+:\d+\]\s+)?(\\?\S+);",
                          body.group(1), re.M)


def wrapper(unit, netlists, ports):
    """The unit's module, which picks the netlist synthesized at its own parameter values."""
    declared = rtl_parameters(unit)
    built = {"NUM_CHANNELS": CHANNELS, "NUM_LANES": LANES}
    lines = [f"module {unit}"]
    if declared:
        lines[0] += " #("
        lines += [f"    parameter integer {name} = {value}," for name, value in declared.items()]
        lines[-1] = lines[-1].rstrip(",")
        lines.append(") (")
    else:
        lines[0] += " ("
    lines += [f"    {direction} wire {width or ''}{name}," for direction, width, name in ports]
    lines[-1] = lines[-1].rstrip(",")
    lines.append(");")
    if not declared:
        lines += [f"  {netlists[0].top} u_netlist (.*);",
                  f'  initial $display("GATE NETLIST {netlists[0].name} in %m");',
                  "endmodule", ""]
        return "\n".join(lines)
    keyword = "if"
    for netlist in netlists:
        values = dict(declared)
        values.update({name: built[name] for name in declared if name in built})
        values.update(netlist.params)
        condition = " && ".join(f"{name} == {value}" for name, value in values.items())
        lines += [f"  {keyword} ({condition}) begin : g_netlist",
                  f"    {netlist.top} u_netlist (.*);",
                  f'    initial $display("GATE NETLIST {netlist.name} in %m");',
                  "  end"]
        keyword = "else if"
    lines += ["  else begin : g_netlist",
              f'    initial $fatal(1, "no netlist of {unit} at the parameters of %m");',
              "  end", "endmodule", ""]
    return "\n".join(lines)


def bench_files(unit, netlists, cells):
    """The top-level file list without the unit's RTL and without the checkers bound to it."""
    reached = set()
    for netlist in netlists:
        reached |= {pathlib.Path(f).stem for f in (netlist.work / "mcd_sources.txt").read_text().split()}
    files = []
    for entry in (ROOT / "dv/top/files.f").read_text().split():
        if entry == "-f":
            continue
        if entry.endswith(".f"):
            files += (ROOT / entry).read_text().split()
        else:
            files.append(entry)
    kept, dropped = [], []
    for entry in files:
        path = ROOT / entry
        if entry == f"rtl/{unit}.v":
            dropped.append(entry)
            continue
        bound = re.findall(r"^bind\s+(\w+)", path.read_text(), re.M) if entry.startswith("rtl/sva/") else []
        if any(target in reached for target in bound):
            dropped.append(entry)
            continue
        kept.append(path)
    if f"rtl/{unit}.v" not in dropped:
        raise ValueError(f"rtl/{unit}.v is not in the top-level file list")
    return cells + [ROOT / "syn/models/fakeregfile.v"] + kept, dropped


def run_unit(unit, args, cores):
    row = {"cells": "-", "synth": 0.0, "reused": 0, "build": 0.0, "run": 0.0}
    if not (ROOT / "rtl" / f"{unit}.v").is_file():
        return row, f"FAIL: no rtl/{unit}.v"
    work = ROOT / "build" / "orfs" / BUILD
    netlists = [Netlist(unit, params, work) for params in VARIANTS.get(unit, [{}])]
    declared = rtl_parameters(unit)
    for netlist in netlists:
        if set(netlist.params) - set(declared):
            return row, f"FAIL: {unit} declares no parameter of {netlist.params}"

    # synthesis, or the netlist of an unchanged source
    for netlist in netlists:
        if netlist.reusable():
            row["reused"] += 1
            continue
        with turn("synthesis"):
            ok, wall, log = netlist.synthesize(cores)
        row["synth"] += wall
        if not ok:
            return row, f"FAIL: synthesis of {netlist.name}, see {log}"
    counts = [netlist.cells() for netlist in netlists]
    if None in counts:
        return row, "FAIL: synth_stat.txt gives no cell count"
    row["cells"] = f"{counts[0]}" if len(counts) == 1 else f"{len(counts)}x{max(counts)}"

    # bench with the netlist
    bench = ROOT / "build" / "gate" / unit
    bench.mkdir(parents=True, exist_ok=True)
    cells = [path for path in sorted(CELL_DIR.glob("asap7sc7p5t_*_RVT_*.v")) if "_SEQ_" not in path.name]
    if len(cells) < 4 or not (CELL_DIR / "empty.v").is_file():
        return row, f"FAIL: no ASAP7 cell models in {CELL_DIR}"
    cells += [CELL_DIR / "empty.v", ROOT / "dv/gate/asap7_seq.v"]
    try:
        sources, ports = [], None
        for netlist in netlists:
            text = netlist.module_text()
            found = netlist.ports(text)
            if ports is not None and found != ports:
                return row, f"FAIL: the ports of {netlist.name} differ from the other variants"
            ports = found
            target = bench / f"{netlist.name}_netlist.v"
            target.write_text(text)
            sources.append(target)
        (bench / f"{unit}_gate.sv").write_text(wrapper(unit, netlists, ports))
        files, dropped = bench_files(unit, netlists, cells)
    except (ValueError, AttributeError) as error:
        return row, f"FAIL: {error}"
    files = [bench / f"{unit}_gate.sv", *sources, *files]
    (bench / "files.f").write_text("".join(f"{path}\n" for path in files))
    checkers = " ".join(entry for entry in dropped if entry.startswith("rtl/sva/")) or "none"
    print(f"{unit}: netlist in place of rtl/{unit}.v, checkers left out: {checkers}", flush=True)

    run_tests.BUILD_TIMEOUT = args.build_timeout
    with turn("verilator"):
        rc, mdir, log, wall, _ = run_tests.build(bench, BUILD, ROOT / "build" / "gate" / "sim", False,
                                                 run_tests.Cores(cores), cores, 0)
    row["build"] = wall
    if rc != 0:
        return row, f"FAIL: Verilator build, see {log}"

    passed, why, log, wall, _ = run_tests.run(bench, mdir, args.test, args.seed, args.timeout, False)
    row["run"] = wall
    used = re.findall(r"^GATE NETLIST (\S+) in", log.read_text(errors="replace"), re.M)
    missing = [netlist.name for netlist in netlists if netlist.name not in used]
    if missing:
        return row, f"FAIL: netlist not instantiated ({', '.join(missing)}), see {log}"
    if not passed:
        return row, f"FAIL: {why}, see {log}"
    return row, f"PASS ({len(used)} instances)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=4 * 3600)
    parser.add_argument("--build-timeout", type=int, default=4 * 3600)
    args = parser.parse_args()

    rows = []
    for unit in args.units:
        row, result = run_unit(unit, args, args.j)
        synth = "reused" if row["reused"] and not row["synth"] else f"{row['synth']:.0f} s"
        line = (f"{unit:<14} {row['cells']:>9} {args.test} seed={args.seed} {result} "
                f"(synthesis {synth}, build {row['build']:.0f} s, run {row['run']:.0f} s)")
        print(line, flush=True)
        rows.append(result.startswith("PASS"))
    if len(rows) > 1:
        print(f"{sum(rows)} passed, {len(rows) - sum(rows)} failed")
    return 0 if all(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
