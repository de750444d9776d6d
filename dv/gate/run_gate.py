#!/usr/bin/env python3
"""Run one top-level test on the synthesized small-build netlist."""

import argparse
import os
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--test", default="bringup_8psk_lane0")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=6 * 3600)
    args = parser.parse_args()

    netlist = pathlib.Path(args.netlist)
    cell_dir = pathlib.Path(os.environ.get("FLOW_HOME", "")) / "platforms/asap7/verilog/stdcell"
    cells = sorted(cell_dir.glob("asap7sc7p5t_*_RVT_*.v"))
    if not netlist.is_file() or not cells:
        print(f"netlist {netlist} or ASAP7 cell models in {cell_dir} not found")
        return 1

    # The netlist's top is renamed, so that the wrapper can stand in for it.
    work = ROOT / "build" / "gate"
    work.mkdir(parents=True, exist_ok=True)
    text, count = re.subn(r"^module mcd_top\(", "module mcd_top_netlist(", netlist.read_text(),
                          flags=re.M)
    if count != 1:
        print(f"{netlist} has no module mcd_top")
        return 1
    (work / "netlist.v").write_text(text)

    # bench and model of dv/top, without the RTL and the checkers bound to it
    bench = [line for line in (ROOT / "dv/top/files.f").read_text().split()
             if not line.startswith(("-f", "rtl/"))]
    if any("sva" in line for line in bench) or "dv/top/tb.sv" not in bench:
        print("unexpected file list of dv/top")
        return 1
    files = [ROOT / "dv/gate/mcd_top.sv", work / "netlist.v", *cells,
             ROOT / "syn/models/fakeregfile.v", *(ROOT / line for line in bench)]
    (work / "files.f").write_text("".join(f"{path}\n" for path in files))

    # a netlist of this size verilates for far longer than a bench
    run_tests.BUILD_TIMEOUT = args.timeout
    jobs = os.cpu_count() or 2
    rc, mdir, log, _, _ = run_tests.build(work, "small", ROOT / "build", False,
                                          run_tests.Cores(jobs), jobs, 0)
    if rc != 0:
        print(f"build failed, see {log}")
        return 1
    passed, why, log, _, _ = run_tests.run(work, mdir, args.test, args.seed, args.timeout, False)
    finish = re.search(r"\$finish at (\d+)ns", log.read_text(errors="replace"))
    cycles = f"{int(finish.group(1)) * 2 // 5} cycles" if finish else "no $finish"
    print(f"{args.test} seed={args.seed}, {cycles}: {'PASS' if passed else 'FAIL: ' + why}")
    print(f"netlist {netlist}, log {log}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
