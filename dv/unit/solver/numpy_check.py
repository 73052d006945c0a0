#!/usr/bin/env python3
# ============================================================================
# numpy_check.py : solver vectors against NumPy double precision
# ============================================================================
# The dump is written by the solver testbench run with +dump=FILE. NumPy
# solves (A + D) c = B on the exact entries, D being the lambda term of the
# equilibrated diagonal.

import sys

import numpy as np

GOOD_LIMIT = 2e-3


def read_cases(path):
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    pos = 0
    while pos < len(lines):
        head = lines[pos]
        assert head[0] == "case", head
        name, count, lam, solved = head[1], int(head[2]), int(head[3]), int(head[4])
        entries = count * (count + 1) // 2 + count
        ne = [tuple(int(v) for v in row) for row in lines[pos + 1:pos + 1 + entries]]
        vec = [tuple(int(v) for v in row) for row in
               lines[pos + 1 + entries:pos + 1 + entries + count]]
        pos += 1 + entries + count
        yield name, count, lam, solved, ne, vec


def exponent(diag):
    e = -64
    while (diag >> (2 * e) if e >= 0 else diag << (-2 * e)) >= 1 << 30:
        e += 1
    return e


def solve_case(count, lam, ne):
    a = np.zeros((count, count), dtype=complex)
    b = np.zeros(count, dtype=complex)
    k = 0
    for i in range(count):
        for j in range(i, count):
            re, im, s = ne[k]
            k += 1
            a[i, j] = complex(float(re * 2**s), float(im * 2**s))
            a[j, i] = np.conj(a[i, j])
    for i in range(count):
        re, im, s = ne[k + i]
        b[i] = complex(float(re * 2**s), float(im * 2**s))
    for i in range(count):
        re, _, s = ne[i * count - i * (i - 1) // 2]
        diag = re << s
        a[i, i] = a[i, i].real + lam * 2.0**(14 + 2 * exponent(diag))
    return a, b


def main():
    if len(sys.argv) != 2:
        print("usage: numpy_check.py DUMP")
        return 2
    worst = 0.0
    total = 0.0
    good = 0
    failed = 0
    for name, count, lam, solved, ne, vec in read_cases(sys.argv[1]):
        if not solved:
            continue
        a, b = solve_case(count, lam, ne)
        c_lstsq = np.linalg.lstsq(a, b, rcond=None)[0]
        try:
            c_solve = np.linalg.solve(a, b)
        except np.linalg.LinAlgError:
            # exactly singular, the rounded fixed-point factor can still pass
            c_solve = c_lstsq
        got = np.array([complex(re, im) for re, im in vec]) / 65536.0
        rel_solve = np.linalg.norm(got - c_solve) / max(np.linalg.norm(c_solve), 1e-300)
        rel_lstsq = np.linalg.norm(got - c_lstsq) / max(np.linalg.norm(c_lstsq), 1e-300)
        cond = np.linalg.cond(a)
        print(f"{name:24s} N={count:2d} lambda={lam:5d} cond={cond:9.3g} "
              f"solve {rel_solve:9.3g} lstsq {rel_lstsq:9.3g}")
        if name.startswith("good") and lam < 64:
            good += 1
            worst = max(worst, rel_solve, rel_lstsq)
            total += rel_solve
            if rel_solve > GOOD_LIMIT or rel_lstsq > GOOD_LIMIT:
                print(f"FAIL {name} relative error")
                failed += 1
    print(f"numpy_check: well-conditioned cases {good}, worst relative error {worst:.3g}, "
          f"mean {total / max(good, 1):.3g}")
    print(f"numpy_check: {good - failed} passed, {failed + (good == 0)} failed")
    return 1 if failed or good == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
