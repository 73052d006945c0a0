#!/usr/bin/env python3
# ============================================================================
# check_lstsq.py : engine solve window against numpy least squares
# ============================================================================
"""Check one solve of the adaptation engine against numpy.linalg.lstsq.

usage: check_lstsq.py DUMP

DUMP is written by the hld_tb test eng_lstsq from the register windows:

    count N
    lambda L
    entry K RE IM EXP      normal-equation window entry K (mantissas, exponent)
    cn J RE IM             solve window entry J, scale 2^-16
    centre J RE IM         applied vector entry J, scale 2^-16 (zero when absent)

The normal equations are rebuilt exactly from the block floating-point
entries, regularized as the solver does (ENG_LAMBDA on the equilibrated
diagonal, pulling towards the applied vector) and solved in double
precision. The engine's vector passes when
the extra squared fit error it causes, d^H A d with d the difference of the
two vectors, is at most -40 dB of the fitted energy c^H A c.
"""

import sys

import numpy as np

LIMIT_DB = -40.0


def read_dump(path):
    count = lam = None
    entries, cn, centre = {}, {}, {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "count":
                count = int(fields[1])
            elif fields[0] == "lambda":
                lam = int(fields[1])
            elif fields[0] == "entry":
                entries[int(fields[1])] = (int(fields[2]), int(fields[3]), int(fields[4]))
            elif fields[0] == "cn":
                cn[int(fields[1])] = complex(int(fields[2]), int(fields[3])) / 65536.0
            elif fields[0] == "centre":
                centre[int(fields[1])] = complex(int(fields[2]), int(fields[3])) / 65536.0
    if count is None or lam is None:
        raise ValueError(f"{path}: count or lambda missing")
    return count, lam, entries, cn, centre


def exact(entry):
    re, im, exp = entry
    return re * 2**exp, im * 2**exp


def diag_exponent(value):
    # smallest e with value >> 2e below 2^30, e may be negative
    e = -64
    while True:
        scaled = value >> (2 * e) if e >= 0 else value << (-2 * e)
        if scaled < 2**30:
            return e
        e += 1


def main():
    if len(sys.argv) != 2:
        print(__doc__.strip().splitlines()[2])
        return 2
    count, lam, entries, cn, centre = read_dump(sys.argv[1])
    n = count
    a = np.zeros((n, n), dtype=complex)
    b = np.zeros(n, dtype=complex)
    k = 0
    a_int = {}
    for i in range(n):
        for j in range(i, n):
            re, im = exact(entries[k])
            a_int[(i, j)] = (re, im)
            a[i, j] = complex(re, im)
            a[j, i] = np.conj(a[i, j])
            k += 1
    for i in range(n):
        re, im = exact(entries[k])
        b[i] = complex(re, im)
        k += 1

    # regularization of the equilibrated diagonal, back in the original scale
    for i in range(n):
        diag = a_int[(i, i)][0]
        if diag <= 0:
            print(f"lstsq: zero or negative diagonal at {i}, the engine must report a solver fault: FAIL")
            return 1
        e = diag_exponent(diag)
        ridge = float(lam << 14) * 4.0**e
        a[i, i] += ridge
        b[i] += ridge * centre.get(i, 0.0)

    reference = np.linalg.lstsq(a, b, rcond=None)[0]
    engine = np.array([cn[j] for j in range(n)])
    diff = engine - reference
    fitted = np.real(np.conj(reference) @ a @ reference)
    excess = np.real(np.conj(diff) @ a @ diff)
    excess_db = 10 * np.log10(max(excess, 1e-300) / fitted)
    lsb = np.max(np.abs(np.concatenate([diff.real, diff.imag]))) * 65536.0
    verdict = "PASS" if excess_db <= LIMIT_DB else "FAIL"
    print(f"lstsq: N={n}, lambda={lam}, extra fit error {excess_db:.1f} dB (limit {LIMIT_DB:.0f}), "
          f"largest coefficient difference {lsb:.1f} LSB: {verdict}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
