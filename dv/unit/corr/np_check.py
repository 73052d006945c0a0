#!/usr/bin/env python3
# ============================================================================
# np_check.py : normal equations of the accumulator test in NumPy
# ============================================================================
"""Usage: np_check.py INPUT OUTPUT

INPUT holds int32 values: N, L, then phi_j(n) as (re, im) for j = 0 .. N-1
and n over the L window samples, then z(n) as (re, im). OUTPUT receives one
line "re im" per entry, A upper triangle row by row and then B, as exact
integers. The exit status is 1 when the floating-point product is not exact.
"""

import sys

import numpy as np

EXACT_LIMIT = 2**53


def main():
    raw = np.fromfile(sys.argv[1], dtype="<i4")
    count, length = int(raw[0]), int(raw[1])
    body = raw[2:].astype(np.int64)
    phi_pairs = body[: 2 * count * length].reshape(count, length, 2)
    z_pairs = body[2 * count * length :].reshape(length, 2)

    # Phi has one column per basis function
    phi = (phi_pairs[:, :, 0] + 1j * phi_pairs[:, :, 1]).T
    target = z_pairs[:, 0] + 1j * z_pairs[:, 1]
    gram = np.conj(phi).T @ phi
    cross = np.conj(phi).T @ target

    # integer cross-check of the complex products
    phi_re, phi_im = phi_pairs[:, :, 0].T, phi_pairs[:, :, 1].T
    z_re, z_im = z_pairs[:, 0], z_pairs[:, 1]
    gram_re = phi_re.T @ phi_re + phi_im.T @ phi_im
    gram_im = phi_re.T @ phi_im - phi_im.T @ phi_re
    cross_re = phi_re.T @ z_re + phi_im.T @ z_im
    cross_im = phi_re.T @ z_im - phi_im.T @ z_re

    lines = []
    status = 0
    for row in range(count):
        for col in range(row, count):
            pairs = [(gram[row, col], gram_re[row, col], gram_im[row, col])]
            lines.append(pairs)
    for row in range(count):
        lines.append([(cross[row], cross_re[row], cross_im[row])])

    with open(sys.argv[2], "w", encoding="ascii") as handle:
        for ((value, exact_re, exact_im),) in lines:
            if abs(value.real) >= EXACT_LIMIT or abs(value.imag) >= EXACT_LIMIT:
                status = 1
            if int(value.real) != exact_re or int(value.imag) != exact_im:
                status = 1
            handle.write(f"{int(value.real)} {int(value.imag)}\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
