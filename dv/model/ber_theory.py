#!/usr/bin/env python3
"""Es/N0 in dB at which Gray-coded M-PSK on AWGN reaches a given bit error rate."""

import sys

import numpy as np
from scipy import integrate, optimize, special

GRAY = {2: [0, 1], 4: [0, 1, 3, 2], 8: [0, 1, 3, 2, 6, 7, 5, 4]}


def phase_pdf(theta, esn0):
    c = np.cos(theta)
    return (np.exp(-esn0) / (2 * np.pi)
            + np.sqrt(esn0 / np.pi) * c * np.exp(-esn0 * np.sin(theta) ** 2)
            * special.ndtr(np.sqrt(2 * esn0) * c))


def ber(order, esn0_db):
    esn0 = 10.0 ** (esn0_db / 10.0)
    bits = order.bit_length() - 1
    half = np.pi / order
    sector = [integrate.quad(phase_pdf, (2 * j - 1) * half, (2 * j + 1) * half,
                             args=(esn0,), epsabs=1e-14, epsrel=1e-12)[0]
              for j in range(order)]
    labels = GRAY[order]
    errors = 0.0
    for s in range(order):
        for j in range(order):
            errors += sector[j] * bin(labels[s] ^ labels[(s + j) % order]).count("1")
    return errors / (order * bits)


def main():
    order = int(sys.argv[1]) if len(sys.argv) > 1 else 8
    target = float(sys.argv[2]) if len(sys.argv) > 2 else 1e-3
    esn0_db = optimize.brentq(lambda x: np.log(max(ber(order, x), 1e-300) / target), 0.0, 30.0, xtol=1e-6)
    print(f"{esn0_db:.4f}")


if __name__ == "__main__":
    main()
