#!/usr/bin/env python3
"""Design the mcd_chflt halfband and anti-alias coefficients.

Prints the halfband coefficients, the anti-alias thresholds and the coefficient
widths for rtl/include/mcd_chflt_defs.vh and writes the anti-alias table
rtl/include/mcd_chflt_aa_coef.vh.
Needs NumPy and SciPy.
"""

import argparse
import pathlib

import numpy as np
from scipy import signal

ROOT = pathlib.Path(__file__).resolve().parent.parent

# band edges in symbol rates: roll-off 0.35 plus a 10% carrier offset
PASS_RS = (1 + 0.35) / 2 + 0.10
STOP_RS = 2.0 - PASS_RS
SPS_MIN = 135301 / 65536
SPS_FRAC = 16

# halfband stages 0 to 3: taps and coefficient fraction bits
HB_STAGES = [(7, 9), (7, 9), (11, 10), (27, 14)]
HB_STOP_DB = 60.0
HB_DIGIT_SEARCH = 3

# anti-alias sets: lower sps bound of sets 1 to 6 and the top of set 6
AA_TAPS = 33
AA_FRAC = 13
AA_SPS_EDGES = [2.45, 3.08, 3.66, 4.14, 4.49, 4.81, 5.0]
AA_WEIGHTS = [1.5, 2.0, 2.0, 2.0, 2.0, 2.0]
AA_FIELD_W = 15
AA_RIPPLE = 0.01
AA_STOP_DB = 50.0


def response(q, frac, freqs):
    n = np.arange(len(q))
    return np.abs(np.exp(-2j * np.pi * np.outer(freqs, n)) @ (q / (1 << frac)))


def csd(value):
    """Nonzero canonical signed digits of an integer as (position, digit)."""
    digits = []
    rest = int(value)
    position = 0
    while rest:
        if rest & 1:
            digit = 2 - (rest & 3)
            digits.append((position, digit))
            rest -= digit
        rest >>= 1
        position += 1
    return digits


def hb_stop(q, frac, edge):
    return 20 * np.log10(response(q, frac, np.linspace(0.5 - edge, 0.5, 1000)).max())


def halfband(taps, frac, edge):
    """Parks-McClellan on the half-length subfilter, rounded half up, then
    each outer coefficient moved by up to HB_DIGIT_SEARCH units where that
    saves a signed digit and the stop band still holds."""
    half = signal.remez((taps + 1) // 2, [0, 2 * edge], [1], fs=1)
    h = np.zeros(taps)
    h[0::2] = half / 2
    h[taps // 2] = 0.5
    q = np.floor(h * (1 << frac) + 0.5).astype(np.int64)
    q[1::2] = 0
    q[taps // 2] = 1 << (frac - 1)
    improved = True
    while improved:
        improved = False
        for k in range(0, taps // 2, 2):
            best = None
            for delta in range(-HB_DIGIT_SEARCH, HB_DIGIT_SEARCH + 1):
                value = q[k] + delta
                if delta == 0 or len(csd(value)) >= len(csd(q[k])):
                    continue
                trial = q.copy()
                trial[k] = trial[taps - 1 - k] = value
                stop = hb_stop(trial, frac, edge)
                if stop < -(HB_STOP_DB + 1) and (best is None or stop < best[0]):
                    best = (stop, value)
            if best:
                q[k] = q[taps - 1 - k] = best[1]
                improved = True
    return q


def anti_alias(lo, hi, weight):
    """Parks-McClellan, scaled to unity DC gain, rounded half up, with the
    rounding residue on the centre tap."""
    h = signal.remez(AA_TAPS, [0, PASS_RS / lo, STOP_RS / hi, 0.5], [1, 0],
                     weight=[1, weight], fs=1)
    h = h / h.sum()
    q = np.floor(h * (1 << AA_FRAC) + 0.5).astype(np.int64)
    mid = AA_TAPS // 2
    q[mid] = (1 << AA_FRAC) - (q.sum() - q[mid])
    return q


def signed_bits(value):
    value = int(value)
    bits = 1
    while not -(1 << (bits - 1)) <= value < (1 << (bits - 1)):
        bits += 1
    return bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "rtl" / "include" / "mcd_chflt_aa_coef.vh"))
    args = parser.parse_args()
    failed = False

    hb_edge = PASS_RS / SPS_MIN / 2
    for stage, (taps, frac) in enumerate(HB_STAGES):
        edge = hb_edge / (1 << (3 - stage))
        q = halfband(taps, frac, edge)
        stop = hb_stop(q, frac, edge)
        ripple = np.abs(response(q, frac, np.linspace(0, edge, 500)) - 1).max()
        terms = sum(len(csd(v)) for v in q[: taps // 2 + 1: 2]) + 1
        print(f"hb{stage} taps {taps} frac {frac} pass {edge:.5f} stop {stop:.1f} dB "
              f"ripple {ripple:.5f} terms {terms}")
        print("  " + ", ".join(str(int(v)) for v in q[: taps // 2 + 1]))
        failed |= stop > -HB_STOP_DB

    sets = [np.zeros(AA_TAPS, dtype=np.int64)]
    sets[0][AA_TAPS // 2] = 1 << AA_FRAC
    for lo, hi, weight in zip(AA_SPS_EDGES[:-1], AA_SPS_EDGES[1:], AA_WEIGHTS):
        q = anti_alias(lo, hi, weight)
        stop = 20 * np.log10(response(q, AA_FRAC, np.linspace(STOP_RS / hi, 0.5, 1000)).max())
        ripple = np.abs(response(q, AA_FRAC, np.linspace(0, PASS_RS / lo, 500)) - 1).max()
        print(f"aa {lo:.2f}-{hi:.2f} pass {PASS_RS / lo:.4f} stop {STOP_RS / hi:.4f} "
              f"peak {stop:.1f} dB ripple {ripple:.5f}")
        failed |= stop > -AA_STOP_DB or ripple > AA_RIPPLE
        sets.append(q)
    for lo in AA_SPS_EDGES[:-1]:
        print(f"  threshold {lo:.2f} = {int(round(lo * (1 << SPS_FRAC)))}")

    half = AA_TAPS // 2 + 1
    widths = [max(signed_bits(q[k]) for q in sets) for k in range(half)]
    print("  coefficient bits a[0] to the centre: " + ", ".join(str(w) for w in widths))
    for index, q in enumerate(sets):
        print(f"  set {index}: " + ", ".join(str(int(v)) for v in q[:half][::-1]))

    # one field per pair, a[0] at the bottom, set 7 is unused and zero
    def fields(q):
        return [f"{'-' if v < 0 else ''}{AA_FIELD_W}'sd{abs(int(v))}" for v in q[:half][::-1]]

    lines = [
        "// generated by scripts/gen_chflt_tables.py, do not edit",
        "",
        "// anti-alias sets, set 0 in the bottom word and a[0] in the bottom field",
        f"localparam [{8 * half * AA_FIELD_W - 1}:0] CHFLT_AA_COEF = {{",
        f"  {{{half * AA_FIELD_W}{{1'b0}}}},",
    ]
    for index, q in reversed(list(enumerate(sets))):
        row = fields(q)
        lines.append("  {")
        for start in range(0, half, 6):
            tail = "," if start + 6 < half else ""
            lines.append("    " + ", ".join(row[start:start + 6]) + tail)
        lines.append("  }" + ("" if index == 0 else ","))
    lines.append("};")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    if failed:
        raise SystemExit("a stage misses its stop band or ripple")


if __name__ == "__main__":
    main()
