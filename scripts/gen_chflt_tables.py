#!/usr/bin/env python3
"""Design the mcd_chflt halfband and anti-alias coefficients.

Prints the halfband coefficients, the anti-alias thresholds and the coefficient
widths for rtl/include/mcd_chflt_defs.vh, measures the compensating sets and
writes the anti-alias table rtl/include/mcd_chflt_aa_coef.vh.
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
AA_WORDS = 16

# sets 7 to 13 for hb = 0, a[16] (centre) down to a[0]. Set s + 7 has the band
# edges of set s and a pass band that follows the inverse of the droop of the
# five-stage CIC. They were designed by weighted least squares with Lawson
# reweighting, the pass-band error weighted by the droop, and rounded as the
# plain sets with the residue on the centre tap.
AA_COMP_SETS = [
    [12824, -1573, -2300, 3053, -2531, 1571, -615, -107, 516, -636, 553, -373, 186, -46, -28, 48, -34],
    [8294, 1684, -2971, 1165, 625, -1172, 638, 161, -544, 384, 1, -239, 206, -27, -108, 97, 49],
    [5992, 2697, -1570, -873, 1009, 191, -661, 104, 374, -192, -165, 171, 43, -112, 7, 68, 9],
    [4960, 2886, -531, -1270, 159, 719, -67, -440, 31, 272, -13, -163, 3, 91, 3, -52, -12],
    [4284, 2804, 62, -1133, -360, 534, 351, -235, -273, 76, 184, -1, -105, -25, 51, 32, -8],
    [3904, 2747, 431, -935, -629, 256, 482, 41, -287, -146, 116, 135, -17, -88, -28, 34, 32],
    [3696, 2698, 622, -774, -713, 67, 457, 190, -187, -210, 10, 130, 56, -48, -57, -10, 17],
]
CIC_STAGES = 5
# samples per symbol times R at 40 Msym/s and hb = 0
RS_MAX_SPS_R = 10.0
COMP_ERROR = 0.04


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


def droop(freqs):
    return np.sinc(freqs) ** CIC_STAGES


def cic(freqs, ratio):
    """Five-stage CIC of ratio R at its output rate, unity gain at DC."""
    safe = np.where(freqs == 0, 1, freqs)
    gain = np.sin(np.pi * safe) / (ratio * np.sin(np.pi * safe / ratio))
    return np.where(freqs == 0, 1.0, np.abs(gain) ** CIC_STAGES)


def booth_digits(value, bits):
    """Radix-4 Booth digits of value in bits-bit two's complement, row 0 first."""
    def bit(j):
        return 0 if j < 0 else (int(value) >> min(j, bits - 1)) & 1
    return [bit(2 * row - 1) + bit(2 * row) - 2 * bit(2 * row + 1) for row in range((bits + 1) // 2)]


def zero_offset(q, widths):
    """Pruning correction of an all-zero delay line, in units of 2^-AA_FRAC."""
    drop = AA_FRAC - 3
    total = 0
    for k, bits in enumerate(widths):
        for row, digit in enumerate(booth_digits(q[k], bits)):
            place = 2 * row
            if digit == 0 or place >= drop:
                continue
            if digit == 2:
                mean = (1 << (drop - 1)) - (1 << place)
            elif digit == -2:
                mean = 1 << (drop - 1)
            else:
                mean = ((1 << drop) - (1 << place)) >> 1
            lost = 0 if digit > 0 else (1 << drop) - (1 << place)
            total += mean - lost
    return total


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

    # compensating sets, measured as their product with the droop
    for index, centre_first in enumerate(AA_COMP_SETS):
        q = np.array(centre_first[::-1] + centre_first[1:], dtype=np.int64)
        lo = SPS_MIN if index == 0 else AA_SPS_EDGES[index - 1]
        grid = np.linspace(0, PASS_RS / lo, 500)
        error = np.abs(response(q, AA_FRAC, grid) * droop(grid) - 1).max()
        gain = 20 * np.log10(response(q, AA_FRAC, np.linspace(0, 0.5, 1000)).max())
        text = f"aa {index + 7} pass {PASS_RS / lo:.4f} error {error:.4f} gain {gain:+.1f} dB"
        failed |= error > COMP_ERROR or q.sum() != 1 << AA_FRAC
        if index > 0:
            edge = STOP_RS / AA_SPS_EDGES[index]
            stop = 20 * np.log10(response(q, AA_FRAC, np.linspace(edge, 0.5, 1000)).max())
            text += f" stop {edge:.4f} peak {stop:.1f} dB"
            failed |= stop > -AA_STOP_DB
        lift = 20 * np.log10((response(q, AA_FRAC, np.linspace(0, 0.5, 1000))
                              * droop(np.linspace(0, 0.5, 1000))).max())
        print(text + f" product peak {lift:+.2f} dB")
        sets.append(q)

        # band flatness at every admitted R, symbol rates up to 40 Msym/s
        hi = AA_SPS_EDGES[index]
        worst = {}
        for sps in np.linspace(lo, hi, 8):
            grid = np.linspace(0, PASS_RS / sps, 200)
            gain = response(q, AA_FRAC, grid)
            for ratio in range(2, 65):
                if sps * ratio >= RS_MAX_SPS_R - 1e-9:
                    level = np.abs(20 * np.log10(gain * cic(grid, ratio))).max()
                    key = "R 2" if ratio == 2 else "R 3 to 64"
                    worst[key] = max(worst.get(key, 0.0), level)
        for key, level in worst.items():
            print(f"  {key}: band within {level:.2f} dB")

    # band edges of a carrier 9.5% of rs off at roll-off 0.20, 2.5 sps and R 8
    edges = np.array([-0.6 + 0.095, 0.6 + 0.095]) / 2.5
    tilt = 20 * np.log10(cic(np.abs(edges), 8))
    flat = tilt + 20 * np.log10(response(sets[8], AA_FRAC, np.abs(edges)))
    print(f"  tilt at R 8, 2.5 sps: cic {tilt[0]:.2f}, {tilt[1]:.2f} dB, with set 8 "
          f"{flat[0]:.2f}, {flat[1]:.2f} dB")
    kept = 20 * np.log10(droop(np.abs(edges) * 2.5 / (2 * SPS_MIN)))
    print(f"  tilt at hb 1, {SPS_MIN:.3f} sps, large R: {kept[0]:.2f}, {kept[1]:.2f} dB")

    half = AA_TAPS // 2 + 1
    widths = [max(signed_bits(q[k]) for q in sets) for k in range(half)]
    print("  coefficient bits a[0] to the centre: " + ", ".join(str(w) for w in widths))
    print(f"  booth rows per part: {sum((w + 1) // 2 for w in widths)}")
    peak = max(np.abs(q).sum() for q in sets)
    print(f"  largest sum of coefficient magnitudes: {peak} ({peak / (1 << AA_FRAC):.3f})")
    for index, q in enumerate(sets):
        offset = zero_offset(q, widths)
        print(f"  set {index}: zero line {offset} ({(offset + (1 << (AA_FRAC - 1))) >> AA_FRAC} lsb): "
              + ", ".join(str(int(v)) for v in q[:half][::-1]))

    # one field per pair, a[0] at the bottom, the words above set 13 are zero
    def fields(q):
        return [f"{'-' if v < 0 else ''}{AA_FIELD_W}'sd{abs(int(v))}" for v in q[:half][::-1]]

    lines = [
        "// generated by scripts/gen_chflt_tables.py, do not edit",
        "",
        "// anti-alias sets, set 0 in the bottom word and a[0] in the bottom field",
        f"localparam [{AA_WORDS * half * AA_FIELD_W - 1}:0] CHFLT_AA_COEF = {{",
        f"  {{{(AA_WORDS - len(sets)) * half * AA_FIELD_W}{{1'b0}}}},",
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
