#!/usr/bin/env python3
"""Taps of the third-band low-pass in erd_cpc_lowpass.sv, printed as its SystemVerilog tables."""
import numpy as np

TAPS = 17
FRAC = 10
KAISER_BETA = 5.0


def design():
    delay = (TAPS - 1) // 2
    n = np.arange(-delay, delay + 1)
    h = np.sinc(n / 3) / 3 * np.kaiser(TAPS, KAISER_BETA)
    q = np.round(h / h.sum() * (1 << FRAC)).astype(int)
    # Unity gain at DC exactly, the rounding error goes to the centre tap
    q[delay] += (1 << FRAC) - q.sum()
    return q[delay:]


def main():
    half = design()
    terms = [(offset, int(c)) for offset, c in enumerate(half) if c != 0]
    width = 11
    offsets = ", ".join(str(offset) for offset, _ in terms)
    coefs = ", ".join(f"{'-' if c < 0 else ''}{width}'sd{abs(c)}" for _, c in terms)
    print(f"  localparam int unsigned TERM_OFFSET[TERMS] = '{{{offsets}}};")
    print(f"  localparam logic signed [TAP_W-1:0] TERM_COEF[TERMS] = '{{")
    print(f"      {coefs}")
    print("  };")


if __name__ == "__main__":
    main()
