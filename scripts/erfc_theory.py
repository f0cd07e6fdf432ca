#!/usr/bin/env python3
"""Checks a measured zero-linewidth BER of Gray square QAM against erfc theory."""

import argparse
import math
import sys

from scipy.special import erfc
from scipy.stats import poisson

# Two-sided interval on the error count. We treat the count as Poisson, which
# is the binomial at these rates, because Gray mapping makes almost every
# symbol error a single bit error and the errors are then close to independent.
CONFIDENCE = 0.999


def square_qam_ber(order, snr):
    """Exact BER of Gray-mapped square QAM at Es/N0 = snr (linear) per complex symbol."""
    side = math.isqrt(order)
    if side * side != order or side < 2:
        raise ValueError(f"{order}QAM is not a square grid")
    bits_per_axis = int(math.log2(side))
    total = 0.0
    for k in range(1, bits_per_axis + 1):
        partial = 0.0
        for i in range(int((1 - 2.0**-k) * side)):
            sign = (-1) ** math.floor(i * 2 ** (k - 1) / side)
            weight = 2 ** (k - 1) - math.floor(i * 2 ** (k - 1) / side + 0.5)
            partial += sign * weight * erfc((2 * i + 1) * math.sqrt(3 * snr / (2 * (order - 1))))
        total += partial / side
    return total / bits_per_axis


def quantized_snr(order, snr_db, spacing):
    """Es/N0 after the 10-bit quantizer, which adds 1/12 LSB squared per axis.

    The noise is far wider than an LSB at every operating point, so the
    rounding error is uniform and independent of the signal.
    """
    scale = spacing / 16.0
    energy = 2.0 * (order - 1) / 3.0 * scale**2
    variance = energy / (2.0 * 10.0 ** (snr_db / 10.0))
    return energy / (2.0 * (variance + 1.0 / 12.0))


def read_figures(path):
    figures = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                figures[fields[0]] = fields[1]
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("figures", help="file written by a zero-linewidth EVM or BER test")
    parser.add_argument("--name", default="erfc", help="test name for the verdict line")
    args = parser.parse_args()

    try:
        figures = read_figures(args.figures)
        order = int(figures["modulation"])
        snr_db = float(figures["snr_db"])
        spacing = int(figures["spacing"])
        bits = int(figures["bits"])
        errors = int(figures["errors"])
    except (OSError, KeyError, ValueError) as problem:
        print(f"FAIL {args.name} no usable figures ({problem})")
        return 1
    if bits <= 0:
        print(f"FAIL {args.name} no bits measured")
        return 1

    # The quantizer only lowers the SNR, so it widens the interval upward
    ber_ideal = square_qam_ber(order, 10.0 ** (snr_db / 10.0))
    ber_quantized = square_qam_ber(order, quantized_snr(order, snr_db, spacing))
    tail = (1.0 - CONFIDENCE) / 2.0
    low = int(poisson.ppf(tail, bits * ber_ideal))
    high = int(poisson.isf(tail, bits * ber_quantized))

    print(
        f"FIGURE {args.name} errors={errors} bits={bits} ber={errors / bits:.3e} "
        f"theory_ber={ber_ideal:.3e} quantized_ber={ber_quantized:.3e} "
        f"expected_errors={bits * ber_ideal:.1f} interval={low}..{high} "
        f"confidence={CONFIDENCE} snr_db={snr_db}"
    )
    if low <= errors <= high:
        print(f"PASS {args.name}")
        return 0
    print(f"FAIL {args.name} {errors} errors outside {low}..{high}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
