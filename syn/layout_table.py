#!/usr/bin/env python3
"""Print the layout table of the README from the sign-off reports of make pnr."""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
CHECKS = ["unrouted nets", "drc violations", "WC setup wns", "WC hold wns", "BC setup wns",
          "BC hold wns"]


def row(report):
    work = report.parents[4]
    text = report.read_text()
    cells = re.search(r"^cells (\d+)$", text, re.M)
    found = dict((name, (verdict, value)) for verdict, name, value in
                 re.findall(r"^(pass|fail) (.+) (-?[\d.]+)(?: ps)?$", text, re.M))
    if not cells or "end of report" not in text or any(name not in found for name in CHECKS):
        sys.exit(f"{report} is incomplete")

    # peak memory of the flow steps, from their logs
    peaks = [int(kb) for log in (work / "logs").rglob("*.log")
             for kb in re.findall(r"Peak memory: (\d+)KB", log.read_text(errors="replace"))]
    commit = work / "commit.txt"
    figures = [found[name][1] for name in CHECKS]
    clean = all(verdict == "pass" for verdict, _ in found.values())
    return (f"| {work.name} | {work.parent.name} | {int(cells.group(1)):,} | "
            + " | ".join(f"{float(value):+.1f}" for value in figures[2:])
            + f" | {figures[0]} | {figures[1]} | "
            + (f"{max(peaks) / 1e6:.1f} GB" if peaks else "unknown") + " | "
            + (commit.read_text().strip() if commit.exists() else "unknown") + " | "
            + ("clean" if clean else "fails") + " |")


def main():
    build = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else ROOT / "build"
    reports = sorted(build.glob("orfs/*/*/reports/asap7/*/base/signoff.rpt"))
    if not reports:
        sys.exit(f"no sign-off report under {build}/orfs")
    print("| unit | build | cells | WC setup ps | WC hold ps | BC setup ps | BC hold ps "
          "| unrouted | DRC | peak memory | commit | result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|")
    for report in reports:
        print(row(report))


if __name__ == "__main__":
    main()
