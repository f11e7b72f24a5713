#!/usr/bin/env python3
"""Write the negacyclic multiply and transform vectors under dv/tests/cases."""

import argparse
import pathlib
import random

import galois
import numpy as np

from find_primes import BUILDS, find_cases

OPERAND_SEED = "ondangwa-operands"
CASES_DIR = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases"


def negacyclic_product(a, b, p):
    """Schoolbook a*b mod (x^n + 1, p)."""
    n = len(a)
    c = [0] * n
    for i, ai in enumerate(a):
        for j, bj in enumerate(b):
            k = i + j
            if k < n:
                c[k] += ai * bj
            else:
                c[k - n] -= ai * bj
    return [x % p for x in c]


def forward_transform(a, p, psi):
    """a(psi^(2i+1)) in natural order i, through galois.ntt on psi-scaled input."""
    n = len(a)
    scaled = [(x * pow(psi, j, p)) % p for j, x in enumerate(a)]
    out = galois.ntt(np.array(scaled, dtype=np.int64), size=n, modulus=p)
    return [int(x) for x in out]


def evaluate(a, x, p):
    """a(x) by Horner's rule."""
    acc = 0
    for coef in reversed(a):
        acc = (acc * x + coef) % p
    return acc


def check_case(case, a, b, c, a_hat, rng):
    p, psi, n = case["p"], case["psi"], case["n"]

    # transform against direct evaluation at a few points
    for i in [0, 1, n - 1] + [rng.randrange(n) for _ in range(4)]:
        expected = evaluate(a, pow(psi, 2 * i + 1, p), p)
        if a_hat[i] != expected:
            raise AssertionError(f"transform mismatch at {i} for p = {p}, n = {n}")

    # transform product against the schoolbook product
    b_hat = forward_transform(b, p, psi)
    c_hat = forward_transform(c, p, psi)
    for i in range(n):
        if (a_hat[i] * b_hat[i]) % p != c_hat[i]:
            raise AssertionError(f"product mismatch at {i} for p = {p}, n = {n}")


def case_name(case, index):
    return f"{case['build']}_n{case['n']}_p{index}.hex"


def write_case(path, case, a, b, c, a_hat):
    lines = [case["p"], case["psi"], case["log_n"], case["p_inv_neg"]]
    lines += a + b + c + a_hat
    path.write_text("".join(f"{x:08x}\n" for x in lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, default=CASES_DIR)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    for build in sorted(BUILDS):
        names = []
        per_n = {}
        for case in find_cases(build):
            index = per_n.setdefault(case["n"], 0)
            per_n[case["n"]] = index + 1
            rng = random.Random(f"{OPERAND_SEED}-{build}-{case['n']}-{index}")
            p, n = case["p"], case["n"]
            a = [rng.randrange(p) for _ in range(n)]
            b = [rng.randrange(p) for _ in range(n)]
            c = negacyclic_product(a, b, p)
            a_hat = forward_transform(a, p, case["psi"])
            check_case(case, a, b, c, a_hat, rng)
            name = case_name(case, index)
            write_case(args.out / name, case, a, b, c, a_hat)
            names.append(name)
            print(f"{name}: p = {p:#x}, n = {n}, checked")
        (args.out / f"cases_{build}.txt").write_text("".join(f"{x}\n" for x in names))


if __name__ == "__main__":
    main()
